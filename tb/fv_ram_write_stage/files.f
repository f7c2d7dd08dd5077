rtl/mem/bedrock_ram_write_stage.sv
tb/fv_ram_write_stage/fv_ram_write_stage_sva.sv
tb/fv_ram_write_stage/tb_fv_ram_write_stage.sv
