# Layout of the reduced build with the stock flow
#   make -f tools/pnr.mk DESIGN_NAME=TOP FILELIST=LIST OUT=DIR MACRO_MODELS=DIR

PNR_TOOL := $(shell command -v laypnr)
FLOW_VARIANT := base
PNR_CORES ?= $(shell nproc)
RESULTS = $(abspath $(OUT))/flow/results/asap7/gt_tcqf/$(FLOW_VARIANT)
LOGS = $(abspath $(OUT))/flow/logs/asap7/gt_tcqf/$(FLOW_VARIANT)
REPORTS = $(abspath $(OUT))/flow/reports/asap7/gt_tcqf/$(FLOW_VARIANT)

.PHONY: pnr
pnr:
	@rm -rf $(OUT) && mkdir -p $(OUT)
	@$(MAKE) --no-print-directory -f tools/synth.mk DESIGN_NAME=$(DESIGN_NAME) \
	  FILELIST=$(FILELIST) OUT=$(OUT)/synth MACRO_MODELS=$(MACRO_MODELS) \
	  EXTRA_DEFINES=-DGT_LAYOUT_BUILD NUM_CORES=$(PNR_CORES) SYNTH_GATESYN_STAGES=$(abspath $(OUT))/synth/stages
	@echo "-- layout of $(DESIGN_NAME), log in $(OUT)/flow.log"
	@$(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(OUT))/flow \
	  OPENROAD_EXE=$(PNR_TOOL) DESIGN_NAME=$(DESIGN_NAME) \
	  POST_FINAL_REPORT_TCL=$(abspath tools/pnr_signoff.tcl) \
	  SYNTH_NETLIST_FILES=$(abspath $(OUT))/synth/$(DESIGN_NAME).v \
	  NUM_CORES=$(PNR_CORES) > $(OUT)/flow.log 2>&1 || { tail -n 30 $(OUT)/flow.log; exit 1; }
	@echo "layout done: $(RESULTS)/6_final.gds"
	@$(MAKE) --no-print-directory -f tools/pnr.mk check OUT=$(OUT); checked=$$?; \
	  $(MAKE) --no-print-directory -f tools/pnr.mk equivalence DESIGN_NAME=$(DESIGN_NAME) \
	    FILELIST=$(FILELIST) OUT=$(OUT) MACRO_MODELS=$(MACRO_MODELS); proved=$$?; \
	  if [ $$checked -ne 0 ]; then echo "layout checks failed, the proof above still ran"; exit 1; fi; \
	  exit $$proved
	@if [ $(DESIGN_NAME) = gt_tcqf_top ]; then \
	  $(MAKE) --no-print-directory -f tools/pnr.mk gatesim DESIGN_NAME=$(DESIGN_NAME) \
	    OUT=$(OUT) MACRO_MODELS=$(MACRO_MODELS); fi

# Check routing, wiring and timing at both corners
.PHONY: check
check:
	@python3 syn/layout_report.py --reports $(REPORTS) --logs $(LOGS) --results $(RESULTS) --corners WC BC

# Prove the routed netlist equal to the RTL in two steps: the RTL against the
# synthesized netlist, guided by the stages that synthesis kept, and that
# netlist against the routed one with registers paired by name. The stages
# name the nets of synthesis, which the layout buffers and resizes, so one job
# from the RTL to the routed netlist can end with no answer. Where the
# reference holds x or undriven bits (the slices of a shared interface that
# another unit drives), the first job takes them as don't care, because
# requiring the netlist to match every value of an x leaves the proof open.
# The checker wants its inputs one folder below the folder it runs in.
EQ = $(OUT)/equivalence
LIBS = $(shell $(MAKE) -s -f tools/synth.mk print-libs FILELIST=$(FILELIST))
DEFINES = $(patsubst +define+%,-D%,$(shell python3 dv/scripts/flist.py split $(FILELIST) /dev/stdout | grep '^+define+'))
EQ_BUDGET ?= 1800
EQ_THREADS ?= 4

.PHONY: equivalence
equivalence:
	@echo "-- equivalence of the routed $(DESIGN_NAME) with its RTL, logs in $(EQ)"
	@rm -rf $(EQ) && mkdir -p $(EQ)/in
	@python3 dv/scripts/flist.py split $(FILELIST) $(EQ)/sources.f '$(MACRO_MODELS)'
	@gatesyn ref --top $(DESIGN_NAME) -D GT_LAYOUT_BUILD $(DEFINES) $(addprefix --lib ,$(LIBS)) \
	  -o $(EQ)/in/ref.v --findings $(EQ)/ref.found -f $(EQ)/sources.f > $(EQ)/ref.log 2>&1 \
	  || { tail -n 20 $(EQ)/ref.log; exit 1; }
	@cp $(OUT)/synth/$(DESIGN_NAME).v $(EQ)/in/synth.v
	@cp $(RESULTS)/6_final.v $(EQ)/in/net.v
	@cp -r $(OUT)/synth/stages $(EQ)/in/stages
	@x_rule=free; \
	  if grep -Eq '^(x|undriven|full_case|parallel_case) ' $(EQ)/ref.found; then x_rule=dont_care; \
	  echo "the reference holds x or undriven bits, so they are proved as don't care"; fi; \
	  echo "rtl_synth: golden_x $$x_rule" > $(EQ)/check.log; \
	  { echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	  echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	  echo "liberty_files: [$(foreach l,$(LIBS),'$(l)',)]" | sed 's/,]$$/]/'; \
	  echo "mode: replace"; \
	  echo "golden_x: $$x_rule"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "reset: {rst_n: 0}"; \
	  echo "reset_cycles: 1"; \
	  echo "hints: ['in/stages']"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; } > $(EQ)/rtl_synth.yaml
	@{ echo "input_paths:"; \
	  echo "  - ['in/synth.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(DESIGN_NAME)'"; \
	  echo "verilog_design2_top: '$(DESIGN_NAME)'"; \
	  echo "liberty_files: [$(foreach l,$(LIBS),'$(l)',)]" | sed 's/,]$$/]/'; \
	  echo "registers: paired"; \
	  echo "mode: strict"; \
	  echo "clock: ['clk']"; \
	  echo "threads: $(EQ_THREADS)"; \
	  echo "budget_wall_s: $(EQ_BUDGET)"; } > $(EQ)/synth_routed.yaml
	@cd $(EQ) && for step in rtl_synth synth_routed; do \
	  start=$$(date +%s); \
	  eqcheck --config $$step.yaml > $$step.log 2>&1; status=$$?; \
	  line=$$(grep -h 'Verdict' $$step.log | tail -n 1 | sed 's/^\(\[[^]]*\] *\)*//'); \
	  verdict=$$(echo "$$line" | sed -E 's/^Verdict\W*([A-Za-z_ ]*[A-Za-z_]).*/\1/'); \
	  echo "$$step: exit $$status after $$(( $$(date +%s) - start )) s, $${line:-no verdict}" | tee -a check.log; \
	  if [ $$status -ne 0 ] || [ "$$verdict" != EQUIVALENT ]; then echo "Verdict: $${verdict:-NO VERDICT} (step $$step, exit $$status)" | tee -a check.log; exit 1; fi; \
	done; \
	echo "Verdict: EQUIVALENT (both steps)" | tee -a check.log

# Run the synthesized netlist from unknown state: the reset check and one
# top-level test, with the kit's cell models and no timing. A run passes only
# when the simulator exits 0, the test passes, no error is logged and the
# output watch reports no unknown value
GATE = $(OUT)/gate
CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)
GATE_SEED ?= 11
GATE_TEST ?= +TEST=transit +FRAMES=40
GATE_WATCH ?= 200

# Judge the log of a top-level run: log, exit code, name of the run
define judge_top
  if [ $(2) -ne 0 ] || ! grep -q '^TEST PASSED' $(1) || grep -Eq '^(ERROR|FATAL)|TEST FAILED' $(1) || \
    ! grep -q '^x watch: .* no unknown output' $(1); then \
    grep -E '^(ERROR|FATAL)' $(1) | head -n 20; tail -n 15 $(1); \
    grep -h '^x watch:' $(1) || echo "no summary of the output watch in $(1)"; \
    echo "$(3) failed: $(GATE_TEST), exit $(2)"; exit 1; fi; \
  grep '^TEST PASSED' $(1) | sed 's/^/$(3) $(GATE_TEST): /'; \
  grep -h '^x watch:' $(1) | tail -n 1; \
  grep -h '^check_pcap: .*frames checked' $(1) || true
endef

.PHONY: gatesim gatesim-rtl
gatesim:
	@echo "-- netlist simulation of $(DESIGN_NAME) from unknown state, logs in $(GATE)"
	@[ -s $(OUT)/synth/$(DESIGN_NAME).v ] || { echo "no netlist $(OUT)/synth/$(DESIGN_NAME).v"; exit 1; }
	@[ -n "$(CELL_MODELS)" ] || { echo "no cell models under $(FLOW_HOME)/platforms/asap7/verilog/stdcell"; exit 1; }
	@rm -rf $(GATE) && mkdir -p $(GATE)
	@{ echo $(abspath $(OUT))/synth/$(DESIGN_NAME).v; ls $(abspath $(MACRO_MODELS))/*.sv; \
	  for model in $(CELL_MODELS); do echo $$model; done; } > $(GATE)/netlist.f
	@start=$$(date +%s); \
	  poppy sim -f $(GATE)/netlist.f dv/gate/tb_gate_reset.sv --top tb_gate_reset \
	  -nospecify --seed 1 --threads 1 +WATCH_CLOCKS=$(GATE_WATCH) > $(GATE)/reset.log 2>&1; status=$$?; \
	  echo "reset check ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	  { [ $$status -eq 0 ] && grep -q '^TEST PASSED' $(GATE)/reset.log && ! grep -Eq '^(ERROR|FATAL)|TEST FAILED' $(GATE)/reset.log; } \
	  || { tail -n 25 $(GATE)/reset.log; echo "reset from unknown state failed"; exit 1; }
	@grep '^TEST PASSED' $(GATE)/reset.log | sed 's/^/reset from unknown state: /'
	@start=$$(date +%s); \
	  poppy sim -f $(GATE)/netlist.f -f dv/gate/tb_gate_top.f --top tb_top -nospecify \
	  --seed $(GATE_SEED) --threads 1 +seed=$(GATE_SEED) $(GATE_TEST) +OUT=$(abspath $(GATE))/top \
	  > $(GATE)/top.log 2>&1; status=$$?; \
	  echo "netlist test ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	  grep -h '^tb_top: ended at clock' $(GATE)/top.log || true; \
	  $(call judge_top,$(GATE)/top.log,$$status,netlist test)

# Run the layout build's RTL from unknown state with the netlist's test: four
# states and no random start, with the checkers bound in and the output watch
gatesim-rtl:
	@echo "-- RTL simulation of the layout build from unknown state, logs in $(OUT)/rtl"
	@rm -rf $(OUT)/rtl && mkdir -p $(OUT)/rtl
	@start=$$(date +%s); \
	  poppy sim -f dv/gate/tb_gate_rtl.f --top tb_top --seed $(GATE_SEED) --threads 1 \
	  +seed=$(GATE_SEED) $(GATE_TEST) +OUT=$(abspath $(OUT))/rtl/top > $(OUT)/rtl/top.log 2>&1; status=$$?; \
	  echo "RTL test ran $$(( $$(date +%s) - start )) s, exit $$status"; \
	  grep -h '^tb_top: ended at clock' $(OUT)/rtl/top.log || true; \
	  $(call judge_top,$(OUT)/rtl/top.log,$$status,RTL test)
