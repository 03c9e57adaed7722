[options]
mode bmc
depth 68
multiclock on

[engines]
abc bmc3

[script]
read_slang --top jlb_cdc_hs_formal -G Width=2 -G Ratio=1 -G Patience=32 -DFORMAL jlb_sync2.sv jlb_rst_sync.sv jlb_cdc_hs.sv jlb_cdc_hs_formal.sv
prep -top jlb_cdc_hs_formal

[files]
../../../rtl/common/jlb_sync2.sv
../../../rtl/common/jlb_rst_sync.sv
../../../rtl/common/jlb_cdc_hs.sv
jlb_cdc_hs_formal.sv
