dv/unit/spy/tb_spy.sv
