# Pereira-SLU build targets. Every target writes under $(BUILD).

BUILD ?= build
export TMPDIR := /tmp

.PHONY: all ci lint elab test model mutants clean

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

model:
	@bash model/run.sh $(BUILD)/model

mutants:
	@bash scripts/mutants.sh $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
