[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top jlb_ep_regs_formal -DFORMAL jlb_pkg.sv jlb_ep_buf.sv jlb_ep_regs.sv jlb_ep_regs_formal.sv
prep -top jlb_ep_regs_formal

[files]
../../../rtl/common/jlb_pkg.sv
../../../rtl/ep/jlb_ep_buf.sv
../../../rtl/ep/jlb_ep_regs.sv
jlb_ep_regs_formal.sv
