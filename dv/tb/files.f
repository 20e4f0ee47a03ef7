dv/tb/dtau_tb_crc_pkg.sv
dv/tb/dtau_tb_props.sv
dv/tb/dtau_tb_daq.sv
dv/tb/dtau_tb_prbs_rx.sv
dv/tb/dtau_tb.sv
