rtl/common/jlb_pkg.sv
rtl/common/jlb_sync2.sv
rtl/common/jlb_rst_sync.sv
rtl/common/jlb_rst_sample.sv
rtl/common/jlb_cdc_hs.sv
rtl/auth/jlb_auth_pkg.sv
rtl/auth/jlb_present80.sv
rtl/auth/jlb_auth_tap.sv
rtl/auth/jlb_auth_engine.sv
rtl/auth/jlb_auth.sv
