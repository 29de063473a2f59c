# Pereira-SLU build targets. Every target writes under $(BUILD).

BUILD ?= build
export TMPDIR := /tmp

# Files written by scripts/regmap.py from doc/registers.toml
REGMAP_OUTPUTS = include/pls_regs.h doc/registers.rst rtl/pls_csr_map_pkg.sv dv/tb/tb_regs.svh

.PHONY: all ci lint elab test model formal mutants synth sta seeds long coverage clean

all: lint elab test

ci:
	@BUILD=$(BUILD) bash scripts/ci.sh

lint:
	@python3 scripts/regmap.py --out $(BUILD)/regmap
	@for f in $(REGMAP_OUTPUTS); do \
	  cmp -s $$f $(BUILD)/regmap/$$f || { echo "lint: $$f differs from doc/registers.toml, run scripts/regmap.py"; exit 1; }; \
	done
	@echo "regmap: generated files match"
	@bash scripts/lint.sh default
	@bash scripts/lint.sh far_off FAR_ENABLE=0
	@bash scripts/lint.sh reg_off REG_ENABLE=0

elab:
	@bash scripts/elab.sh default $(BUILD)/elab
	@bash scripts/elab.sh far_off $(BUILD)/elab -G FAR_ENABLE=0
	@bash scripts/elab.sh reg_off $(BUILD)/elab -G REG_ENABLE=0

test:
	@bash scripts/test.sh $(BUILD)

# Fresh seeds of the stop, reset and link-fault tests, outside CI
seeds:
	@bash scripts/seeds.sh $(BUILD)

# Use cases 2 and 3 (fairness, weighted shares, isolation), outside CI
long:
	@BUILD_DIR=$(BUILD)/long SOCKETS=4 JOBS=$${JOBS:-4} TEST_JOBS=$${TEST_JOBS:-3} bash dv/run_tests.sh dv/tests/cases/long.list

# Line and branch coverage of the last test run made with COVERAGE=1
coverage:
	@python3 scripts/coverage.py $(BUILD)/tb/coverage

model:
	@bash model/run.sh $(BUILD)/model

formal:
	@bash formal/run.sh $(BUILD)/formal

mutants:
	@bash scripts/mutants.sh $(BUILD)/mutants

# Synthesis and slow-corner timing in ASAP7, outside CI. The flow runs in
# SYN_DIR, outside the repository. DESIGN picks a unit to synthesize alone.
SYN_DIR ?= $(abspath $(CURDIR)/../synth_build)
DESIGN ?= pls_top
SYN_WORK = $(SYN_DIR)/$(DESIGN)
SYN_FLOW = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  PLS_ROOT=$(CURDIR) DESIGN_NAME=$(DESIGN) WORK_HOME=$(SYN_WORK) NUM_CORES=2

synth:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	@$(MAKE) --no-print-directory sta

sta:
	$(SYN_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=pls_sta
	@python3 scripts/syn_report.py $(SYN_WORK)/reports/asap7/$(DESIGN)/base \
	  $(SYN_WORK)/results/asap7/$(DESIGN)/base

clean:
	rm -rf $(BUILD)
