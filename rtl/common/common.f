rtl/common/jlb_pkg.sv
rtl/common/jlb_tables_pkg.sv
rtl/common/jlb_sync2.sv
rtl/common/jlb_rst_sync.sv
rtl/common/jlb_rst_sample.sv
rtl/common/jlb_cdc_hs.sv
rtl/common/jlb_fifo.sv
