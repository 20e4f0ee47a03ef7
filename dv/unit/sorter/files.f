dv/unit/sorter/tb_sorter.sv
