+incdir+dv/unit
dv/unit/jet_finder/tb_jet_finder.sv
