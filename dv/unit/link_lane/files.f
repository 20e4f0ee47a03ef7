+incdir+dv/unit
dv/unit/link_lane/tb_link_lane.sv
