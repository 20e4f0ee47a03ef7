dv/unit/cand_path/tb_cand_path.sv
