# Tool commands and options, included by the Makefile

# Simulator
DEFAULT_SIM := poppy
SIM ?= $(DEFAULT_SIM)
SIM_HOOK := tools/sim.sh

# Elaboration refuses latches, loops, undriven and multiply driven nets,
# asynchronous resets, falling edges and three-state drivers
ELAB := gatesyn lint
ELAB_OPTIONS := --rules chip --no-latches --no-async --rising-only \
  --no-three-state --clock clk --reset rst_n

# A unit elaborated alone drives only its own slice of a shared interface, so
# until the top level is listed the rules leave undriven signals unchecked
ELAB_UNIT_OPTIONS := $(subst --rules chip,--rules bsv,$(ELAB_OPTIONS))

# Synthesis
SYNTH := $(MAKE) --no-print-directory -f tools/synth.mk
BUILD ?= gt_tcqf
SYNTH_OUT ?= build/synth$(if $(filter-out gt_tcqf,$(BUILD)),-$(BUILD))
PNR_OUT ?= build/pnr
GATE_OUT ?= build/gate
GATE_CORES ?= 2
ELAB_OUT ?= build/elab

.PHONY: check-tools $(addprefix elab-,$(BUILDS)) gatesim gatesim-synth gatesim-run gatesim-rtl

# Fail early when a tool of the flow is missing
TOOL_COMMANDS := poppy gatesyn verilator slang
check-tools:
	@for tool in $(TOOL_COMMANDS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

elab: $(addprefix elab-,$(BUILDS))

# Macro models are trusted and not judged, listed or not; without the top level every
# module is elaborated on its own, because the checks cover the first top only
$(addprefix elab-,$(BUILDS)): elab-%:
	@echo "-- elab rtl/$*.f"
	@$(FLIST) check rtl/$*.f
	@mkdir -p $(ELAB_OUT)
	@$(FLIST) split rtl/$*.f $(ELAB_OUT)/$*.f '$(MACRO_MODELS)'
	@ours=$$(ls $(MACRO_MODELS)*.sv 2> /dev/null | sed 's/^/--ours /'); \
	design=$$($(FLIST) modules $(ELAB_OUT)/$*.f); \
	if echo "$$design" | grep -x $(TOP) > /dev/null; then tops=$(TOP); options="$(ELAB_OPTIONS)"; else \
	  echo "note: $(TOP) is not in rtl/$*.f yet, so each module is elaborated alone"; \
	  echo "note: undriven signals are checked once $(TOP) is listed"; \
	  tops=$$design; options="$(ELAB_UNIT_OPTIONS)"; fi; \
	[ -n "$$tops" ] || { echo "elab rtl/$*.f: no module to elaborate"; exit 1; }; \
	for top in $$tops; do \
	  $(ELAB) $$options $$ours --top $$top -f $(ELAB_OUT)/$*.f \
	    > $(ELAB_OUT)/$*.$$top.log 2>&1 \
	    || { cat $(ELAB_OUT)/$*.$$top.log; echo "elab rtl/$*.f: $$top refused"; exit 1; }; \
	  grep -h '^Warning' $(ELAB_OUT)/$*.$$top.log || true; \
	  echo "elab $$top clean"; \
	done

# Synthesize the full-size default build, the build named by BUILD, or the
# module named by TOP
synth:
	@$(FLIST) check rtl/$(BUILD).f
	@$(SYNTH) DESIGN_NAME=$(TOP) FILELIST=rtl/$(BUILD).f OUT=$(SYNTH_OUT) MACRO_MODELS=$(MACRO_MODELS)

# Lay out the layout build unit by unit and run its netlist from unknown state,
# or lay out only the module named by TOP
PNR_OUT ?= build/pnr
ALL_PNR_UNITS := $(shell grep -v '^\#' syn/units.list)
PNR_UNITS ?= $(ALL_PNR_UNITS)
PNR_JOBS ?= 1
PNR_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))

ifeq ($(origin TOP),command line)
pnr: pnr-unit-$(TOP)
else
pnr:
	@rm -rf $(PNR_OUT) && mkdir -p $(PNR_OUT)
	@echo "-- layout of $(words $(PNR_UNITS)) units, $(PNR_JOBS) at a time on $(PNR_CORES) threads each, in $(PNR_OUT)"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(shell echo $(PNR_UNITS) | tr ' ' '\n' | tac)) || true
	@python3 syn/layout_report.py --folder $(PNR_OUT) --units $(PNR_UNITS) \
	  || { echo "make pnr failed: a unit missed a check"; exit 1; }
ifeq ($(sort $(PNR_UNITS)),$(sort $(ALL_PNR_UNITS)))
	@$(MAKE) --no-print-directory gatesim GATE_OUT=$(PNR_OUT)/gate GATE_CORES=$(PNR_CORES) \
	  || { echo "make pnr failed: the netlist run from unknown state"; exit 1; }
	@echo "make pnr passed: every unit laid out and checked, and the netlist run from unknown state"
else
	@echo "note: only $(words $(PNR_UNITS)) of the $(words $(ALL_PNR_UNITS)) units were laid out, and the netlist was not run;" \
	  "not run: $(filter-out $(PNR_UNITS),$(ALL_PNR_UNITS))"
endif
endif

# Lay out one unit in its own folder, with its log and exit status beside it.
# Each unit keeps a synthesis cache of its own, so that units can run at once.
# The stock flow runs without the -j and -k of the unit loop, because its
# stages depend on each other's files in ways that its rules do not state
pnr-unit-%:
	@$(FLIST) check rtl/gt_tcqf.f
	@mkdir -p $(PNR_OUT)
	@echo "-- layout of $*, log in $(PNR_OUT)/$*.log"
	@rm -f $(PNR_OUT)/$*.status; start=$$(date +%s); \
	  MAKEFLAGS= $(MAKE) --no-print-directory -f tools/pnr.mk DESIGN_NAME=$* FILELIST=rtl/gt_tcqf.f OUT=$(PNR_OUT)/$* \
	    SYNTH_GATESYN_BUILD_CACHE_DIR=$(abspath build/synth-cache/$*) \
	    MACRO_MODELS=$(MACRO_MODELS) PNR_CORES=$(PNR_CORES) > $(PNR_OUT)/$*.log 2>&1; status=$$?; \
	  echo "exit $$status seconds $$(( $$(date +%s) - start ))" > $(PNR_OUT)/$*.status; \
	  grep -h -E '^(layout checks|layout report|Verdict)' $(PNR_OUT)/$*.log || tail -n 5 $(PNR_OUT)/$*.log; \
	  echo "$* exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status

# Run the layout build's RTL from unknown state, synthesize it and run its
# netlist from unknown state, without the layout. gatesim-rtl and gatesim-run
# repeat the simulations, the latter on the last netlist. Synthesis goes on
# where only timing is missed, because the netlist is simulated without timing
gatesim:
	@$(MAKE) --no-print-directory gatesim-rtl
	@$(MAKE) --no-print-directory gatesim-synth || \
	  { grep -qx 'timing is not met' $(GATE_OUT)/synth.txt && [ -s $(GATE_OUT)/synth/$(TOP).v ] && \
	  echo "note: the netlist is simulated without timing, so it runs although timing is not met"; }
	@$(MAKE) --no-print-directory gatesim-run

gatesim-synth:
	@$(FLIST) check rtl/gt_tcqf.f
	@mkdir -p $(GATE_OUT)
	@start=$$(date +%s); \
	  $(SYNTH) DESIGN_NAME=$(TOP) FILELIST=rtl/gt_tcqf.f OUT=$(GATE_OUT)/synth MACRO_MODELS=$(MACRO_MODELS) \
	  EXTRA_DEFINES=-DGT_LAYOUT_BUILD NUM_CORES=$(GATE_CORES) | tee $(GATE_OUT)/synth.txt; status=$$?; \
	  echo "synthesis ran $$(( $$(date +%s) - start )) s on $(GATE_CORES) threads" | tee -a $(GATE_OUT)/synth.txt; \
	  exit $$status

gatesim-run:
	@$(MAKE) --no-print-directory -f tools/pnr.mk gatesim DESIGN_NAME=$(TOP) OUT=$(GATE_OUT) MACRO_MODELS=$(MACRO_MODELS)

gatesim-rtl:
	@$(FLIST) check dv/gate/tb_gate_rtl.f
	@$(MAKE) --no-print-directory -f tools/pnr.mk gatesim-rtl OUT=$(GATE_OUT)
