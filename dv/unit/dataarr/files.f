-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_secded_enc.sv
rtl/bzt_secded_dec.sv
rtl/bzt_dataarr_fifo.sv
rtl/bzt_dataarr_bank.sv
rtl/bzt_dataarr_egress.sv
rtl/bzt_dataarr.sv
dv/unit/dataarr/tb_dataarr.sv
