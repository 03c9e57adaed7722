[options]
mode prove
multiclock on

# The engine starts pdr with its anytime schedule, and -l turns it off again.
# That schedule puts time limits on each assertion, so the search and its run
# time would change with the machine's load.
[engines]
abc pdr -l

[script]
read_slang --top jlb_cdc_hs_loss_formal -DFORMAL jlb_sync2.sv jlb_rst_sync.sv jlb_cdc_hs.sv jlb_cdc_hs_loss_formal.sv
prep -top jlb_cdc_hs_loss_formal

[files]
../../../rtl/common/jlb_sync2.sv
../../../rtl/common/jlb_rst_sync.sv
../../../rtl/common/jlb_cdc_hs.sv
jlb_cdc_hs_loss_formal.sv
