+define+BZT_LAYOUT
-f rtl/bzt_ada.f
-f dv/ada/tb/bench.f
