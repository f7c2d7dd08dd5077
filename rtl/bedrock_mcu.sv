// bedrock-mcu top level: an 8022-compatible microcontroller with three clock domains
// (xtal_clk core, conv_clk SAR sequencer, sys_clk streams). Ports and parameters are those
// of the specification's "Top-level ports" and "Parameters" sections.
`include "bedrock_assert.svh"
module bedrock_mcu
  import bedrock_pkg::*;
#(
    parameter int unsigned EVT_DEPTH = 16,
    parameter int unsigned T1_FILT_MAX = 15,
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned PORT_IN_DEPTH = 4,
    parameter int unsigned CFG_DEPTH = 4,
    parameter int unsigned PROG_DEPTH = 8,
    parameter int unsigned RSP_DEPTH = 16,
    parameter int unsigned SAR_SAMPLE_CYCLES = 4,
    parameter int unsigned SAR_STEP_CYCLES = 4
) (
    input logic xtal_clk_i,
    input logic conv_clk_i,
    input logic sys_clk_i,
    input logic reset_i,

    output logic      port_evt_valid_o,
    input  logic      port_evt_ready_i,
    output evt_beat_t port_evt_data_o,

    input  logic          port_in_valid_i,
    output logic          port_in_ready_o,
    input  port_in_beat_t port_in_data_i,

    input  logic      cfg_valid_i,
    output logic      cfg_ready_o,
    input  cfg_beat_t cfg_data_i,

    output logic      cfg_rsp_valid_o,
    input  logic      cfg_rsp_ready_i,
    output rsp_beat_t cfg_rsp_data_o,

    input  logic       prog_valid_i,
    output logic       prog_ready_o,
    input  prog_beat_t prog_data_i,

    output logic ale_o,
    output logic prog_o,
    input  logic t0_i,
    input  logic t1_i,

    output logic [DATA_W-1:0] p0_o,
    output logic [DATA_W-1:0] p0_oe_o,
    output logic [DATA_W-1:0] p0_pullup_o,
    output logic [DATA_W-1:0] p1_o,
    output logic [DATA_W-1:0] p1_oe_o,
    output logic [DATA_W-1:0] p2_o,
    output logic [DATA_W-1:0] p2_oe_o,
    input  logic [       3:0] exp_data_i,

    output logic              adc_channel_o,
    output logic              adc_sample_o,
    output logic [DATA_W-1:0] adc_trial_o,
    input  logic              adc_comp_i
);

  `ELAB_ASSERT(gen_chk_evt_depth,
               (EVT_DEPTH >= 4) && (EVT_DEPTH <= 256) && ((EVT_DEPTH & (EVT_DEPTH - 1)) == 0),
               "EVT_DEPTH must be a power of two, 4..256")
  `ELAB_ASSERT(gen_chk_t1_filt_max, T1_FILT_MAX <= 255, "T1_FILT_MAX must be 0..255")
  `ELAB_ASSERT(gen_chk_sync_stages, (SYNC_STAGES >= 2) && (SYNC_STAGES <= 4),
               "SYNC_STAGES must be 2..4")
  // FIFO depths are checked for a power of two inside bedrock_async_fifo; the ranges here.
  // CFG_DEPTH above 8 would break the 60 xtal_clk WRITE bound (specification, section 9).
  `ELAB_ASSERT(
      gen_chk_fifo_depths,
      (PORT_IN_DEPTH >= 2) && (PORT_IN_DEPTH <= 64) && (PROG_DEPTH >= 2) && (PROG_DEPTH <= 64),
      "PORT_IN_DEPTH and PROG_DEPTH must be 2..64")
  `ELAB_ASSERT(gen_chk_cfg_depth, (CFG_DEPTH >= 2) && (CFG_DEPTH <= 8), "CFG_DEPTH must be 2..8")
  `ELAB_ASSERT(gen_chk_rsp_depth,
               (RSP_DEPTH >= 4) && (RSP_DEPTH <= 64) && ((RSP_DEPTH & (RSP_DEPTH - 1)) == 0),
               "RSP_DEPTH must be a power of two, 4..64")
  `ELAB_ASSERT(
      gen_chk_sar,
      (SAR_SAMPLE_CYCLES >= 1) && (SAR_SAMPLE_CYCLES <= 16) && (SAR_STEP_CYCLES >= SYNC_STAGES + 1) && (SAR_STEP_CYCLES <= 16),
      "SAR_SAMPLE_CYCLES must be 1..16 and SAR_STEP_CYCLES SYNC_STAGES+1..16")

  // ---------------------------------------------------------------------------------------------
  // Resets: asserted together by RESET, released per domain with xtal_clk last
  // ---------------------------------------------------------------------------------------------
  logic xtal_rst_n;
  logic conv_rst_n;
  logic sys_rst_n;

  bedrock_reset_seq #(
      .SYNC_STAGES(SYNC_STAGES)
  ) u_reset_seq (
      .reset_i    (reset_i),
      .xtal_clk_i (xtal_clk_i),
      .conv_clk_i (conv_clk_i),
      .sys_clk_i  (sys_clk_i),
      .xtal_rst_no(xtal_rst_n),
      .conv_rst_no(conv_rst_n),
      .sys_rst_no (sys_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Response credits on sys_clk: cfg and prog are accepted only with a response slot reserved
  // ---------------------------------------------------------------------------------------------
  logic cfg_push;
  logic cfg_fifo_ready;
  logic cfg_fifo_room_next;
  logic prog_push;
  logic prog_fifo_ready;
  logic prog_fifo_room_next;

  bedrock_rsp_credit #(
      .RSP_DEPTH(RSP_DEPTH)
  ) u_rsp_credit (
      .clk_i       (sys_clk_i),
      .rst_ni      (sys_rst_n),
      .cfg_valid_i (cfg_valid_i),
      .cfg_room_i  (cfg_fifo_room_next),
      .cfg_ready_o (cfg_ready_o),
      .cfg_push_o  (cfg_push),
      .prog_valid_i(prog_valid_i),
      .prog_room_i (prog_fifo_room_next),
      .prog_ready_o(prog_ready_o),
      .prog_push_o (prog_push),
      .rsp_take_i  (cfg_rsp_valid_o && cfg_rsp_ready_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Stream FIFOs between sys_clk and xtal_clk
  // ---------------------------------------------------------------------------------------------
  logic          cfg_req_valid;
  logic          cfg_req_ready;
  cfg_beat_t     cfg_req;
  logic          prog_req_valid;
  logic          prog_req_ready;
  prog_beat_t    prog_req;
  logic          rsp_valid;
  logic          rsp_ready;
  rsp_beat_t     rsp;
  logic          port_in_valid;
  logic          port_in_ready;
  port_in_beat_t port_in;
  logic          evt_fifo_valid;
  logic          evt_fifo_ready;
  evt_beat_t     evt_fifo_data;
  // Only the credited cfg and prog writers gate their writes with the next-clock ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic          rsp_fifo_room_next;
  logic          port_in_fifo_room_next;
  logic          evt_fifo_room_next;
  /* verilator lint_on UNUSEDSIGNAL */

  bedrock_async_fifo #(
      .WIDTH      ($bits(cfg_beat_t)),
      .DEPTH      (CFG_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_cfg_fifo (
      .wr_clk_i       (sys_clk_i),
      .wr_rst_ni      (sys_rst_n),
      .wr_valid_i     (cfg_push),
      .wr_ready_o     (cfg_fifo_ready),
      .wr_ready_next_o(cfg_fifo_room_next),
      .wr_data_i      (cfg_data_i),
      .rd_clk_i       (xtal_clk_i),
      .rd_rst_ni      (xtal_rst_n),
      .rd_valid_o     (cfg_req_valid),
      .rd_ready_i     (cfg_req_ready),
      .rd_data_o      (cfg_req)
  );

  bedrock_async_fifo #(
      .WIDTH      ($bits(prog_beat_t)),
      .DEPTH      (PROG_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_prog_fifo (
      .wr_clk_i       (sys_clk_i),
      .wr_rst_ni      (sys_rst_n),
      .wr_valid_i     (prog_push),
      .wr_ready_o     (prog_fifo_ready),
      .wr_ready_next_o(prog_fifo_room_next),
      .wr_data_i      (prog_data_i),
      .rd_clk_i       (xtal_clk_i),
      .rd_rst_ni      (xtal_rst_n),
      .rd_valid_o     (prog_req_valid),
      .rd_ready_i     (prog_req_ready),
      .rd_data_o      (prog_req)
  );

  bedrock_async_fifo #(
      .WIDTH      ($bits(rsp_beat_t)),
      .DEPTH      (RSP_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_rsp_fifo (
      .wr_clk_i       (xtal_clk_i),
      .wr_rst_ni      (xtal_rst_n),
      .wr_valid_i     (rsp_valid),
      .wr_ready_o     (rsp_ready),
      .wr_ready_next_o(rsp_fifo_room_next),
      .wr_data_i      (rsp),
      .rd_clk_i       (sys_clk_i),
      .rd_rst_ni      (sys_rst_n),
      .rd_valid_o     (cfg_rsp_valid_o),
      .rd_ready_i     (cfg_rsp_ready_i),
      .rd_data_o      (cfg_rsp_data_o)
  );

  bedrock_async_fifo #(
      .WIDTH      ($bits(port_in_beat_t)),
      .DEPTH      (PORT_IN_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_port_in_fifo (
      .wr_clk_i       (sys_clk_i),
      .wr_rst_ni      (sys_rst_n),
      .wr_valid_i     (port_in_valid_i),
      .wr_ready_o     (port_in_ready_o),
      .wr_ready_next_o(port_in_fifo_room_next),
      .wr_data_i      (port_in_data_i),
      .rd_clk_i       (xtal_clk_i),
      .rd_rst_ni      (xtal_rst_n),
      .rd_valid_o     (port_in_valid),
      .rd_ready_i     (port_in_ready),
      .rd_data_o      (port_in)
  );

  bedrock_async_fifo #(
      .WIDTH      ($bits(evt_beat_t)),
      .DEPTH      (EVT_DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_evt_fifo (
      .wr_clk_i       (xtal_clk_i),
      .wr_rst_ni      (xtal_rst_n),
      .wr_valid_i     (evt_fifo_valid),
      .wr_ready_o     (evt_fifo_ready),
      .wr_ready_next_o(evt_fifo_room_next),
      .wr_data_i      (evt_fifo_data),
      .rd_clk_i       (sys_clk_i),
      .rd_rst_ni      (sys_rst_n),
      .rd_valid_o     (port_evt_valid_o),
      .rd_ready_i     (port_evt_ready_i),
      .rd_data_o      (port_evt_data_o)
  );

  // ---------------------------------------------------------------------------------------------
  // xtal_clk: timing, loader, port input levels, program memory
  // ---------------------------------------------------------------------------------------------
  mc_state_t mc_state;
  logic boundary;
  logic hold_req;
  logic core_held;
  config_t cfg;
  logic loader_pm_en;
  logic loader_pm_we;
  logic [PC_W-1:0] loader_pm_addr;
  logic [PM_WORD_W-1:0] loader_pm_wdata;
  logic core_pm_en;
  logic core_pm_we;
  logic [PC_W-1:0] core_pm_addr;
  logic [PM_WORD_W-1:0] core_pm_wdata;
  logic pm_owner_loader_q;
  logic pm_en;
  logic pm_we;
  logic [PC_W-1:0] pm_addr;
  logic [PM_WORD_W-1:0] pm_wdata;
  logic [PM_WORD_W-1:0] pm_rdata;
  logic core_mem_error;
  logic [DATA_W-1:0] p0_level;
  logic [DATA_W-1:0] p1_level;
  logic [DATA_W-1:0] p2_level;

  bedrock_timing_gen u_timing_gen (
      .clk_i     (xtal_clk_i),
      .rst_ni    (xtal_rst_n),
      .run_i     (!core_held),
      .state_o   (mc_state),
      .boundary_o(boundary),
      .ale_o     (ale_o)
  );

  bedrock_loader #(
      .T1_FILT_MAX(T1_FILT_MAX),
      .RSP_DEPTH  (RSP_DEPTH)
  ) u_loader (
      .clk_i       (xtal_clk_i),
      .rst_ni      (xtal_rst_n),
      .boundary_i  (boundary),
      .cfg_valid_i (cfg_req_valid),
      .cfg_ready_o (cfg_req_ready),
      .cfg_i       (cfg_req),
      .prog_valid_i(prog_req_valid),
      .prog_ready_o(prog_req_ready),
      .prog_i      (prog_req),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp),
      .pm_en_o     (loader_pm_en),
      .pm_we_o     (loader_pm_we),
      .pm_addr_o   (loader_pm_addr),
      .pm_wdata_o  (loader_pm_wdata),
      .pm_rdata_i  (pm_rdata),
      .hold_req_o  (hold_req),
      .held_i      (core_held),
      .mem_error_i (core_mem_error),
      .cfg_o       (cfg)
  );

  bedrock_port_in_apply u_port_in_apply (
      .clk_i     (xtal_clk_i),
      .rst_ni    (xtal_rst_n),
      .boundary_i(boundary),
      .in_valid_i(port_in_valid),
      .in_ready_o(port_in_ready),
      .in_i      (port_in),
      .p0_o      (p0_level),
      .p1_o      (p1_level),
      .p2_o      (p2_level)
  );

  // The single memory port belongs to the loader while the core is held and to the core's
  // fetch, check and scrub otherwise; the loader uses it only while held (it issues an access
  // only with the hold request still up, so the core cannot leave the held state before the
  // access's clock) and the core only while running. The enables are the OR of the two
  // owners' (never both high). Address and write data are selected by the owner register,
  // held_o one clock late: the loader issues only at an edge that sees held_o high, and that
  // edge also hands it the port; held_o falls at S28 and the port goes back to the core at the
  // S29 edge, one clock before the core's first enable (S1); held_o rises at S28, long after
  // the core's last enable (the scrub write request in S9). The memory's port register
  // (bedrock_progmem) takes all of this one clock later, for both owners alike. The owner
  // register has no reset: it feeds that port register's address and data, which must not
  // move on RESET's asynchronous edge; every clock loads it, and it selects nothing while
  // both enables are low.
  always_ff @(posedge xtal_clk_i) begin
    pm_owner_loader_q <= core_held;
  end

  assign pm_en    = loader_pm_en || core_pm_en;
  assign pm_we    = loader_pm_we || core_pm_we;
  assign pm_addr  = pm_owner_loader_q ? loader_pm_addr : core_pm_addr;
  assign pm_wdata = pm_owner_loader_q ? loader_pm_wdata : core_pm_wdata;

  bedrock_progmem u_progmem (
      .clk_i  (xtal_clk_i),
      .rst_ni (xtal_rst_n),
      .en_i   (pm_en),
      .we_i   (pm_we),
      .addr_i (pm_addr),
      .wdata_i(pm_wdata),
      .rdata_o(pm_rdata)
  );

  assign p0_pullup_o = cfg.p0_pullup;

  // ---------------------------------------------------------------------------------------------
  // CPU core
  // ---------------------------------------------------------------------------------------------
  logic core_sel_valid;
  logic core_sel_channel;
  logic [DATA_W-1:0] crr;
  logic core_evt_valid;
  evt_t core_evt;

  bedrock_core #(
      .SYNC_STAGES(SYNC_STAGES),
      .T1_FILT_MAX(T1_FILT_MAX)
  ) u_core (
      .clk_i        (xtal_clk_i),
      .rst_ni       (xtal_rst_n),
      .state_i      (mc_state),
      .boundary_i   (boundary),
      .hold_req_i   (hold_req),
      .held_o       (core_held),
      .pm_en_o      (core_pm_en),
      .pm_we_o      (core_pm_we),
      .pm_addr_o    (core_pm_addr),
      .pm_wdata_o   (core_pm_wdata),
      .pm_rdata_i   (pm_rdata),
      .mem_error_o  (core_mem_error),
      .t1_filt_i    (cfg.t1_filt),
      .p0_in_i      (p0_level),
      .p1_in_i      (p1_level),
      .p2_in_i      (p2_level),
      .t0_i         (t0_i),
      .t1_i         (t1_i),
      .exp_data_i   (exp_data_i),
      .p0_o         (p0_o),
      .p0_oe_o      (p0_oe_o),
      .p1_o         (p1_o),
      .p1_oe_o      (p1_oe_o),
      .p2_o         (p2_o),
      .p2_oe_o      (p2_oe_o),
      .prog_o       (prog_o),
      .sel_valid_o  (core_sel_valid),
      .sel_channel_o(core_sel_channel),
      .crr_i        (crr),
      .evt_valid_o  (core_evt_valid),
      .evt_o        (core_evt)
  );

  // ---------------------------------------------------------------------------------------------
  // Converter: controller in xtal_clk, SAR sequencer in conv_clk, two handshakes between
  // ---------------------------------------------------------------------------------------------
  logic start_valid;
  logic start_ready;
  conv_start_t start;
  logic start_conv_valid;
  conv_start_t start_conv;
  logic result_conv_valid;
  logic result_conv_ready;
  conv_result_t result_conv;
  logic result_valid;
  conv_result_t result;
  logic ovr_valid;
  evt_t ovr_evt;

  bedrock_conv_ctrl u_conv_ctrl (
      .clk_i         (xtal_clk_i),
      .rst_ni        (xtal_rst_n),
      .clear_i       (core_held),
      .boundary_i    (boundary),
      .sel_valid_i   (core_sel_valid),
      .sel_channel_i (core_sel_channel),
      .crr_o         (crr),
      .start_valid_o (start_valid),
      .start_ready_i (start_ready),
      .start_o       (start),
      .result_valid_i(result_valid),
      .result_i      (result),
      .ovr_valid_o   (ovr_valid),
      .ovr_evt_o     (ovr_evt)
  );

  bedrock_handshake #(
      .WIDTH      ($bits(conv_start_t)),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_start_handshake (
      .src_clk_i  (xtal_clk_i),
      .src_rst_ni (xtal_rst_n),
      .src_valid_i(start_valid),
      .src_ready_o(start_ready),
      .src_data_i (start),
      .dst_clk_i  (conv_clk_i),
      .dst_rst_ni (conv_rst_n),
      .dst_valid_o(start_conv_valid),
      .dst_data_o (start_conv)
  );

  bedrock_sar_seq #(
      .SAR_SAMPLE_CYCLES(SAR_SAMPLE_CYCLES),
      .SAR_STEP_CYCLES  (SAR_STEP_CYCLES),
      .SYNC_STAGES      (SYNC_STAGES)
  ) u_sar_seq (
      .clk_i         (conv_clk_i),
      .rst_ni        (conv_rst_n),
      .start_valid_i (start_conv_valid),
      .start_i       (start_conv),
      .result_valid_o(result_conv_valid),
      .result_ready_i(result_conv_ready),
      .result_o      (result_conv),
      .adc_channel_o (adc_channel_o),
      .adc_sample_o  (adc_sample_o),
      .adc_trial_o   (adc_trial_o),
      .adc_comp_i    (adc_comp_i)
  );

  bedrock_handshake #(
      .WIDTH      ($bits(conv_result_t)),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_result_handshake (
      .src_clk_i  (conv_clk_i),
      .src_rst_ni (conv_rst_n),
      .src_valid_i(result_conv_valid),
      .src_ready_o(result_conv_ready),
      .src_data_i (result_conv),
      .dst_clk_i  (xtal_clk_i),
      .dst_rst_ni (xtal_rst_n),
      .dst_valid_o(result_valid),
      .dst_data_o (result)
  );

  // ---------------------------------------------------------------------------------------------
  // Events into port_evt
  // ---------------------------------------------------------------------------------------------
  bedrock_evt_arbiter u_evt_arbiter (
      .clk_i       (xtal_clk_i),
      .rst_ni      (xtal_rst_n),
      .core_valid_i(core_evt_valid),
      .core_evt_i  (core_evt),
      .conv_valid_i(ovr_valid),
      .conv_evt_i  (ovr_evt),
      .fifo_valid_o(evt_fifo_valid),
      .fifo_ready_i(evt_fifo_ready),
      .fifo_data_o (evt_fifo_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------------------------
  // disable iff reads the reset as a level; no flop is clocked from it in the assertions
  /* verilator lint_off SYNCASYNCNET */
  // The fabric's side of the cfg and prog handshakes: a beat stays, unchanged, until taken
  `ASSUME(cfg_valid_held, cfg_valid_i && !cfg_ready_o |=> cfg_valid_i && $stable(cfg_data_i),
          sys_clk_i, sys_rst_n)
  `ASSUME(prog_valid_held, prog_valid_i && !prog_ready_o |=> prog_valid_i && $stable(prog_data_i),
          sys_clk_i, sys_rst_n)
  // A beat accepted on cfg or prog is written into its FIFO: the registered ready is exact
  `ASSERT(cfg_accept_has_room, cfg_push |-> cfg_fifo_ready, sys_clk_i, sys_rst_n)
  `ASSERT(prog_accept_has_room, prog_push |-> prog_fifo_ready, sys_clk_i, sys_rst_n)
  `ASSERT(rsp_write_has_room, rsp_valid |-> rsp_ready, xtal_clk_i, xtal_rst_n)
  `ASSERT(loader_port_while_held, loader_pm_en |-> core_held, xtal_clk_i, xtal_rst_n)
  `ASSERT(core_port_while_running, core_pm_en |-> !core_held, xtal_clk_i, xtal_rst_n)
  // One owner at a time (the two checks above), and each owner's access goes out while the
  // owner register selects it
  `ASSERT(loader_port_owned, loader_pm_en |-> pm_owner_loader_q, xtal_clk_i, xtal_rst_n)
  `ASSERT(core_port_owned, core_pm_en |-> !pm_owner_loader_q, xtal_clk_i, xtal_rst_n)
  `ASSERT(port_we_with_en, pm_we |-> pm_en, xtal_clk_i, xtal_rst_n)
  /* verilator lint_on SYNCASYNCNET */

endmodule
