-f dv/pool/sys/chain.f
rtl/bzt_ada_pkg.sv
rtl/bzt_ada_csr.sv
rtl/bzt_ada_intake_buffer.sv
rtl/bzt_ada_intake.sv
rtl/bzt_ada_norm.sv
rtl/bzt_ada_state.sv
rtl/bzt_ada_rate.sv
rtl/bzt_ada_scale.sv
rtl/bzt_ada_issue.sv
rtl/bzt_ada_rsp.sv
rtl/bzt_ada_core.sv
rtl/bzt_ada_top.sv
-f dv/checkers/train.f
-f dv/checkers/ada.f
-f dv/pool/sys/bench.f
dv/ada/sys/tb_ada_sys.sv
