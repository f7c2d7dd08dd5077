rtl/bedrock_pkg.sv
rtl/mem/bedrock_dataram.sv
rtl/mem/bedrock_ram_write_stage.sv
tb/ram_write_stage/ram_write_stage_env.sv
tb/ram_write_stage/tb_ram_write_stage.sv
