-Irtl
rtl/bzt_pkg.sv
rtl/bzt_apb_port.sv
rtl/bzt_csr_tenants.sv
rtl/bzt_csr_events.sv
rtl/bzt_csr.sv
dv/unit/csr/tb_csr.sv
dv/unit/csr/tb_csr_layout.sv
