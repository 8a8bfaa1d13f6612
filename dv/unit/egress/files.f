-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_quota.sv
rtl/bzt_egress_order.sv
rtl/bzt_egress_fifo.sv
rtl/bzt_egress.sv
dv/unit/egress/tb_egress.sv
