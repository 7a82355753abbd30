# commands of the team's simulator, synthesis, router and equivalence checker

# Runs go side by side, one to a job slot, so each is held to one thread. By default poppy
# starts a thread for every core it may use.
SIM_RUN       := poppy sim --threads 1 --build-threads 1
# Each top-level test compiles its own design. Under --two-state, which gives the random start
# state, poppy sim writes and reads nothing in a --cache folder and poppy batch refuses to run.
SIM_RANDOM     = --two-state=random:$(SEED) --two-state-module $(1)
SIM_FIRST_ERROR := --stop-after-errors 1
SIM_BUILD     := poppy verilate

ELAB_CMD       = gatesyn lint --top $(1) --rules chip --no-latches --check-all
ELAB_TOOL     := gatesyn

SYNTH_CMD     := gatesyn
SYNTH_SCRIPT  := tools/synth.tcl
PNR_EXE       := /usr/local/bin/laypnr
EQUIV_CMD     := eqcheck

tool-versions:
	@gatesyn --version 2>&1 | head -1
	@poppy --version 2>&1 | head -1
	@laypnr -version 2>&1 | head -1
	@eqcheck --version 2>&1 | head -1

tool-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool" >&2; exit 1; }; \
	done
