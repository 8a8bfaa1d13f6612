-f rtl/bzt_ada.f
-f dv/ada/tb/bench.f
