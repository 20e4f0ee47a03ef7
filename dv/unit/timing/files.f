dv/unit/timing/tb_timing.sv
