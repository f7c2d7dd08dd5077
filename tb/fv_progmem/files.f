rtl/bedrock_pkg.sv
rtl/mem/fakeram7_2048x39_model.sv
rtl/mem/bedrock_progmem.sv
tb/fv_progmem/fv_progmem_sva.sv
tb/fv_progmem/tb_fv_progmem.sv
