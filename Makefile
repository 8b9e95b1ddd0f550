# Geldrop-RDMA build targets

# The engine holds every unit
LINT_TOPS ?= gdr_engine
ELAB_TOP ?= $(LINT_TOPS)
TESTS ?=
SEED ?= 1
TOP_BUILD_JOBS ?= 2
SYN_TOP ?= gdr_engine

.PHONY: lint test elab model mutants mutants-ci

lint:
	dv/scripts/lint.sh $(LINT_TOPS)

test:
	python3 dv/scripts/run_tests.py --seed $(SEED) --timeout 1800 --top-build-jobs $(TOP_BUILD_JOBS) $(TESTS)

elab:
	syn/elab.sh $(ELAB_TOP)

model:
	dv/scripts/model.sh

mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci

.PHONY: synth
synth:
	syn/synth.sh $(SYN_TOP)
