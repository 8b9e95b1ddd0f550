# Geldrop-RDMA build targets

# The engine holds every unit
LINT_TOPS ?= gdr_engine
ELAB_TOP ?= $(LINT_TOPS)
TESTS ?=
SEED ?= 1
TOP_BUILD_JOBS ?= 2
SYN_TOP ?= gdr_engine

.PHONY: lint test test-macros regress elab model mutants mutants-ci

lint:
	dv/scripts/lint.sh $(LINT_TOPS)

# Two-engine tests in their CI form (+ci)
test:
	python3 dv/scripts/run_tests.py --seed $(SEED) --timeout 3600 --top-build-jobs $(TOP_BUILD_JOBS) $(TESTS)

# Two-engine tests in their CI form on the synthesized RAM configuration: the ASAP7 macros in
# place of the behavioural RAMs, each defined by its model. TOP_OPTIONS adds build options, such
# as +define+TB_ONLY with the test files that TESTS needs.
MACRO_MODELS := $(sort $(wildcard dv/models/*.sv))
TOP_TESTS := $(sort $(notdir $(patsubst %/files.f,%,$(wildcard dv/top/*/files.f))))
TOP_OPTIONS ?=
test-macros:
	python3 dv/scripts/run_tests.py --build build/macros --seed $(SEED) --timeout 3600 \
	  --top-build-jobs $(TOP_BUILD_JOBS) $(if $(JOBS),--jobs $(JOBS)) \
	  --top-option +define+GDR_ASAP7_MACROS $(addprefix --top-option ,$(MACRO_MODELS)) \
	  $(addprefix --top-option ,$(TOP_OPTIONS)) $(or $(TESTS),$(TOP_TESTS))

# Every test in its full form, then the throughput and recovery figures, then the two-engine
# tests on the macro build
regress:
	python3 dv/scripts/run_tests.py --full --build build/regress --seed $(SEED) --timeout 7200 $(if $(JOBS),--jobs $(JOBS)) \
	  --top-build-jobs $(TOP_BUILD_JOBS) $(TESTS); \
	status=$$?; \
	grep -h -e '^tb: throughput ' -e '^tb: other clients' build/regress/throughput/sim.log || status=1; \
	grep -h '^tb: recovery:' build/regress/sack_recovery/sim.log || status=1; \
	$(MAKE) --no-print-directory test-macros || status=1; \
	exit $$status

elab:
	syn/elab.sh $(ELAB_TOP)

model:
	dv/scripts/model.sh

mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci

# Selective-recovery sample at the seeds SEEDS (default SEED) on the make test build: the lossless
# run of the first seed builds the model, then the other runs go RECOVERY_JOBS at a time, each in
# its own folder; fails when a target is missed
SEEDS ?= $(SEED)
RECOVERY_JOBS ?= 2
.PHONY: recovery
recovery:
	python3 dv/scripts/recovery.py --seeds $(SEEDS) --jobs $(RECOVERY_JOBS)

.PHONY: synth pnr gate-top
synth:
	syn/synth.sh $(SYN_TOP)

# Lay out every unit of syn/units.txt (or the units PNR_UNITS names), PNR_JOBS at a time
PNR_UNITS ?=
pnr:
	syn/pnr.sh $(PNR_UNITS)

# One two-engine test (GATE_TEST) with the netlists GATE_NETLISTS in place of their units' RTL,
# by default every final layout of make pnr
GATE_NETLISTS ?= $(wildcard build/pnr/*/results/asap7/*/base/6_final.v)
GATE_TEST ?= latency
gate-top:
	python3 syn/gate_top.py --bench $(GATE_TEST) --build-jobs $(TOP_BUILD_JOBS) $(GATE_NETLISTS)
