-Irtl
rtl/bzt_pkg.sv
rtl/bzt_secded_enc.sv
rtl/bzt_secded_dec.sv
dv/unit/secded/tb_secded.sv
