dv/unit/grid/tb_grid.sv
