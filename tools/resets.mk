# ============================================================================
# resets.mk
# Netlist of the reset structure query
# ============================================================================

# The query reads the synthesized netlist as JSON, one module per cell type
# with the pin directions of the libraries
RESETS_TOP      ?= jlb_top
RESETS_NETLIST  ?= $(BUILD)/synth/$(RESETS_TOP)/$(RESETS_TOP).v
RESETS_JSON_CMD ?= gatesyn json

resets-netlist:
	@mkdir -p $(BUILD)/resets
	@if [ ! -f $(RESETS_NETLIST) ]; then echo "resets: $(RESETS_NETLIST) missing, run make synth first"; exit 1; fi
	$(RESETS_JSON_CMD) $(addprefix --lib ,$(SYNTH_LIBS)) --top $(RESETS_TOP) --threads $(SYNTH_THREADS) \
		-o $(BUILD)/resets/$(RESETS_TOP).json $(RESETS_NETLIST) > $(BUILD)/resets/json.log 2>&1 \
		|| { tail -n 20 $(BUILD)/resets/json.log; exit 1; }
