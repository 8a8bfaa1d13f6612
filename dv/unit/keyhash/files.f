-Irtl
rtl/bzt_pkg.sv
rtl/bzt_keyhash.sv
dv/unit/keyhash/tb_keyhash.sv
dv/unit/keyhash/tb_keyhash_layout.sv
