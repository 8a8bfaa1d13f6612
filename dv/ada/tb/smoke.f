-f rtl/bzt_ada.f
-Idv/tb
-f dv/checkers/ada.f
dv/ada/model/bzt_ada_ref_pkg.sv
dv/ada/tb/tb_ada_smoke.sv
dv/ada/tb/tb_ada_smoke_full.sv
