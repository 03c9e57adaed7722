rtl/chk/jlb_sync2_chk.sv
rtl/chk/jlb_rst_sync_chk.sv
rtl/chk/jlb_rst_sample_chk.sv
rtl/chk/jlb_cdc_hs_chk.sv
rtl/chk/jlb_auth_chk.sv
