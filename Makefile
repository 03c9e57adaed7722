# ============================================================================
# Makefile
# Lint, test, design read and protocol model targets
# ============================================================================

BUILD    ?= build
TOP_LIST := rtl/top/top.f

include tools/tools.mk
include tools/synth.mk

# ----------------------------------------------------------------------------
# Shipped file lists and their tops
# ----------------------------------------------------------------------------

LINT_BUILDS := \
	rtl/top/top.f:jlb_top \
	rtl/top/domain.f:jlb_domain \
	rtl/snet/snet.f:jlb_snet_host \
	rtl/ep/ep.f:jlb_ep \
	rtl/dp/dp.f:jlb_dp \
	rtl/sched/sched.f:jlb_sched \
	rtl/iso/iso.f:jlb_iso \
	rtl/auth/auth.f:jlb_auth

# Units whose own tests pass; their share of the mutants runs in CI
MUTANT_UNITS := snet ep dp iso common auth sched

TEST_LISTS := dv/tests.txt \
	dv/tb/common_tb/tests.txt \
	dv/tb/iso/tests.txt \
	dv/tb/ring/tests.txt \
	dv/tb/auth/tests.txt \
	dv/tb/cluster/tests.txt \
	dv/tb/top/tests.txt \
	dv/tb/sched_extra/tests.txt \
	dv/tb/cov_extra/tests.txt

.PHONY: all lint test elab synth model mutants formal coverage tables clean

all: lint test elab

lint:
	scripts/lint.sh $(BUILD)/lint $(LINT_BUILDS)

test:
	python3 scripts/run_tests.py --build $(BUILD)/test --summary $(BUILD)/test/summary $(TEST_LISTS)

elab: elab-run

synth: synth-run

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --summary $(BUILD)/mutants/summary \
		--units $(MUTANT_UNITS) --lists $(TEST_LISTS)

coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage

formal:
	bash dv/formal/run.sh $(BUILD)/formal

model:
	bash model/run.sh $(BUILD)/model

tables:
	python3 scripts/gen_tables.py

clean:
	rm -rf $(BUILD)
