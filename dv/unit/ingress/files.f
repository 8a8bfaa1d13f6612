-Irtl
rtl/bzt_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_ingress_payload.sv
rtl/bzt_ingress.sv
dv/unit/ingress/tb_ingress_payload_full.sv
dv/unit/ingress/tb_ingress.sv
