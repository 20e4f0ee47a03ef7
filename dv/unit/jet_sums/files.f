+incdir+dv/unit
dv/unit/jet_sums/tb_jet_sums.sv
