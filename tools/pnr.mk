# ============================================================================
# pnr.mk
# Layout, equivalence and gate-level runs of the sign-off flow
# ============================================================================

# ----------------------------------------------------------------------------
# Layout
# ----------------------------------------------------------------------------

# The stock flow of OpenROAD-flow-scripts runs with laypnr in place of
# openroad, and takes the netlist of make synth instead of its own synthesis.
PNR_EXE           ?= $(shell command -v laypnr)
PNR_FLOW_MAKEFILE ?= $(FLOW_HOME)/Makefile
PNR_CONFIG        ?= syn/config.mk
PNR_TOPS          ?= jlb_top
PNR_CORES         ?= 4

# Each top runs in $(BUILD)/pnr/<top>, which is the flow's WORK_HOME. The
# flow ends with its own GDS merge in KLayout, after the final report.
pnr-layout-run:
	@status=0; \
	for top in $(PNR_TOPS); do \
	  dir=$(abspath $(BUILD))/pnr/$$top; netlist=$(abspath $(BUILD))/synth/$$top/$$top.v; \
	  if [ ! -f $$netlist ]; then echo "pnr: $$netlist missing, $$top fails"; status=1; continue; fi; \
	  if [ -z "$(PNR_EXE)" ]; then echo "pnr: laypnr not found, $$top fails"; status=1; continue; fi; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  echo "pnr: $$top in $$dir"; \
	  start=$$(date +%s); \
	  if ( cd $$dir && env MAKEFLAGS= make -f $(PNR_FLOW_MAKEFILE) \
	         DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$$top WORK_HOME=$$dir \
	         SYNTH_NETLIST_FILES=$$netlist OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(PNR_CORES) \
	         $$dir/logs/asap7/$$top/base/6_report.log $$dir/results/asap7/$$top/base/6_final.v \
	         $$dir/results/asap7/$$top/base/6_final.gds ) \
	       > $$dir/flow.log 2>&1; then \
	    echo "pnr: $$top layout done in $$(( $$(date +%s) - start )) s"; \
	    gds=$$dir/results/asap7/$$top/base/6_final.gds; \
	    merge=$$(grep -o "Elapsed time: [0-9:.]*" $$dir/logs/asap7/$$top/base/6_1_merge.log | tail -n 1); \
	    echo "pnr: $$top GDS $$(stat -c %s $$gds) bytes, merge $${merge:-time not found}"; \
	  else \
	    tail -n 30 $$dir/flow.log; echo "pnr: $$top layout failed"; status=1; \
	  fi; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Sign-off check of the layout reports
# ----------------------------------------------------------------------------

PNR_CLOCKS        ?= clk=2222 tck=20000

pnr-check-run:
	@python3 scripts/check_pnr.py $(foreach clock,$(PNR_CLOCKS),--period $(clock)) \
	  $(foreach top,$(PNR_TOPS),--gds $(abspath $(BUILD))/pnr/$(top)/results/asap7/$(top)/base/6_final.gds) \
	  $(foreach top,$(PNR_TOPS),$(abspath $(BUILD))/pnr/$(top)/reports/asap7/$(top)/base/signoff.rpt)

# ----------------------------------------------------------------------------
# Equivalence of the routed netlists
# ----------------------------------------------------------------------------

# gatesyn writes the RTL as a flat reference and eqcheck proves the routed
# netlist against it. eqcheck refuses inputs in its working folder, so they go
# one folder below. Both clocks count and the control rule is off, because
# the unlock unit has two clocks; glitches and crossings are therefore not
# checked here. The inner stages of synthesis guide the search; nothing in
# them is believed. Only exit 0 passes, 2 (no answer) fails.
EQ_REF_CMD        ?= gatesyn ref
EQ_CMD            ?= eqcheck
EQ_WALL_S         ?= 3600
EQ_THREADS        ?= $(PNR_CORES)

pnr-eq-run:
	@status=0; \
	for top in $(PNR_TOPS); do \
	  list=$$(for build in $(SYNTH_BUILDS); do \
	            rest=$${build#*:}; [ "$${rest%%:*}" = "$$top" ] && echo $${build%%:*}; done | head -n 1); \
	  dir=$(abspath $(BUILD))/pnr/$$top/eq; routed=$(abspath $(BUILD))/pnr/$$top/results/asap7/$$top/base/6_final.v; \
	  rm -rf $$dir; mkdir -p $$dir/in; \
	  if [ -z "$$list" ] || [ ! -f "$$list" ]; then echo "eq: no file list for $$top, fails"; status=1; continue; fi; \
	  if [ ! -f $$routed ]; then echo "eq: $$routed missing, $$top fails"; status=1; continue; fi; \
	  cp $$routed $$dir/in/net.v; \
	  stages=$(abspath $(BUILD))/synth/$$top/stages; \
	  if [ -d $$stages ]; then cp -r $$stages $$dir/in/stages; fi; \
	  sources=$$(sed -e 's://.*$$::' -e 's:#.*$$::' $$list | tr -s ' \t' '\n' | grep .); \
	  if ! $(EQ_REF_CMD) --top $$top $(foreach lib,$(SYNTH_LIBS),--lib $(lib)) \
	         -o $$dir/in/ref.v --findings $$dir/in/findings.txt $$sources > $$dir/ref.log 2>&1; then \
	    tail -n 20 $$dir/ref.log; echo "eq: reference of $$top failed"; status=1; continue; fi; \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: $$top"; \
	    echo "verilog_design2_top: $$top"; \
	    printf "liberty_files: ["; sep=""; \
	    for lib in $(SYNTH_LIBS); do printf "%s'%s'" "$$sep" "$$lib"; sep=", "; done; echo "]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    if grep -q "^ *input *tck *;" $$dir/in/net.v; then echo "clock: ['clk', 'tck']"; else echo "clock: ['clk']"; fi; \
	    echo "control_rule: off"; \
	    if [ -d $$dir/in/stages ]; then echo "hints: ['in/stages']"; fi; \
	    echo "threads: $(EQ_THREADS)"; \
	    echo "budget_wall_s: $(EQ_WALL_S)"; \
	    echo "report_json: report.json"; \
	  } > $$dir/job.yaml; \
	  start=$$(date +%s); \
	  ( cd $$dir && $(EQ_CMD) --config job.yaml > eq.log 2>&1 ); code=$$?; \
	  verdict=$$(grep -o "Verdict: .*" $$dir/eq.log | tail -n 1 | cut -c1-160); \
	  echo "eq: $$top exit $$code in $$(( $$(date +%s) - start )) s: $$verdict"; \
	  [ $$code -eq 0 ] || status=1; \
	done; \
	exit $$status

# ----------------------------------------------------------------------------
# Gate-level simulation of the synthesized netlist
# ----------------------------------------------------------------------------

# The netlist runs from X with the platform's cell models and no timing. Its
# top is renamed so that the testbench wrapper can stand in for jlb_top, and
# the live probe points of the wrapper are written from the netlist's
# registers. Each test of GL_TESTS runs on the RTL and on the netlist, and
# its verdicts and measures must be equal on both. The group cases left out
# force a ring link or the scheduler, or watch the endpoint abort, which the
# wrapper cannot do on the netlist.
GL_CELL_DIR       ?= $(PLATFORM_DIR)/verilog/stdcell
GL_CELLS          ?= $(wildcard $(GL_CELL_DIR)/asap7sc7p5t_*RVT*.v) $(GL_CELL_DIR)/empty.v
GL_SIM_OPTS       ?= -nospecify
GL_TOP            ?= jlb_top
GL_TESTS          ?= top_keyoff_one \
	top_group_two top_group_three top_group_four top_group_beside top_group_memory \
	top_group_load_s0 top_group_load_s2 top_group_g3_two_members \
	top_group_error_attempt_limit top_group_error_power_loss \
	top_group_error_reset_por top_group_error_reset_rst top_group_error_reset_trst \
	top_group_br3_iso_timeout top_group_br4_over_budget top_group_br4_powered_down \
	top_los_after_loc top_los_group top_los_abort_launch top_los_abort_capture \
	top_los_stall_s0 top_los_late_seed top_los_diag top_los_tfaults300 \
	top_chain_last_pattern top_chain_every_s2
GL_TEST_LIST      ?= dv/tb/top/tests.txt
GL_PROBES         ?= dv/tb/gl/probes.txt
GL_CASES          ?=

pnr-gl-run:
	@dir=$(abspath $(BUILD))/gl; netlist=$(abspath $(BUILD))/synth/$(GL_TOP)/$(GL_TOP).v; status=0; \
	rm -rf $$dir; mkdir -p $$dir; \
	if [ ! -f $$netlist ]; then echo "gl: $$netlist missing"; exit 1; fi; \
	if [ -z "$(strip $(GL_TESTS))" ]; then echo "gl: GL_TESTS is empty"; exit 1; fi; \
	sed 's/^module $(GL_TOP)(/module $(GL_TOP)_netlist(/' $$netlist > $$dir/$(GL_TOP)_netlist.v; \
	grep -q "^module $(GL_TOP)_netlist(" $$dir/$(GL_TOP)_netlist.v || { echo "gl: netlist top not renamed"; exit 1; }; \
	python3 dv/tb/gl/gen_probes.py --netlist $$netlist --map $(GL_PROBES) --out $$dir/jlb_gl_taps.svh \
	  || { echo "gl: probe registers not found"; exit 1; }; \
	start=$$(date +%s); \
	$(SIM) $(SIM_OPTS) $(GL_SIM_OPTS) +incdir+$$dir -f dv/tb/gl/tb_gl.f dv/tb/gl/tb_gl_reset.sv $$dir/$(GL_TOP)_netlist.v \
	  $(GL_CELLS) $(SIM_TOP_OPT) tb_gl_reset $(SIM_SEED_OPT) 1 > $$dir/reset.log 2>&1; code=$$?; \
	if [ $$code -eq 0 ] && grep -qx "TEST PASSED" $$dir/reset.log && ! grep -q "^TEST FAILED" $$dir/reset.log; then \
	  echo "gl: reset X check passed in $$(( $$(date +%s) - start )) s"; \
	else \
	  grep "^X at\|TEST FAILED\|rror" $$dir/reset.log | head -n 20; echo "gl: reset X check failed (exit $$code)"; status=1; \
	fi; \
	cases=$(if $(GL_CASES),$(abspath $(GL_CASES)),$$dir/test/_cases); \
	if [ -z "$(GL_CASES)" ]; then \
	  python3 scripts/run_tests.py --build $$dir/test --generate-only --only $(firstword $(GL_TESTS)) $(GL_TEST_LIST) \
	    > $$dir/cases.log 2>&1 || { tail -n 5 $$dir/cases.log; echo "gl: case generation failed"; exit 1; }; \
	fi; \
	casedir=$$cases/$$(dirname $(GL_TEST_LIST)); \
	for test in $(GL_TESTS); do \
	  args=$$(awk -v name=$$test '$$1 == name { seed = $$4; $$1 = $$2 = $$3 = $$4 = ""; print seed, $$0 }' $(GL_TEST_LIST)); \
	  seed=$${args%% *}; plusargs=$${args#* }; \
	  if [ -z "$$seed" ]; then echo "gl: $$test not in $(GL_TEST_LIST)"; status=1; continue; fi; \
	  for run in rtl gl; do \
	    start=$$(date +%s); log=$$dir/$${test}_$$run.log; \
	    if [ $$run = rtl ]; then files="-f dv/tb/top/tb.f"; \
	    else files="+incdir+$$dir -f dv/tb/gl/tb_gl_top.f $$dir/$(GL_TOP)_netlist.v $(GL_CELLS) $(GL_SIM_OPTS)"; fi; \
	    $(SIM) $(SIM_OPTS) $$files $(SIM_TOP_OPT) tb_top $(SIM_SEED_OPT) $$seed +casedir=$$casedir $$plusargs \
	      > $$log 2>&1; code=$$?; \
	    if [ $$code -eq 0 ] && grep -qx "TEST PASSED" $$log && ! grep -q "^TEST FAILED" $$log; then \
	      echo "gl: $$test on the $$run passed in $$(( $$(date +%s) - start )) s"; \
	    else \
	      grep "TEST FAILED\|rror" $$log | head -n 10; \
	      echo "gl: $$test on the $$run failed (exit $$code) in $$(( $$(date +%s) - start )) s"; status=1; \
	    fi; \
	    grep "^fault collector:\|^MEASURE" $$log > $$dir/$${test}_verdicts_$$run.txt; \
	  done; \
	  rtl=$$dir/$${test}_verdicts_rtl.txt; gl=$$dir/$${test}_verdicts_gl.txt; \
	  if [ ! -s $$rtl ]; then echo "gl: no verdicts in the RTL run of $$test"; status=1; \
	  elif cmp -s $$rtl $$gl; then \
	    echo "gl: the $$(grep -c "^fault" $$gl) verdicts and $$(grep -c "^MEASURE" $$gl) measures of $$test on the netlist equal those of the RTL"; \
	  else \
	    diff $$rtl $$gl | head -n 20; echo "gl: verdicts of $$test differ"; status=1; \
	  fi; \
	done; \
	exit $$status
