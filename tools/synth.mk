# ============================================================================
# synth.mk
# Synthesis of the block and its units
# ============================================================================

# ----------------------------------------------------------------------------
# Libraries
# ----------------------------------------------------------------------------

# RVT NLDM libraries of the slow (WC) corner, as the platform's config.mk names
# them. They are read where the platform is installed and never copied.
PLATFORM_DIR      ?= $(FLOW_HOME)/platforms/asap7
SYNTH_LIB_DIR     ?= $(PLATFORM_DIR)/lib/NLDM
SYNTH_LIBS        ?= \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
	$(SYNTH_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz

# The platform's own list of cells that are not used
SYNTH_DONT_USE    ?= *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# ----------------------------------------------------------------------------
# Tops
# ----------------------------------------------------------------------------

# file list:top:constraints; the block first, then every unit synthesized alone
SYNTH_BUILDS      ?= \
	rtl/top/top.f:jlb_top:syn/jlb_top.sdc \
	rtl/top/domain.f:jlb_domain:syn/jlb_unit.sdc \
	rtl/sched/sched.f:jlb_sched:syn/jlb_unit.sdc \
	rtl/sched/sched.f:jlb_regs:syn/jlb_unit.sdc \
	rtl/snet/snet.f:jlb_snet_host:syn/jlb_unit.sdc \
	rtl/snet/snet.f:jlb_snet_node:syn/jlb_unit.sdc \
	rtl/ep/ep.f:jlb_ep:syn/jlb_unit.sdc \
	rtl/dp/dp.f:jlb_dp:syn/jlb_unit.sdc \
	rtl/iso/iso.f:jlb_iso:syn/jlb_unit.sdc \
	rtl/auth/auth.f:jlb_auth:syn/jlb_unit.sdc \
	rtl/mbist/mbist.f:jlb_mbist:syn/jlb_unit.sdc \
	rtl/mbist/mbist.f:jlb_bisr:syn/jlb_unit.sdc

# Restrict a run to some tops, as in make synth SYNTH_ONLY="jlb_dp jlb_ep"
SYNTH_ONLY        ?=

SYNTH_CMD         ?= gatesyn
SYNTH_SCRIPT      ?= tools/synth.tcl
SYNTH_THREADS     ?= 8

# 1 writes the inner stages of each run, the hints of the equivalence check
SYNTH_STAGES      ?=

# gatesyn reads the reference pin of a port delay as the clock at that pin and
# tells so with SDC-002. Synthesis has ideal clocks and times no hold, so the
# minimum output delays against a register's clock pin lose nothing there, and
# that message alone does not fail the top.
SYNTH_SDC_READ_AS ?= -reference_pin is read as the clock at that pin

# ----------------------------------------------------------------------------
# Recipe
# ----------------------------------------------------------------------------

# Each top gets its folder $(BUILD)/synth/<top> with the log, the reports, the
# netlist and summary.txt. DESIGN_NAME tells the unit constraints which unit
# they time, as the layout flow does. The slack of the layout estimate
# (FLOW-040) is added to summary.txt from the log, and the table of all tops is
# $(BUILD)/synth/summary.txt. A constraint that could not be applied (SDC-002)
# fails the top, because the run would time a design other than the one meant.
SYNTH_COLUMNS     := top cells flops area_um2 wns_estimate wns_clk wns_tck run_s

synth-run:
	@mkdir -p $(BUILD)/synth
	@status=0; table=$(BUILD)/synth/summary.txt; \
	echo "$(SYNTH_COLUMNS)" | awk '{ for (i = 1; i <= NF; i++) printf "%-14s", $$i; print "" }' > $$table; \
	for build in $(SYNTH_BUILDS); do \
	  list=$${build%%:*}; rest=$${build#*:}; top=$${rest%%:*}; sdc=$${rest#*:}; \
	  if [ -n "$(SYNTH_ONLY)" ] && ! echo " $(SYNTH_ONLY) " | grep -q " $$top "; then continue; fi; \
	  if [ ! -f $$list ]; then echo "synth: $$list missing, $$top fails"; status=1; continue; fi; \
	  dir=$(BUILD)/synth/$$top; rm -rf $$dir; mkdir -p $$dir; \
	  echo "synth: $$top"; \
	  if DESIGN_NAME=$$top $(SYNTH_CMD) $(SYNTH_SCRIPT) $$top $$list $$sdc $$dir $(SYNTH_THREADS) \
	       "$(SYNTH_LIBS)" "$(SYNTH_DONT_USE)" "$(SYNTH_STAGES)" > $$dir/synth.log 2>&1 \
	     && [ -f $$dir/summary.txt ]; then \
	    grep -h "FLOW-04[0-2]" $$dir/synth.log; \
	    if grep -h "SDC-002" $$dir/synth.log | grep -v -F -- "$(SYNTH_SDC_READ_AS)"; then \
	      echo "synth: $$top constraints not applied"; status=1; fi; \
	    sed -n -e 's/.*FLOW-040.* is met with \([0-9.]*\) ps.*/wns_estimate \1/p' \
	           -e 's/.*FLOW-040.* is missed by \([0-9.]*\) ps.*/wns_estimate -\1/p' \
	      $$dir/synth.log >> $$dir/summary.txt; \
	    awk -v columns="$(SYNTH_COLUMNS)" \
	      '{ value[$$1] = $$2 } \
	       END { n = split(columns, name, " "); \
	             for (i = 1; i <= n; i++) printf "%-14s", (name[i] in value) ? value[name[i]] : "-"; \
	             print "" }' $$dir/summary.txt >> $$table; \
	  else \
	    tail -n 20 $$dir/synth.log; echo "synth: $$top failed"; status=1; \
	  fi; \
	done; \
	cat $$table; exit $$status
