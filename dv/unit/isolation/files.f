dv/unit/row_pipe/row_ref_pkg.sv
dv/unit/isolation/tb_isolation.sv
