+incdir+dv/unit
dv/unit/ditau/tb_ditau.sv
