.DEFAULT_GOAL := all
SHELL         := /bin/bash
.SHELLFLAGS   := -o pipefail -c

SEED      ?= 1
TEST      ?=
FIRST_ERROR ?=
SIM       ?= team
BUILD     ?= default
BUILD_DIR := build
PYTHON    ?= python3

include tools/tools.mk

BUILDS     := default small large thresholds odd
TOP        := kk_fel_top
VERILATOR  := verilator
SLANG      := slang
JOBS       ?= $(shell nproc)
VERILATOR_EXTRA ?=
VERILATOR_FILES ?=
VERILATOR_RUNTIME ?=
# at -O1 the top-level testbench compiled in less than half the time of -Os and simulated as fast
VERILATOR_OPTIMIZE ?= OPT_FAST=-O1 OPT_GLOBAL=-O1

# unit testbenches, the longest build first, with their tops
UNIT_TESTS := up_check ingest_buf prim up_encoder up_framer readout dl_aligner dl_decoder control sram_rows
UNIT_TOP_prim        := tb_prim
UNIT_TOP_up_encoder  := tb_up_encoder
UNIT_TOP_up_framer   := tb_up_framer
UNIT_TOP_ingest_buf  := tb_ingest_buf
UNIT_TOP_readout     := tb_readout
UNIT_TOP_dl_aligner  := tb_dl_aligner
UNIT_TOP_dl_decoder  := tb_dl_decoder
UNIT_TOP_control     := tb_control
UNIT_TOP_sram_rows   := tb_sram_rows
UNIT_TOP_up_check    := tb_up_check
UNIT_PRE_up_encoder  := $(PYTHON) dv/unit/rs_ref.py --out $(BUILD_DIR)/unit/up_encoder --seed $(SEED)
UNIT_PRE_up_check    := $(PYTHON) dv/unit/check_ref.py --out $(BUILD_DIR)/unit/up_check --seed $(SEED)

.PHONY: all lint test elab model formal formal-long mutants synth pnr pnr-unit coverage coverage-units coverage-top \
        coverage-runtime \
        clean help unit-tests \
        upset-sites check-upset-sites

all: lint test elab

help:
	@echo "targets: lint test elab model formal formal-long mutants synth pnr pnr-unit coverage upset-sites clean"
	@echo "make test TEST=name SEED=n [SIM=verilator|team] [UPSETS=n]"

# lint: Verilator -Wall and slang on every shipped build, and the upset site list
lint: $(addprefix lint-,$(BUILDS)) check-upset-sites

# Verilator's lint runs its whole conversion, and -O0 leaves out the optimizations, which serve
# only a model that lint never writes, for about half the processor time
lint-%:
	@mkdir -p $(BUILD_DIR)/lint/$*
	$(VERILATOR) --lint-only -Wall --assert -O0 -f rtl/build_$*.f rtl/lint.vlt --top-module $(TOP) \
	  --Mdir $(BUILD_DIR)/lint/$*
	$(SLANG) -f rtl/build_$*.f --top $(TOP) -Wextra --error-limit=50

# upset campaign sites, generated from the elaborated default build
UPSET_SITES     := dv/tb/tb_upset_sites.svh
UPSET_SITES_GEN := $(PYTHON) dv/tb/gen_upset_list.py --file-list rtl/build_default.f

upset-sites:
	$(UPSET_SITES_GEN) --out $(UPSET_SITES)

check-upset-sites:
	@mkdir -p $(BUILD_DIR)/upset_sites
	$(UPSET_SITES_GEN) --out $(BUILD_DIR)/upset_sites/tb_upset_sites.svh
	@cmp -s $(UPSET_SITES) $(BUILD_DIR)/upset_sites/tb_upset_sites.svh || \
	  { diff $(UPSET_SITES) $(BUILD_DIR)/upset_sites/tb_upset_sites.svh | head -20; \
	    echo "$(UPSET_SITES) differs from the design; regenerate it with make upset-sites" >&2; exit 1; }

# elab: the synthesis tool reads the whole design, refusing latches, loops and bad drivers
elab:
	@mkdir -p $(BUILD_DIR)/elab
	$(call ELAB_CMD,$(TOP)) -f rtl/build_default.f
	$(call ELAB_CMD,$(TOP)) -f rtl/build_large.f

# test: unit testbenches, then the top-level list; TEST=name runs one
TEST_ENV   = SIM_RUN='$(SIM_RUN)' SIM_RANDOM='$(call SIM_RANDOM,$(TOP))'
UPSET_ARGS = $(if $(filter command line,$(origin UPSETS)),--upsets $(UPSETS))
UNIT_RULE  = $(if $(filter team,$(SIM)),unit-team,unit)
# the model's vectors, kept by their options so that the test and coverage runs share them
VECTORS    = $(BUILD_DIR)/vectors

# A test that forces upsets runs in Verilator unless SIM is given, because the list run of the
# team simulator leaves these tests to make coverage.
UPSET_TESTS = $(shell awk -F'\t' '!/^\#/ && $$1 != "name" && $$4 ~ /\+UPSETS=/ {print $$1}' dv/tests/tests.tsv)
TEST_SIM    = $(if $(and $(filter file,$(origin SIM)),$(filter $(TEST),$(UPSET_TESTS))),verilator,$(SIM))

test:
ifeq ($(TEST),)
	@$(MAKE) --no-print-directory $(UNIT_PARALLEL) unit-tests
	$(TEST_ENV) $(PYTHON) dv/tests/run.py --seed $(SEED) --sim $(SIM) --ci --jobs $(JOBS) \
	  --vectors $(VECTORS)
else ifneq ($(filter $(TEST),$(UNIT_TESTS)),)
	@$(MAKE) --no-print-directory $(UNIT_RULE)-$(TEST)
else
	$(TEST_ENV) $(PYTHON) dv/tests/run.py --seed $(SEED) --sim $(TEST_SIM) --test $(TEST) $(UPSET_ARGS) \
	  --jobs $(JOBS) --vectors $(VECTORS)
endif

unit-tests: $(addprefix $(UNIT_RULE)-,$(UNIT_TESTS))

# the units build and run side by side, each one's output printed whole when it ends
UNIT_PARALLEL = -j $(JOBS) --output-sync=target

# each step of a unit prints its processor time
UNIT_TIME = TIMEFORMAT='$* $(1): %U s user and %S s system processor time';

# The readout testbench's initial process is one generated function of 14 MB, which took 243 s
# of processor time to compile at -O1 and 27 s at -O0, and ran as fast. The unit's generated files
# over 4 MB are therefore compiled at -O0. In the ingest and buffer unit the same saved nothing.
LARGE_AT_O0 := readout
UNIT_LARGE = $(if $(filter $*,$(LARGE_AT_O0)),large=$$(find $(1) -maxdepth 1 -name '*.cpp' ! -name '*__Slow*' \
  -size +4096k -printf '%f\n' | sed 's/cpp$$/o/' | tr '\n' ' '); \
  { [ -z "$$large" ] || printf '%s: override OPT_FAST = -O0\n%s: override VK_PCH_I_FAST = -include $$(VK_PCH_H)\n' \
    "$$large" "$$large"; },true) > $(1)/large.mk;

# The ingest and buffer testbench loops over up to 32 channels in every cycle, and unrolled into
# its three plans these loops gave about 140 MB of C++. Loops with larger bodies are kept as loops, which
# also made this unit and the control unit simulate faster.
UNIT_VERILATOR_ingest_buf := --unroll-stmts 64
UNIT_VERILATOR_control    := --unroll-stmts 64

# the C++ compile runs in a sub-make, so every unit shares the caller's job slots
unit-%:
	@mkdir -p $(BUILD_DIR)/unit/$*
	$(UNIT_PRE_$*)
	$(call UNIT_TIME,Verilator) time $(VERILATOR) --cc --exe --main --timing --assert $(VERILATOR_EXTRA) $(UNIT_VERILATOR_$*) -Wno-fatal -f dv/unit/$*.f $(VERILATOR_FILES) --top-module $(UNIT_TOP_$*) \
	  --Mdir $(BUILD_DIR)/unit/$*/obj -o sim > $(BUILD_DIR)/unit/$*/build.log 2>&1 || \
	  { tail -40 $(BUILD_DIR)/unit/$*/build.log; exit 1; }
	$(call UNIT_LARGE,$(BUILD_DIR)/unit/$*/obj) $(call UNIT_TIME,C++) \
	  time $(MAKE) --no-print-directory -C $(BUILD_DIR)/unit/$*/obj -f V$(UNIT_TOP_$*).mk -f large.mk \
	  $(VERILATOR_OPTIMIZE) $(VERILATOR_RUNTIME) >> $(BUILD_DIR)/unit/$*/build.log 2>&1 || \
	  { tail -40 $(BUILD_DIR)/unit/$*/build.log; exit 1; }
	$(call UNIT_TIME,simulation) cd $(BUILD_DIR)/unit/$* && time ./obj/sim +verilator+seed+$(SEED) +verilator+rand+reset+2 | tee run.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(BUILD_DIR)/unit/$*/run.log

unit-team-%:
	@mkdir -p $(BUILD_DIR)/unit/$*
	$(UNIT_PRE_$*)
	$(call UNIT_TIME,simulation) time $(SIM_RUN) $(if $(FIRST_ERROR),$(SIM_FIRST_ERROR)) -f dv/unit/$*.f --top $(UNIT_TOP_$*) --seed $(SEED) \
	  +hex_dir=$(BUILD_DIR)/unit/$* | \
	  tee $(BUILD_DIR)/unit/$*/run_team.log
	@grep -Eq '^[0-9]+ passed, 0 failed$$' $(BUILD_DIR)/unit/$*/run_team.log

# protocol models, outside CI
model:
	$(MAKE) -C model/murphi BUILD=$(CURDIR)/$(BUILD_DIR)/murphi

# formal proofs
FORMAL_OPTIONS ?=

formal:
	$(PYTHON) formal/run.py --build $(BUILD_DIR)/formal --jobs $(JOBS) $(FORMAL_OPTIONS)

# the same with the proofs that take longer than CI allows
formal-long:
	$(PYTHON) formal/run.py --build $(BUILD_DIR)/formal --long --jobs $(JOBS)

# planted faults, applied to copies
mutants:
	$(PYTHON) dv/mutants/run_mutants.py --build $(BUILD_DIR)/mutants --sim $(SIM) --ci --jobs $(JOBS)

# synthesis of the full-size design with the voted-group check
synth:
	@mkdir -p $(BUILD_DIR)/synth
	$(MAKE) --no-print-directory -f tools/synth.mk BUILD_DIR=$(BUILD_DIR)/synth synth

pnr:
	$(MAKE) --no-print-directory -f tools/synth.mk BUILD_DIR=$(BUILD_DIR)/pnr pnr

pnr-unit:
	$(MAKE) --no-print-directory -f tools/synth.mk BUILD_DIR=$(BUILD_DIR)/pnr UNIT=$(UNIT) pnr-unit

# line, branch and cover-point coverage over the unit tests and the default build's top-level tests,
# with the parameter-build tests that the runner keeps for their cover points
COVERAGE_DIR   := $(BUILD_DIR)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user
COVERAGE_TESTS  = $(shell $(PYTHON) dv/tests/run.py --sim verilator --ci --coverage $(COVERAGE_DIR)/data --names)

RUNTIME_DIR    := $(COVERAGE_DIR)/runtime
RUNTIME        := verilated verilated_cov verilated_covergroup verilated_threads verilated_timing
RUNTIME_LINK   := VM_GLOBAL_FAST= VM_GLOBAL_SLOW= USER_LDLIBS="$(foreach name,$(RUNTIME),$(CURDIR)/$(RUNTIME_DIR)/$(name).o)"

coverage:
	@[ -n "$(COVERAGE_TESTS)" ] || { echo "no top-level tests chosen for coverage" >&2; exit 1; }
	rm -rf $(COVERAGE_DIR)/data $(COVERAGE_DIR)/unit/*/coverage.dat $(COVERAGE_DIR)/annotated
	@mkdir -p $(COVERAGE_DIR)/data
	$(MAKE) --no-print-directory $(UNIT_PARALLEL) coverage-runtime
	$(MAKE) --no-print-directory $(UNIT_PARALLEL) coverage-top coverage-units
	verilator_coverage --write $(COVERAGE_DIR)/merged.dat \
	  $(COVERAGE_DIR)/unit/*/coverage.dat $(COVERAGE_DIR)/data/*.dat
	verilator_coverage --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 $(COVERAGE_DIR)/merged.dat
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DIR)/merged.dat --inputs $(COVERAGE_DIR) \
	  --units '$(UNIT_TESTS)' --tests '$(COVERAGE_TESTS)' --out $(COVERAGE_DIR)/report.txt

# Verilator's run-time library is compiled once, in the options of the unit builds, and linked into
# every coverage build. Compiled in each build it took about 20 s of processor time.
coverage-runtime:
	@mkdir -p $(RUNTIME_DIR)
	$(VERILATOR) --cc --exe --main --timing --assert $(COVERAGE_FLAGS) -Wno-fatal -f dv/unit/dl_decoder.f \
	  -f dv/coverage/cover.f dv/coverage/coverage.vlt --top-module tb_dl_decoder --Mdir $(RUNTIME_DIR) \
	  > $(RUNTIME_DIR)/build.log 2>&1 || { tail -40 $(RUNTIME_DIR)/build.log; exit 1; }
	$(MAKE) --no-print-directory -C $(RUNTIME_DIR) -f Vtb_dl_decoder.mk $(VERILATOR_OPTIMIZE) $(addsuffix .o,$(RUNTIME)) \
	  >> $(RUNTIME_DIR)/build.log 2>&1 || { tail -40 $(RUNTIME_DIR)/build.log; exit 1; }

# the unit and top-level runs overlap and take their slots from one make, the top level
# first, as its upset build is the longest step
coverage-units:
	$(MAKE) --no-print-directory BUILD_DIR=$(COVERAGE_DIR) SIM=verilator VERILATOR_EXTRA='$(COVERAGE_FLAGS)' \
	  VERILATOR_FILES='-f dv/coverage/cover.f dv/coverage/coverage.vlt' VERILATOR_RUNTIME='$(RUNTIME_LINK)' unit-tests

coverage-top:
	+$(TEST_ENV) $(PYTHON) dv/tests/run.py --seed $(SEED) --sim verilator --ci --jobs $(JOBS) \
	  --build-dir $(COVERAGE_DIR) --coverage $(COVERAGE_DIR)/data --vectors $(VECTORS) --runtime $(RUNTIME_DIR)

clean:
	rm -rf $(BUILD_DIR)
