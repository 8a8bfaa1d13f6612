-Irtl
rtl/bzt_pkg.sv
dv/tb/bzt_tb_pkg.sv
dv/tb/bzt_axi_mem.sv
dv/tb/tb_axi_mem_self.sv
