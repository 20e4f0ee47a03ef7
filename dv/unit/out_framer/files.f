+incdir+dv/unit
dv/unit/out_framer/tb_out_framer.sv
