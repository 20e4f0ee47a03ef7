+incdir+dv/unit
dv/unit/jet_path/tb_jet_path.sv
