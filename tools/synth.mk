TOP        ?= kk_fel_top
FILE_LIST  ?= rtl/build_default.f
BUILD_DIR  ?= build/synth
UNIT       ?=
EFFORT     ?= medium
CORES      ?= $(shell nproc)
NUM_CORES  ?= $(CORES)
PYTHON     ?= python3
SEED       ?= 1
GATE_TEST  ?= ded_short
EQUIV_WALL ?= 7200

SHELL := /bin/bash

# the machine's own flow installation, taken from the environment
ifeq ($(strip $(FLOW_HOME)),)
$(error FLOW_HOME must name the OpenROAD flow scripts' flow folder)
endif

# platform
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
LIB_DIR      := $(PLATFORM_DIR)/lib/NLDM
MACRO        := fakeram7_2048x39
SLOW_LIBS    := $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS   := $(LIB_DIR)/$(MACRO).lib
LEFS         := $(PLATFORM_DIR)/lef/asap7_tech_1x_201209.lef \
                $(PLATFORM_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                $(PLATFORM_DIR)/lef/$(MACRO).lef
CELL_MODELS  := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*RVT*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
MACRO_MODEL  := syn/$(MACRO).sv
DEFINES      := KK_SRAM_MACRO
KEEP_MODULES := kk_tmr_* kk_reset_*

# units laid out one by one, each from the default build unless UNIT_LIST_name names another
UNITS := kk_frame_timer kk_ch_ingest kk_buf_mgr kk_readout kk_up_code kk_up_framer kk_up_encoder \
         kk_up_check kk_dl_aligner kk_dl_decoder kk_fc_timing kk_sc_agent kk_regfile kk_seu_monitor \
         kk_clk_mon kk_fe_bcast

NETLIST     = $(BUILD_DIR)/$(1)/netlist/$(1).v
RTL_SOURCES := $(wildcard rtl/*.sv rtl/*.f)
SYNTH_DEPS  := $(RTL_SOURCES) tools/synth.tcl syn/constraints.sdc syn/check_tmr_groups.py

.PHONY: synth equiv pnr pnr-unit gates units-synth
.DELETE_ON_ERROR:

synth: $(BUILD_DIR)/$(TOP)/reports/summary.txt
	@cat $<
	@$(PYTHON) syn/check_reports.py --build $(BUILD_DIR) --top $(TOP) --synthesis-only

equiv: $(BUILD_DIR)/$(TOP)/equiv/synth/verdict.txt
	@cat $<

# synthesis of one design, with the voted-cell check and the summary
define synth_rules
$(BUILD_DIR)/$(1)/netlist/$(1).v: $(SYNTH_DEPS)
	@rm -rf $(BUILD_DIR)/$(1)/netlist $(BUILD_DIR)/$(1)/reports $(BUILD_DIR)/$(1)/stages
	@mkdir -p $(BUILD_DIR)/$(1)/netlist $(BUILD_DIR)/$(1)/reports $(BUILD_DIR)/$(1)/reference
	@echo "synthesis of $(1) from $(2)"
	@start=$$$$(date +%s); \
	SYNTH_BUILD_DIR=$(BUILD_DIR)/$(1) SYNTH_TOP=$(1) SYNTH_FILE_LIST=$(2) SYNTH_DEFINES="$(DEFINES)" \
	SYNTH_LIBS="$(SLOW_LIBS)" SYNTH_MACRO_LIBS="$(MACRO_LIBS)" SYNTH_LEFS="$(LEFS)" \
	SYNTH_DONT_USE="*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*" \
	SYNTH_TIEHI="TIEHIx1_ASAP7_75t_R H" SYNTH_TIELO="TIELOx1_ASAP7_75t_R L" \
	SYNTH_PORT_BUFFER=BUFx2_ASAP7_75t_R SYNTH_THREADS=$(NUM_CORES) SYNTH_EFFORT=$(EFFORT) \
	SYNTH_KEEP_MODULES='$(KEEP_MODULES)' SYNTH_SDC=syn/constraints.sdc TMPDIR=/tmp \
	gatesyn tools/synth.tcl > $(BUILD_DIR)/$(1)/synth.log 2>&1; status=$$$$?; \
	echo "synthesis $$$$(( $$$$(date +%s) - start )) s" > $(BUILD_DIR)/$(1)/reports/time_synth.txt; \
	if [ $$$$status -ne 0 ]; then tail -20 $(BUILD_DIR)/$(1)/synth.log; exit 1; fi

$(BUILD_DIR)/$(1)/reports/tmr_groups.txt: $(BUILD_DIR)/$(1)/netlist/$(1).v
	$(PYTHON) syn/check_tmr_groups.py $$< --top $(1) --liberty $(SLOW_LIBS) $(MACRO_LIBS) \
	  --reference $(BUILD_DIR)/$(1)/reference/$(1).v --report $$@.part > /dev/null || \
	  { grep -v ' ok$$$$' $$@.part; exit 1; }
	@mv $$@.part $$@

$(BUILD_DIR)/$(1)/reports/summary.txt: $(BUILD_DIR)/$(1)/reports/tmr_groups.txt
	@results=$(BUILD_DIR)/$(1)/reports/results.txt; \
	cells=$$$$(awk '$$$$1 == "cells" {print $$$$2}' $$$$results); \
	registers=$$$$(awk '$$$$1 == "registers" {print $$$$2}' $$$$results); \
	area=$$$$(awk '$$$$1 == "area" {print $$$$2}' $$$$results); \
	slack=$$$$(awk '$$$$1 == "worst" && $$$$2 == "slack" {print $$$$3}' $$$$results); \
	estimate=$$$$(sed -n 's/.*FLOW-040.*the clock of [0-9]* ps is \(met with\|missed by\) \(-\?[0-9.]*\) ps.*/\1 \2/p' \
	  $(BUILD_DIR)/$(1)/synth.log); \
	voted=$$$$(awk '/^voted cells:/ {print $$$$3}' $$<); \
	for value in "$$$$cells" "$$$$registers" "$$$$area" "$$$$slack" "$$$$estimate" "$$$$voted"; do \
	  [ -n "$$$$value" ] || { echo "summary: a figure is missing from the synthesis reports" >&2; exit 1; }; \
	done; \
	case "$$$$estimate" in "missed by "*) estimate="-$$$${estimate#missed by }";; *) estimate="$$$${estimate#met with }";; esac; \
	{ echo "design                      $(1) ($(2))"; \
	  echo "cells                       $$$$cells"; \
	  echo "registers                   $$$$registers"; \
	  echo "area                        $$$$area um2"; \
	  echo "worst setup slack, SS 0.63 V $$$$slack ps (ideal clock, wires by fan-out)"; \
	  echo "worst setup slack, estimate $$$$estimate ps (clock tree, wires and port buffers)"; \
	  echo "voted cells                 $$$$voted, every copy present and equal"; \
	  cat $(BUILD_DIR)/$(1)/reports/time_synth.txt; } > $$@
endef

$(eval $(call synth_rules,$(TOP),$(FILE_LIST)))
$(foreach unit,$(filter-out $(TOP),$(UNITS)),$(eval $(call synth_rules,$(unit),$(or $(UNIT_LIST_$(unit)),rtl/build_default.f))))

# equivalence with the RTL
# eqcheck takes its inputs only from below its working folder and refuses links, so each job
# gets a folder of its own with copies of the inputs.
define reference_rules
$(BUILD_DIR)/$(1)/equiv/ref/ref.v: $(RTL_SOURCES)
	@mkdir -p $$(@D)
	gatesyn ref --top $(1) $(addprefix --lib ,$(SLOW_LIBS) $(MACRO_LIBS)) $(addprefix -D ,$(DEFINES)) \
	  -f $(2) -o $$@ --findings $$@.findings > $$(@D)/ref.log 2>&1 || { tail -20 $$(@D)/ref.log; exit 1; }
endef

define equiv_rules
$(BUILD_DIR)/$(1)/equiv/$(2)/verdict.txt: $(BUILD_DIR)/$(1)/equiv/ref/ref.v $(3)
	@rm -rf $$(@D) && mkdir -p $$(@D)/in
	@cp $$< $$<.boxes $$(@D)/in/
	@cp $(3) $$(@D)/in/net.v
	@cp -r $(BUILD_DIR)/$(1)/stages $$(@D)/in/stages
	@golden_x=free; \
	if grep -Eq '^(x|undriven|full_case|parallel_case) ' $$<.findings; then golden_x=dont_care; fi; \
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(1)'"; \
	  echo "verilog_design2_top: '$(1)'"; \
	  echo "liberty_files: [$$(subst $$(space),$$(comma) ,$$(patsubst %,'%',$(SLOW_LIBS) $(MACRO_LIBS)))]"; \
	  echo "mode: replace"; \
	  echo "control_rule: off"; \
	  echo "golden_x: $$$$golden_x"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQUIV_WALL)"; \
	  echo "threads: $(NUM_CORES)"; \
	  echo "report_json: 'report.json'"; \
	  echo "log_file: 'eqcheck.log'"; } > $$(@D)/job.yaml
	@start=$$$$(date +%s); \
	cd $$(@D) && eqcheck --config job.yaml > run.log 2>&1; status=$$$$?; \
	echo "equivalence $$$$(( $$$$(date +%s) - start )) s" > time.txt; \
	verdict=$$$$(grep -o 'Verdict: .*' run.log | tail -1); \
	if [ $$$$status -ne 0 ]; then echo "eqcheck $(1) $(2): $$$${verdict:-no verdict} (exit $$$$status)" >&2; exit 1; fi; \
	echo "$(1) $(2) netlist equal to the RTL" > verdict.txt
endef

comma := ,
space := $(subst ,, )

$(eval $(call reference_rules,$(TOP),$(FILE_LIST)))
$(foreach unit,$(filter-out $(TOP),$(UNITS)),$(eval $(call reference_rules,$(unit),$(or $(UNIT_LIST_$(unit)),rtl/build_default.f))))
$(eval $(call equiv_rules,$(TOP),synth,$(call NETLIST,$(TOP))))

# layout: the stock flow from the synthesized netlist, with the router's own sign-off figures.
# The flow's make runs alone and without -k, because some of its .sdc files are side products
# that a parallel or keep-going run asks for before they exist.
FLOW_DIR     = $(abspath $(BUILD_DIR))/$(1)/flow
FLOW_RESULTS = $(call FLOW_DIR,$(1))/results/asap7/$(1)/base
FLOW_REPORTS = $(call FLOW_DIR,$(1))/reports/asap7/$(1)/base
FLOW_ARGS    = -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$(1) \
               WORK_HOME=$(call FLOW_DIR,$(1)) SYNTH_NETLIST_FILES=$(abspath $(call NETLIST,$(1))) \
               OPENROAD_EXE=/usr/local/bin/laypnr NUM_CORES=$(NUM_CORES) OR_SEED=$(SEED) \
               -o $(call FLOW_RESULTS,$(1))/1_2_yosys.v -o $(call FLOW_RESULTS,$(1))/1_2_yosys.sdc

define layout_rules
$(call FLOW_RESULTS,$(1))/6_final.v: $(call NETLIST,$(1)) $(BUILD_DIR)/$(1)/reports/summary.txt \
  syn/config.mk syn/floorplan.tcl syn/signoff.tcl
	@rm -rf $(call FLOW_DIR,$(1)) && mkdir -p $(call FLOW_RESULTS,$(1))
	@cp $(call NETLIST,$(1)) $(call FLOW_RESULTS,$(1))/1_2_yosys.v
	@cp syn/constraints.sdc $(call FLOW_RESULTS,$(1))/1_2_yosys.sdc
	@echo "layout of $(1)"
	@start=$$$$(date +%s); \
	MAKEFLAGS= $(MAKE) -j1 --no-print-directory $(call FLOW_ARGS,$(1)) finish > $(BUILD_DIR)/$(1)/layout.log 2>&1; status=$$$$?; \
	echo "layout $$$$(( $$$$(date +%s) - start )) s" > $(BUILD_DIR)/$(1)/reports/time_layout.txt; \
	if [ $$$$status -ne 0 ]; then tail -30 $(BUILD_DIR)/$(1)/layout.log; exit 1; fi

$(BUILD_DIR)/$(1)/reports/layout.txt: $(call FLOW_RESULTS,$(1))/6_final.v
	@signoff=$(call FLOW_REPORTS,$(1))/signoff.txt; \
	[ -s $$$$signoff ] || { echo "layout: no sign-off figures in $$$$signoff" >&2; exit 1; }
	@{ echo "layout of $(1)"; cat $(call FLOW_REPORTS,$(1))/signoff.txt; \
	  cat $(BUILD_DIR)/$(1)/reports/time_layout.txt; } > $$@
endef

$(foreach unit,$(UNITS),$(eval $(call layout_rules,$(unit))))
$(foreach unit,$(UNITS),$(eval $(call equiv_rules,$(unit),routed,$(call FLOW_RESULTS,$(unit))/6_final.v)))

pnr-unit:
	@[ -n "$(filter $(UNIT),$(UNITS))" ] || { echo "UNIT must be one of: $(UNITS)" >&2; exit 1; }
	@$(MAKE) --no-print-directory -f tools/synth.mk BUILD_DIR=$(BUILD_DIR) \
	  $(BUILD_DIR)/$(UNIT)/reports/summary.txt \
	  $(BUILD_DIR)/$(UNIT)/reports/layout.txt \
	  $(BUILD_DIR)/$(UNIT)/equiv/routed/verdict.txt
	@cat $(BUILD_DIR)/$(UNIT)/reports/summary.txt $(BUILD_DIR)/$(UNIT)/reports/layout.txt \
	  $(BUILD_DIR)/$(UNIT)/equiv/routed/verdict.txt
	@$(PYTHON) syn/check_reports.py --build $(BUILD_DIR) $(UNIT)

units-synth: $(foreach unit,$(UNITS),$(BUILD_DIR)/$(unit)/reports/summary.txt)
	@for unit in $(UNITS); do awk 'NR <= 4' $(BUILD_DIR)/$$unit/reports/summary.txt; done

# the synthesized netlist in the simulator, from unknown register values, through one top-level test.
# GATE_CELLS=liberty simulates each cell by its Liberty function, once syn/cell_models.py's
# bench has found those models equal to the kit's in four states; GATE_CELLS=kit takes the
# kit's own models.
GATE_CELLS   ?= liberty
GATE_THREADS ?= $(NUM_CORES)
GATES_DIR    := $(BUILD_DIR)/$(TOP)/gates
TB_SOURCES   := $(wildcard dv/tb/*.sv dv/tb/*.svh dv/tb/*.f model/*.py) $(MACRO_MODEL) dv/tests/tests.tsv \
                syn/cell_models.py

gates: $(GATES_DIR)/result.txt
	@cat $<

$(GATES_DIR)/result.txt: $(call NETLIST,$(TOP)) $(TB_SOURCES)
	@rm -rf $(GATES_DIR) && mkdir -p $(GATES_DIR)/vec $(GATES_DIR)/out $(GATES_DIR)/cells
	@echo "gate-level $(GATE_TEST) on $(TOP), $(GATE_CELLS) cell models"
	@model=$$(awk -F'\t' '$$1 == "$(GATE_TEST)" {print $$2}' dv/tests/tests.tsv); \
	plusargs=$$(awk -F'\t' '$$1 == "$(GATE_TEST)" && $$4 != "-" {print $$4}' dv/tests/tests.tsv); \
	[ -n "$$model" ] || { echo "gates: no test $(GATE_TEST) in dv/tests/tests.tsv" >&2; exit 1; }; \
	$(PYTHON) model/fel.py vectors $$model --seed $(SEED) --out $(GATES_DIR)/vec \
	  > $(GATES_DIR)/model.log 2>&1 || { tail $(GATES_DIR)/model.log; exit 1; }; \
	case "$(GATE_CELLS)" in \
	  liberty) \
	    $(PYTHON) syn/cell_models.py --liberty $(SLOW_LIBS) --netlist $(call NETLIST,$(TOP)) \
	      --out $(GATES_DIR)/cells/cells.v --bench $(GATES_DIR)/cells/check.sv \
	      > $(GATES_DIR)/cells/models.log 2>&1 || { cat $(GATES_DIR)/cells/models.log; exit 1; }; \
	    ( cd $(GATES_DIR)/cells && poppy sim check.sv $(addprefix -v ,$(CELL_MODELS)) --top cell_models_check \
	      -nospecify --seed $(SEED) > check.log 2>&1 ); status=$$?; \
	    checks=$$(sed -n 's/^cell models: \([0-9]*\) checks, 0 differences$$/\1/p' $(GATES_DIR)/cells/check.log); \
	    if [ $$status -ne 0 ] || [ -z "$$checks" ] || [ "$$checks" -eq 0 ]; then \
	      grep -v warning $(GATES_DIR)/cells/check.log | tail -20; \
	      echo "gates: the Liberty cell models differ from the kit's (exit $$status)" >&2; exit 1; fi; \
	    cells="cell models from Liberty, equal to the kit's in $$checks four-state checks";; \
	  kit) cells="cell models of the kit";; \
	  *) echo "gates: GATE_CELLS must be liberty or kit" >&2; exit 1;; \
	esac; \
	{ echo "+define+KK_GATES"; echo "+incdir+$(CURDIR)/dv/tb"; \
	  echo "$(CURDIR)/rtl/kk_pkg.sv"; \
	  if [ "$(GATE_CELLS)" = liberty ]; then echo "$(abspath $(GATES_DIR))/cells/cells.v"; \
	  else for model in $(CELL_MODELS); do echo "-v $$model"; done; fi; \
	  echo "$(CURDIR)/$(MACRO_MODEL)"; \
	  echo "$(abspath $(call NETLIST,$(TOP)))"; \
	  echo "-F $(CURDIR)/dv/tb/tb.f"; } > $(GATES_DIR)/sim.f; \
	start=$$(date +%s); \
	cd $(GATES_DIR) && poppy sim -f sim.f --top tb_top --seed $(SEED) -nospecify --threads $(GATE_THREADS) \
	  --status status.txt +VEC=$(abspath $(GATES_DIR))/vec +OUT=$(abspath $(GATES_DIR))/out \
	  +SEED=$(SEED) $$plusargs > sim.log 2>&1; status=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' sim.log | tail -1); \
	known=$$(sed -n 's/^  known outputs: \([0-9]* passed, [0-9]* failed\)$$/\1/p' sim.log | tail -1); \
	cycles=$$(sed -n 's/^vectors: \([0-9]*\) cycles,.*/\1/p' sim.log | head -1); \
	if [ $$status -ne 0 ] || [ -z "$$summary" ] || [ -z "$$known" ] || [ -z "$$cycles" ] || \
	  ! echo "$$summary" | grep -q ' 0 failed$$'; then \
	  tail -20 sim.log; echo "gates: $(GATE_TEST) failed on the netlist (exit $$status)" >&2; exit 1; fi; \
	{ echo "$(GATE_TEST) on the netlist from unknown state: $$summary"; \
	  echo "known outputs $$known"; \
	  echo "$$cells"; \
	  echo "gate-level test $$seconds s, $$cycles cycles, $$(( cycles * 60 / (seconds > 0 ? seconds : 1) )) cycles a minute"; \
	} > result.txt

# the block: the full design synthesized, proved and simulated, and each unit laid out and proved.
# Goals run side by side, two threads each, within CORES. The units go first and the
# gate-level test last.
PNR_JOBS    := $(shell echo $$(( $(CORES) > 3 ? $(CORES) / 2 : 1 )))
PNR_THREADS := $(shell echo $$(( $(CORES) / $(PNR_JOBS) )))
PNR_GOALS   := $(foreach unit,$(UNITS),$(BUILD_DIR)/$(unit)/reports/summary.txt \
                 $(BUILD_DIR)/$(unit)/reports/layout.txt $(BUILD_DIR)/$(unit)/equiv/routed/verdict.txt) \
               $(BUILD_DIR)/$(TOP)/reports/summary.txt $(BUILD_DIR)/$(TOP)/equiv/synth/verdict.txt \
               $(GATES_DIR)/result.txt

pnr:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) -f tools/synth.mk BUILD_DIR=$(BUILD_DIR) \
	  NUM_CORES=$(PNR_THREADS) $(PNR_GOALS); status=$$?; \
	echo "make pnr: $$(( $$(date +%s) - start )) s, $(PNR_JOBS) jobs of $(PNR_THREADS) threads"; \
	$(PYTHON) syn/check_reports.py --build $(BUILD_DIR) --top $(TOP) --table $(BUILD_DIR)/units.md \
	  $(UNITS) || status=1; \
	exit $$status
