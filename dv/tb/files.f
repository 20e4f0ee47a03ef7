dv/tb/dtau_tb_props.sv
dv/tb/dtau_tb.sv
