# Synthesis through the flow variables of syn/config.mk
#   make -f tools/synth.mk DESIGN_NAME=TOP FILELIST=LIST OUT=DIR MACRO_MODELS=DIR [EXTRA_DEFINES=-DNAME]

include syn/config.mk

# Platform settings, read as the flow reads them
export PLATFORM_DIR = $(FLOW_HOME)/platforms/$(PLATFORM)
include $(PLATFORM_DIR)/config.mk

export RESULTS_DIR = $(abspath $(OUT))
export REPORTS_DIR = $(abspath $(OUT))
export LOG_DIR = $(abspath $(OUT))
export NUM_CORES ?= 2
export SYNTH_HDL_FRONTEND = slang
export GT_BEFORE_PLACEMENT = 1
export SYNTH_HIERARCHICAL = 1
# Write more paths than the flow's estimate report
export SYNTH_GATESYN_TCL ?= $(abspath tools/synth_after.tcl)
# Reuse modules that an earlier run built from the same text and settings
export SYNTH_GATESYN_BUILD_CACHE_DIR ?= $(abspath build/synth-cache)
export VERILOG_FILES = $(shell python3 dv/scripts/flist.py split $(FILELIST) /dev/stdout '$(MACRO_MODELS)' | grep -v '^[+-]')
export VERILOG_DEFINES = $(EXTRA_DEFINES) $(patsubst +define+%,-D%,$(shell python3 dv/scripts/flist.py split $(FILELIST) /dev/stdout | grep '^+define+'))

.PHONY: synth
synth:
	@rm -rf $(OUT) && mkdir -p $(OUT)
	@echo "-- synthesis of $(DESIGN_NAME) from $(FILELIST), $(CORNER) corner, reports in $(OUT)"
	gatesyn --orfs -o $(OUT)/$(DESIGN_NAME).v > $(OUT)/synth.log 2>&1 || { tail -n 30 $(OUT)/synth.log; exit 1; }
	@# Macro libraries are listed twice on purpose, once for the corner
	@grep -h -E '^(Warning|ERROR)' $(OUT)/synth.log | grep -v 'LIB-010' | sort | uniq -c | sort -rn | head -n 20 || true
	@grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(OUT)/synth.log
	@python3 syn/macro_count.py $(OUT)/$(DESIGN_NAME).v $(DESIGN_NAME)
	@awk -F'slack ' '/^Path from/ {print $$2 "\t" $$0}' $(OUT)/synth_estimate.txt | sort -g | head -n 1 | cut -f 2
	@echo "synthesis done: netlist $(OUT)/$(DESIGN_NAME).v"
	@# Report the ideal-clock slack, which is taken before any buffering, and gate on the
	@# layout estimate of FLOW-040, which counts wires, the clock tree and port buffers
	@awk '/^worst slack / {ideal = $$3} \
	  /\[FLOW-040\]/ {found = 1; if ($$0 ~ /is missed by/) bad = 1; sub(/.*the clock/, "the clock"); est = $$0} \
	  END {print "ideal-clock worst slack " ideal " ps; layout estimate: " est; \
	  if (!found) {print "no layout estimate in the log"; exit 1} \
	  if (bad) {print "timing is not met"; exit 1}}' $(OUT)/synth.log

# Libraries of the synthesis corner, for other scripts
.PHONY: print-libs
print-libs:
	@echo $(LIB_FILES)
