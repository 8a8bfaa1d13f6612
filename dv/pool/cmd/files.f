-Irtl
rtl/bzt_pkg.sv
rtl/bzt_fp_pkg.sv
rtl/bzt_pool_pkg.sv
rtl/bzt_ram_sp.sv
rtl/bzt_queued_bank.sv
rtl/bzt_pool_cmd_grad.sv
rtl/bzt_pool_cmd.sv
-Idv/checkers
dv/checkers/bzt_pool_grad_rules.sv
dv/checkers/bzt_pool_grad_bind.sv
dv/pool/cmd/tb_pool_cmd.sv
dv/pool/cmd/tb_pool_cmd_infer.sv
