-Irtl
+define+BZT_RAM_MACROS
+define+ADA_STATE_ROWS=4096
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_ada_pkg.sv
rtl/bzt_fp_add.sv
rtl/bzt_secded_enc.sv
rtl/bzt_secded_dec.sv
rtl/bzt_ram_sp.sv
rtl/macros/fakeram7_2048x39.sv
rtl/bzt_ada_state.sv
-Idv/checkers
dv/checkers/bzt_ada_state_rules.sv
dv/checkers/bzt_ada_state_bind.sv
dv/ada/state/tb_ada_state.sv
