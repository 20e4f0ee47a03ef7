+incdir+dv/unit
dv/unit/sums_framer/tb_sums_framer.sv
