# Goji-TCQF build targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

# Shipped builds and their file lists
BUILDS := gt_tcqf gt_tcqf_mpls
TOP := gt_tcqf_top
CHECKERS := rtl/gt_checkers.f
MACRO_MODELS := rtl/common/macros/
FLIST := python3 dv/scripts/flist.py

# Regression settings
TESTS ?=
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 900
MUTANT_TIMEOUT ?= 900

include tools/tools.mk

TEST_OUT ?= build/test$(if $(filter-out $(DEFAULT_SIM),$(SIM)),/$(SIM))

.PHONY: all ci lint elab test coverage mutants synth pnr clean lint-checkers $(addprefix lint-,$(BUILDS)) model-check formal

all: lint elab test

# Run lint with elaboration, the regression with the model's cases, the
# coverage run, and the proofs with the mutants side by side, and close on
# the regression summary
ci: check-tools
	@bash dv/scripts/ci_streams.sh $(JOBS); status=$$?; \
	  echo "==== summary ===="; tail -n 1 $(TEST_OUT)/summary.txt; exit $$status

# Lint each build, and the default build with its checkers, strictly
LINT_TARGETS := $(addprefix lint-,$(BUILDS)) lint-checkers
lint: $(LINT_TARGETS)

LISTS = rtl/$(patsubst lint-%,%,$@).f
lint-checkers: LISTS = rtl/gt_tcqf.f $(CHECKERS)

$(LINT_TARGETS):
	@echo "-- lint $(LISTS)"
	@$(FLIST) check $(LISTS)
	@if $(FLIST) modules $(LISTS) | grep -x $(TOP) > /dev/null; then \
	  vlt="rtl/lint/waivers.vlt --top-module $(TOP)"; \
	  sl="-f rtl/lint/slang.f --top $(TOP)"; \
	else \
	  echo "note: $(TOP) is not listed yet, so every module is linted as a top level"; \
	  vlt="rtl/lint/waivers.vlt rtl/lint/unit_mode.vlt"; \
	  sl="-f rtl/lint/slang.f -f rtl/lint/slang_unit_mode.f"; \
	fi; \
	verilator --quiet --lint-only -Wall $$vlt $(addprefix -f ,$(LISTS)) && \
	slang -q $$sl $(addprefix -f ,$(LISTS)) && echo "lint $(LISTS) clean"

# Run the regression, or the tests named in TESTS. CI leaves out the tests
# that make coverage runs, so that each test runs once
COVERAGE_TESTS := dv/coverage/tests.list
EXCEPT ?=

test:
	@mkdir -p $(TEST_OUT)
	@python3 dv/scripts/run_tests.py --hook $(SIM_HOOK) --sim $(SIM) \
	  --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(if $(EXCEPT),--except $(EXCEPT)) $(TESTS) \
	  | tee $(TEST_OUT)/summary.txt

# Build the reference model's own cases and run them
MODEL_CHECK_OUT ?= build/model-check
model-check:
	@mkdir -p $(MODEL_CHECK_OUT)
	gcc -O2 -Wall -Idv/model -o $(MODEL_CHECK_OUT)/test_ref_model dv/model/test_ref_model.c dv/model/gt_ref_model.c
	$(MODEL_CHECK_OUT)/test_ref_model

# Measure line, branch and cover-point coverage of the RTL under Verilator
coverage:
	@python3 dv/scripts/coverage.py --out build/coverage --jobs $(JOBS) \
	  --timeout $(TEST_TIMEOUT) $(TESTS)

# Apply each mutant of the table to a copy and run its test
mutants:
	@SIM=$(SIM) SIM_HOOK=$(SIM_HOOK) JOBS=$(JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) \
	  bash dv/scripts/mutants_run.sh dv/mutants/mutants.tsv $(MUTANTS)

# Prove the FIFO, the read-modify-write pipeline and SECDED at small sizes
formal:
	@bash formal/run_proofs.sh

clean:
	rm -rf build
