-Irtl
rtl/bzt_pkg.sv
rtl/bzt_axim_queue.sv
rtl/bzt_axim.sv
dv/unit/axim/tb_axim.sv
