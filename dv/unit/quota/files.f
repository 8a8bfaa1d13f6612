-Irtl
rtl/bzt_pkg.sv
rtl/bzt_quota.sv
dv/unit/quota/tb_quota.sv
