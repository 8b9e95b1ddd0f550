# Geldrop-RDMA build targets

LINT_TOPS ?= gdr_crc32_512 gdr_ctx_ram gdr_fifo gdr_ram_1p gdr_ram_1r1w gdr_reset_sync \
             gdr_rr_arb gdr_skid gdr_doorbell gdr_send_sched
ELAB_TOP ?= $(LINT_TOPS)
TESTS ?=
SEED ?= 1

.PHONY: lint test elab model mutants mutants-ci

lint:
	dv/scripts/lint.sh $(LINT_TOPS)

test:
	python3 dv/scripts/run_tests.py --seed $(SEED) $(TESTS)

elab:
	syn/elab.sh $(ELAB_TOP)

model:
	dv/scripts/model.sh

mutants:
	dv/mutants/run.sh

mutants-ci:
	dv/mutants/run.sh --ci
