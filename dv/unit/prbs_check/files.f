+incdir+dv/unit
dv/unit/prbs_check/tb_prbs_check.sv
