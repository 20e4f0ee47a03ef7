+define+DTAU_RAM_MACROS
dv/gate/dtau_fakeram_model.sv
dv/gate/fakeram7_256x256.sv
dv/unit/spy/tb_spy.sv
