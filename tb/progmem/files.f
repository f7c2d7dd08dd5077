rtl/bedrock_pkg.sv
rtl/mem/fakeram7_2048x39_model.sv
rtl/mem/bedrock_progmem.sv
tb/progmem/tb_progmem.sv
