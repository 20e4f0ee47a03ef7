dv/unit/pileup/tb_pileup.sv
