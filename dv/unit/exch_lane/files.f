+incdir+dv/unit
dv/unit/exch_lane/tb_exch_lane.sv
