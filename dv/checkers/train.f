-Idv/checkers
dv/checkers/bzt_tagpipe_rules.sv
dv/checkers/bzt_tagpipe_bind.sv
dv/checkers/bzt_held_limit.sv
dv/checkers/bzt_mshr_rules.sv
dv/checkers/bzt_mshr_bind.sv
dv/checkers/bzt_wbuf_rules.sv
dv/checkers/bzt_wbuf_bind.sv
