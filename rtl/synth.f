rtl/bedrock_pkg.sv
rtl/cdc/bedrock_sync_bit.sv
rtl/cdc/bedrock_reset_sync.sv
rtl/cdc/bedrock_reset_seq.sv
rtl/cdc/bedrock_async_fifo.sv
rtl/cdc/bedrock_handshake.sv
rtl/mem/bedrock_ecc_enc.sv
rtl/mem/bedrock_ecc_dec.sv
rtl/mem/bedrock_progmem.sv
rtl/mem/bedrock_ram_write_stage.sv
rtl/mem/bedrock_dataram.sv
rtl/core/bedrock_timing_gen.sv
rtl/core/bedrock_decoder.sv
rtl/core/bedrock_alu.sv
rtl/core/bedrock_timer.sv
rtl/core/bedrock_irq_ctrl.sv
rtl/core/bedrock_t1_filter.sv
rtl/core/bedrock_port_unit.sv
rtl/core/bedrock_core.sv
rtl/stream/bedrock_loader_pkg.sv
rtl/stream/bedrock_loader_check.sv
rtl/stream/bedrock_loader_hold.sv
rtl/stream/bedrock_loader_mem.sv
rtl/stream/bedrock_loader_cq.sv
rtl/stream/bedrock_loader.sv
rtl/stream/bedrock_rsp_credit.sv
rtl/stream/bedrock_port_in_apply.sv
rtl/stream/bedrock_evt_arbiter.sv
rtl/conv/bedrock_conv_ctrl.sv
rtl/conv/bedrock_sar_seq.sv
rtl/bedrock_mcu.sv
