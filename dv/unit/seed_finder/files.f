dv/unit/row_pipe/row_ref_pkg.sv
dv/unit/seed_finder/tb_seed_finder.sv
