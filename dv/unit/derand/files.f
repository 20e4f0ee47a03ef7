+incdir+dv/unit
dv/unit/derand/tb_derand.sv
