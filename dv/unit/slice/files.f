-Irtl
rtl/bzt_reg_slice.sv
dv/unit/slice/tb_reg_slice.sv
