BUILD   ?= build
MODELS  := sc_protocol readout
RUMUR   := rumur
CC      := gcc
CFLAGS  := -O2 -mcx16
LIMIT   := 300

# readout model variants: name, sed expressions, message the run must report
FAULTS := readout_backlog readout_ring_overlap readout_core_flight
SED_readout_ring          := -e 's/RING: 5;/RING: 4;/' -e 's/ENTRIES_BIND: true;/ENTRIES_BIND: false;/'
SED_readout_backlog       := -e 's/BACKLOG: 0;/BACKLOG: 1;/'
MSG_readout_backlog       := burst completes before its words are staged
SED_readout_ring_overlap  := $(SED_readout_ring) -e 's/RING - used_words() >= MAX_WORDS \&/RING - used_words() >= 1 \&/'
MSG_readout_ring_overlap  := ring word granted twice
SED_readout_core_flight   := -e '/^    drop_flight();$$/{N;s/^    drop_flight();\n    backlog := 0;/    backlog := 0;/}'
MSG_readout_core_flight   := read data lands in a ring word its burst does not own

.PHONY: all $(MODELS) sc_protocol_reuse readout_ring $(FAULTS)

all: $(MODELS) sc_protocol_reuse readout_ring $(FAULTS)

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

# one ring word fewer, so that the ring binds alone
readout_ring:
	@mkdir -p $(BUILD)
	sed $(SED_$@) readout.m > $(BUILD)/$@.m
	$(RUMUR) --deadlock-detection stuck $(BUILD)/$@.m --output $(BUILD)/$@.c
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1 || { tail -60 $(BUILD)/$@.log; exit 1; }
	@grep -q "No error found" $(BUILD)/$@.log
	@grep -E "states, .* rules fired" $(BUILD)/$@.log

# a looser room rule or a kept read after a core reset must fail with its own message
$(FAULTS):
	@mkdir -p $(BUILD)
	sed $(SED_$@) readout.m > $(BUILD)/$@.m
	@! cmp -s readout.m $(BUILD)/$@.m
	$(RUMUR) --deadlock-detection stuck $(BUILD)/$@.m --output $(BUILD)/$@.c
	$(CC) $(CFLAGS) -o $(BUILD)/$@ $(BUILD)/$@.c -lpthread
	timeout $(LIMIT) $(BUILD)/$@ > $(BUILD)/$@.log 2>&1; test $$? -ne 124
	@grep -q "$(MSG_$@)" $(BUILD)/$@.log
	@echo "$@: counterexample found as expected"
