# Geldrop-RDMA build targets

# The engine holds every unit
LINT_TOPS ?= gdr_engine
ELAB_TOP ?= $(LINT_TOPS)
TESTS ?=
SEED ?= 1
TOP_BUILD_JOBS ?= 2
SYN_TOP ?= gdr_engine

.PHONY: lint test regress elab model mutants mutants-ci

lint:
	dv/scripts/lint.sh $(LINT_TOPS)

# Two-engine tests in their CI form (+ci)
test:
	python3 dv/scripts/run_tests.py --seed $(SEED) --timeout 3600 --top-build-jobs $(TOP_BUILD_JOBS) $(TESTS)

# Every test in its full form, then the throughput and recovery figures
regress:
	python3 dv/scripts/run_tests.py --full --build build/regress --seed $(SEED) --timeout 7200 \
	  --top-build-jobs $(TOP_BUILD_JOBS) $(TESTS); \
	status=$$?; \
	grep -h -e '^tb: throughput ' -e '^tb: other clients' build/regress/throughput/sim.log || status=1; \
	grep -h '^tb: recovery:' build/regress/sack_recovery/sim.log || status=1; \
	exit $$status

elab:
	syn/elab.sh $(ELAB_TOP)

model:
	dv/scripts/model.sh

mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci

# Selective-recovery sample at one seed, its lossless and lossy runs one after the other on the
# make test build; fails when a target is missed
.PHONY: recovery
recovery:
	python3 dv/scripts/recovery.py --seed $(SEED)

.PHONY: synth
synth:
	syn/synth.sh $(SYN_TOP)
