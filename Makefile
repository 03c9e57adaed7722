# ============================================================================
# Makefile
# Lint, test, design read, protocol model and sign-off targets
# ============================================================================

BUILD    ?= build
TOP_LIST := rtl/top/top.f

# Tops laid out by make pnr
PNR_TOPS ?= jlb_top
PNR_CORES ?= 4

include tools/tools.mk
include tools/synth.mk
include tools/pnr.mk
include tools/resets.mk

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
	rtl/auth/auth.f:jlb_auth \
	rtl/mbist/mbist.f:jlb_mbist \
	rtl/mbist/mbist.f:jlb_bisr

# Units whose own tests pass; their share of the mutants runs in CI
MUTANT_UNITS := snet ep dp iso common auth sched mbist
MUTANT_JOBS  ?= $(shell nproc)

# Generated test inputs, shared by the test, mutant and coverage runs
CASES    ?= $(BUILD)/cases

TEST_LISTS := dv/tests.txt \
	dv/tb/common_tb/tests.txt \
	dv/tb/iso/tests.txt \
	dv/tb/ring/tests.txt \
	dv/tb/auth/tests.txt \
	dv/tb/cluster/tests.txt \
	dv/tb/mbist/tests.txt \
	dv/tb/top/tests.txt \
	dv/tb/memmodel/tests.txt \
	dv/tb/sched_extra/tests.txt \
	dv/tests_random_init.txt \
	dv/tb/cov_extra/tests.txt

.PHONY: all lint test elab synth model mutants formal coverage tables clean \
	pnr pnr-synth pnr-layout pnr-check pnr-eq pnr-gl resets resets-query

all: lint test elab

lint:
	scripts/lint.sh $(BUILD)/lint $(LINT_BUILDS)

test:
	python3 scripts/run_tests.py --build $(BUILD)/test --summary $(BUILD)/test/summary \
		--shared-cases $(CASES) $(TEST_LISTS)

elab: elab-run

synth: synth-run

mutants:
	python3 scripts/mutants.py run --build $(BUILD)/mutants --summary $(BUILD)/mutants/summary \
		--units $(MUTANT_UNITS) --lists $(TEST_LISTS) --cases $(CASES) --jobs $(MUTANT_JOBS)

coverage:
	bash dv/coverage/run.sh $(BUILD)/coverage $(CASES)

formal:
	bash dv/formal/run.sh $(BUILD)/formal

model:
	bash model/run.sh $(BUILD)/model

tables:
	python3 scripts/gen_tables.py

# ----------------------------------------------------------------------------
# Reset structure, outside the per-landing CI
# ----------------------------------------------------------------------------

# Synthesis of jlb_top, then the query of its reset and set pins and of the
# inputs of the por_n registers. resets-query reads a netlist already made,
# such as one of reduced effort given as RESETS_NETLIST.
resets:
	$(MAKE) --no-print-directory synth-run SYNTH_ONLY=jlb_top
	$(MAKE) --no-print-directory resets-query

resets-query: resets-netlist
	yosys -q -p "read_slang --keep-hierarchy -f $(TOP_LIST) --top $(RESETS_TOP); tee -q -o $(BUILD)/resets/instances.txt ls"
	python3 scripts/check_resets.py --top $(RESETS_TOP) \
		--netlist $(BUILD)/resets/$(RESETS_TOP).json --instances $(BUILD)/resets/instances.txt \
		--liberty $(SYNTH_LIBS) --waivers syn/reset_waivers.txt --report $(BUILD)/resets/report.txt

# ----------------------------------------------------------------------------
# Sign-off, outside the per-landing CI
# ----------------------------------------------------------------------------

# Synthesis, layout at both corners, the report check, the equivalence
# proofs and the gate-level runs. Every part runs even when one before it
# fails, and the last line says which failed.
PNR_STEPS := pnr-synth pnr-layout pnr-check pnr-eq pnr-gl

pnr:
	@start=$$(date +%s); failed=""; \
	for step in $(PNR_STEPS); do \
	  echo "pnr: $$step"; \
	  $(MAKE) --no-print-directory $$step || failed="$$failed $$step"; \
	done; \
	seconds=$$(( $$(date +%s) - start )); \
	if [ -z "$$failed" ]; then echo "pnr: PASS in $$seconds s"; \
	else echo "pnr: FAIL in $$seconds s:$$failed"; exit 1; fi

pnr-synth:
	$(MAKE) --no-print-directory synth-run SYNTH_ONLY="$(sort $(PNR_TOPS) jlb_top)" SYNTH_THREADS=$(PNR_CORES) SYNTH_STAGES=1

pnr-layout: pnr-layout-run

pnr-check: pnr-check-run

pnr-eq: pnr-eq-run

pnr-gl: pnr-gl-run

clean:
	rm -rf $(BUILD)
