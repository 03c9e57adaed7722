# ============================================================================
# tools.mk
# Commands and options of the team's EDA tools
# ============================================================================

# ----------------------------------------------------------------------------
# Simulation
# ----------------------------------------------------------------------------

# Compiles and runs in one call; exits 1 on $error or a failed assertion
SIM          ?= poppy sim
SIM_OPTS     ?= --timescale 1ns/1ps
SIM_SEED_OPT ?= --seed
SIM_TOP_OPT  ?= --top

# Random two-state start of the named modules; {seed} is the test's start seed
SIM_RANDOM_INIT_OPT   ?= --two-state=random:{seed}
SIM_RANDOM_MODULE_OPT ?= --two-state-module

export JLB_SIM                   = $(SIM) $(SIM_OPTS)
export JLB_SIM_SEED_OPT          = $(SIM_SEED_OPT)
export JLB_SIM_TOP_OPT           = $(SIM_TOP_OPT)
export JLB_SIM_RANDOM_INIT_OPT   = $(SIM_RANDOM_INIT_OPT)
export JLB_SIM_RANDOM_MODULE_OPT = $(SIM_RANDOM_MODULE_OPT)

# ----------------------------------------------------------------------------
# Design read by synthesis
# ----------------------------------------------------------------------------

# Latches, combinational loops, undriven and multiply driven nets are refused
ELAB_CMD     ?= gatesyn lint --rules chip --no-latches --check-all
ELAB_TOP     ?= jlb_top

elab-run:
	@mkdir -p $(BUILD)/elab
	$(ELAB_CMD) --top $(ELAB_TOP) --lists $(BUILD)/elab/ -f $(TOP_LIST) > $(BUILD)/elab/elab.log 2>&1; \
	status=$$?; tail -n 20 $(BUILD)/elab/elab.log; exit $$status
