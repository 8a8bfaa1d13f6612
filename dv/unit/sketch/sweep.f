-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_sketch_bank.sv
rtl/bzt_sketch.sv
dv/unit/sketch/tb_sketch_sweep.sv
