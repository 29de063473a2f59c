# Pereira-SLU build targets. Every target writes under $(BUILD).

BUILD ?= build
export TMPDIR := /tmp

# Files written by scripts/regmap.py from doc/registers.toml
REGMAP_OUTPUTS = include/pls_regs.h doc/registers.rst rtl/pls_csr_map_pkg.sv dv/tb/tb_regs.svh

.PHONY: all ci lint elab test model formal equiv mutants synth sta pnr pnr_report pnr_gate seeds long group coverage clean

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
	@bash scripts/lint.sh group_on GROUP_ENABLE=1
	@bash scripts/lint.sh group_on_8 --define PLS_MAX_SOCKETS=8 NUM_SOCKETS=8 GROUP_ENABLE=1
	@bash scripts/lint.sh group_8 --top pls_group --define PLS_MAX_SOCKETS=8 NUM_SOCKETS=8
	@bash scripts/lint.sh group_4 --top pls_group NUM_SOCKETS=4
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format is not on PATH"; exit 1; }
	@files=$$(find rtl dv formal syn -name '*.sv' -o -name '*.svh' | sort); \
	[ -n "$$files" ] || { echo "lint: no SystemVerilog files found"; exit 1; }; \
	status=0; \
	for f in $$files; do \
	  verible-verilog-format --verify "$$f" > /dev/null 2>&1 || { echo "lint: $$f does not match Verible's format"; status=1; }; \
	done; \
	[ $$status = 0 ] && echo "format: $$(echo "$$files" | wc -l) files match Verible's format"; \
	exit $$status

elab:
	@bash scripts/elab.sh default $(BUILD)/elab
	@bash scripts/elab.sh far_off $(BUILD)/elab -G FAR_ENABLE=0
	@bash scripts/elab.sh reg_off $(BUILD)/elab -G REG_ENABLE=0
	@bash scripts/elab.sh group_on $(BUILD)/elab -G GROUP_ENABLE=1
	@bash scripts/elab.sh group_on_8 $(BUILD)/elab -D PLS_MAX_SOCKETS=8 -G NUM_SOCKETS=8 -G GROUP_ENABLE=1

test:
	@bash scripts/test.sh $(BUILD)

# Fresh seeds of the stop, reset and link-fault tests, outside CI
seeds:
	@bash scripts/seeds.sh $(BUILD)

# Use cases 2 and 3 (fairness, weighted shares, isolation), and the
# eight-socket build strapped as two groups, outside CI
long:
	@status=0; \
	BUILD_DIR=$(BUILD)/long SOCKETS=4 JOBS=$${JOBS:-4} TEST_JOBS=$${TEST_JOBS:-3} bash dv/run_tests.sh dv/tests/cases/long.list || status=1; \
	BUILD_DIR=$(BUILD)/long SOCKETS=8 JOBS=$${JOBS:-4} TEST_JOBS=$${TEST_JOBS:-3} bash dv/run_tests.sh dv/tests/cases/group_long.list || status=1; \
	exit $$status

# The four-socket build strapped as two groups of two. Outside CI until the
# relay and the group straps of pls_top are on main.
group:
	@BUILD_DIR=$(BUILD)/group SOCKETS=4 JOBS=$${JOBS:-4} TEST_JOBS=$${TEST_JOBS:-3} bash dv/run_tests.sh dv/tests/cases/group.list

# Line and branch coverage of the last test run made with COVERAGE=1, and the
# functional bins of its system test logs
coverage:
	@python3 scripts/coverage.py $(BUILD)/tb/coverage --logs $(BUILD)/tb --long-logs $(BUILD)/long

model:
	@bash model/run.sh $(BUILD)/model

formal:
	@bash formal/run.sh $(BUILD)/formal

# Units at four sockets or fewer against their RTL of an earlier commit
equiv:
	@bash scripts/equiv.sh $(BUILD)/equiv

mutants:
	@bash scripts/mutants.sh $(BUILD)/mutants

# Synthesis and slow-corner timing in ASAP7, outside CI. The flow runs in
# SYN_DIR, outside the repository. DESIGN picks a unit to synthesize alone.
# The relay is built only with eight sockets, so DESIGN=pls_group takes its
# shell and the define. DESIGN=pls_arb8 and DESIGN=pls_xmsg8 do the same for
# the arbiter and the messenger at eight sockets.
SYN_DIR ?= $(abspath $(CURDIR)/../synth_build)
DESIGN ?= pls_top
SYN_DEFINES_pls_group = -D PLS_MAX_SOCKETS=8
SYN_DEFINES_pls_arb8 = -D PLS_MAX_SOCKETS=8
SYN_DEFINES_pls_xmsg8 = -D PLS_MAX_SOCKETS=8
SYN_SHELL = $(if $(SYN_DEFINES_$(DESIGN)),$(wildcard syn/$(DESIGN)_syn.f))
SYN_DESIGN = $(if $(SYN_SHELL),$(DESIGN)_syn,$(DESIGN))
SYN_WORK = $(SYN_DIR)/$(SYN_DESIGN)
SYN_FLOW = $(MAKE) -C $(SYN_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  PLS_ROOT=$(CURDIR) DESIGN_NAME=$(SYN_DESIGN) WORK_HOME=$(SYN_WORK) NUM_CORES=2 \
  $(if $(SYN_SHELL),PLS_FILES=$(CURDIR)/$(SYN_SHELL) PLS_DEFINES="$(SYN_DEFINES_$(DESIGN))")

synth:
	@mkdir -p $(SYN_WORK)
	$(SYN_FLOW) synth
	@$(MAKE) --no-print-directory sta

# Timing runs in OpenSTA on the Yosys netlist, outside the flow's loader.
SYN_RESULTS = $(SYN_WORK)/results/asap7/$(SYN_DESIGN)/base
SYN_REPORTS = $(SYN_WORK)/reports/asap7/$(SYN_DESIGN)/base
SYN_LOGS = $(SYN_WORK)/logs/asap7/$(SYN_DESIGN)/base

sta:
	@mkdir -p $(SYN_REPORTS) $(SYN_LOGS)
	@rm -f $(SYN_REPORTS)/pls_sta.rpt $(SYN_REPORTS)/pls_sta_paths.rpt $(SYN_REPORTS)/pls_sta_classes.rpt
	python3 syn/sta_ring.py $(SYN_RESULTS)/1_2_yosys.v $(SYN_DESIGN) > $(SYN_RESULTS)/pls_sta_ring.v
	DESIGN_NAME=$(SYN_DESIGN) PLS_LIB_DIR=$(FLOW_HOME)/platforms/asap7/lib/NLDM \
	  PLS_SYN_RESULTS=$(SYN_RESULTS) PLS_SYN_REPORTS=$(SYN_REPORTS) \
	  PLS_STA_RING=$(SYN_RESULTS)/pls_sta_ring.v \
	  sta -no_init -no_splash -threads 2 -exit syn/sta.tcl > $(SYN_LOGS)/pls_sta.log 2>&1
	@python3 scripts/syn_report.py $(SYN_REPORTS) $(SYN_RESULTS)

# Layout of one unit in ASAP7, outside CI. DESIGN=pls_<unit> picks the shell
# syn/pls_<unit>_syn.sv where there is one. The die is sized from the synthesis
# statistics before the rest of the flow runs.
PNR_DIR ?= $(abspath $(CURDIR)/../pnr_runs)
PNR_CORES ?= 4
PNR_SHELL = $(wildcard syn/$(DESIGN)_syn.f)
PNR_DESIGN = $(if $(PNR_SHELL),$(DESIGN)_syn,$(DESIGN))
PNR_FILES = $(if $(PNR_SHELL),$(CURDIR)/$(PNR_SHELL),$(CURDIR)/rtl/pls.f)
PNR_WORK = $(PNR_DIR)/$(PNR_DESIGN)
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_DESIGN)/base
PNR_FLOW = $(MAKE) -C $(PNR_WORK) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  PLS_ROOT=$(CURDIR) DESIGN_NAME=$(PNR_DESIGN) PLS_FILES=$(PNR_FILES) WORK_HOME=$(PNR_WORK) \
  NUM_CORES=$(PNR_CORES)

pnr:
	@test "$(DESIGN)" != pls_top || { echo "pnr: pls_top is not laid out, give DESIGN=pls_<unit>"; exit 1; }
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) synth
	box="$$(python3 syn/pnr_die.py $(PNR_REPORTS)/synth_stat.txt $(PNR_DESIGN))" && \
	  $(PNR_FLOW) PLS_DIE_AREA="$$(echo "$$box" | sed -n 1p)" PLS_CORE_AREA="$$(echo "$$box" | sed -n 2p)" \
	  PLS_PIN_TRACKS="$$(echo "$$box" | sed -n 3p)"
	@$(MAKE) --no-print-directory pnr_report

# The flow reports slack as the worst over both corners, so the routed design
# is timed again per corner (syn/pnr_corners.tcl) before the summary.
pnr_report:
	@rm -f $(PNR_REPORTS)/pls_corners.rpt
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_corners.tcl RUN_LOG_NAME_STEM=pls_corners > /dev/null
	@python3 scripts/pnr_report.py $(PNR_WORK)

# Control outputs of the routed netlist after reset from an unknown state
pnr_gate:
	@python3 scripts/pnr_gate_x.py --build $(abspath $(BUILD))/gate_x $(PNR_WORK)

clean:
	rm -rf $(BUILD)
