dv/unit/lut/secded_check.sv
dv/unit/lut/lut_bench.sv
dv/unit/lut/tb_lut.sv
