dv/tb/top/jlb_tb_mem_pkg.sv
dv/tb/top/jlb_tb_mem_collar.sv
dv/tb/top/jlb_tb_mem_domain.sv
dv/tb/memmodel/tb_memmodel.sv
