+incdir+dv/unit
dv/unit/out_stage/tb_out_stage.sv
