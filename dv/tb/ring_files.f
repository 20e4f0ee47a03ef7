-f dv/tb/files.f
dv/tb/dtau_ring_tb.sv
