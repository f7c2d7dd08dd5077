rtl/bedrock_pkg.sv
rtl/cdc/bedrock_sync_bit.sv
rtl/core/bedrock_decoder.sv
rtl/core/bedrock_alu.sv
rtl/core/bedrock_timer.sv
rtl/core/bedrock_irq_ctrl.sv
rtl/core/bedrock_t1_filter.sv
rtl/core/bedrock_port_unit.sv
rtl/core/bedrock_timing_gen.sv
rtl/core/bedrock_core.sv
rtl/mem/bedrock_ram_write_stage.sv
rtl/mem/bedrock_dataram.sv
rtl/mem/fakeram7_2048x39_model.sv
rtl/mem/bedrock_ecc_enc.sv
rtl/mem/bedrock_ecc_dec.sv
rtl/mem/bedrock_progmem.sv
tb/common/bedrock_core_if.sv
tb/common/bedrock_ref_pkg.sv
tb/common/bedrock_core_tb_pkg.sv
tb/common/bedrock_core_harness.sv
tb/common/bedrock_core_cover.sv
tb/core_random/tb_core_random.sv
