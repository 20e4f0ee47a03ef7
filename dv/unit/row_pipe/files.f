dv/unit/row_pipe/row_ref_pkg.sv
dv/unit/row_pipe/tb_row_pipe.sv
