dv/model/tb_ref_fp_self.sv
