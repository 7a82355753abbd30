BUILD   ?= build
MODELS  := sc_protocol readout
RUMUR   := rumur
CC      := gcc
CFLAGS  := -O2 -mcx16
LIMIT   := 300

.PHONY: all $(MODELS) sc_protocol_reuse

all: $(MODELS) sc_protocol_reuse

$(MODELS):
	@mkdir -p $(BUILD)
	$(RUMUR) --deadlock-detection stuck $@.m --output $(BUILD)/$@.c
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || { tail -60 $(BUILD)/$@.log; exit 1; }
	@grep -q "No error found" $(BUILD)/$@.log
	@grep -E "states, .* rules fired" $(BUILD)/$@.log

# the back end reusing a sequence number must fail: a replay answers a new read
sc_protocol_reuse:
	@mkdir -p $(BUILD)
	sed 's/REUSE_SEQ: false;/REUSE_SEQ: true;/' sc_protocol.m > $(BUILD)/$@.m
	$(RUMUR) --deadlock-detection stuck $(BUILD)/$@.m --output $(BUILD)/$@.c
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; test $$? -ne 124
	@grep -q "reply to a request never executed" $(BUILD)/$@.log
	@echo "sequence reuse counterexample found as expected"
