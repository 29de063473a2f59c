# Pereira-SLU build targets. Every target writes under $(BUILD).

BUILD ?= build
export TMPDIR := /tmp

.PHONY: all ci lint elab test seeds model formal mutants synth clean

all: lint elab test

ci:
	@BUILD=$(BUILD) bash scripts/ci.sh

lint:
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

model:
	@bash model/run.sh $(BUILD)/model

formal:
	@bash formal/run.sh $(BUILD)/formal

mutants:
	@bash scripts/mutants.sh $(BUILD)/mutants

# Synthesis and floorplan timing of the whole block in ASAP7, outside CI
synth:
	@mkdir -p $(BUILD)/syn
	$(MAKE) -C $(BUILD)/syn -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  PLS_ROOT=$(CURDIR) WORK_HOME=$(CURDIR)/$(BUILD)/syn NUM_CORES=$$(nproc) synth

clean:
	rm -rf $(BUILD)
