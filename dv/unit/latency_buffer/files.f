+incdir+dv/unit
dv/unit/latency_buffer/tb_latency_buffer.sv
