-f rtl/bzt_ada_lanes.f
dv/ada/lanes/tb_ada_lanes.sv
