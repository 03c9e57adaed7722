rtl/chk/jlb_ep_buf_chk.sv
rtl/chk/jlb_ep_link_chk.sv
rtl/chk/jlb_snet_ring_chk.sv
rtl/chk/jlb_ep_regs_chk.sv
rtl/chk/jlb_ep_chk.sv
rtl/chk/jlb_domain_chk.sv
