dv/unit/ditau/tb_ditau.sv
