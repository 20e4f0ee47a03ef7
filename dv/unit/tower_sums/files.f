+incdir+dv/unit
dv/unit/tower_sums/tb_tower_sums.sv
