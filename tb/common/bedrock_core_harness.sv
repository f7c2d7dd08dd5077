// Core-level harness: bedrock_core, bedrock_timing_gen and bedrock_progmem on one xtal_clk,
// the program memory port shared between the testbench's loader and the core's fetch, and the
// retirement monitor taking the core's instr_start, instr_pc and instr_is_entry by hierarchy.
module bedrock_core_harness
  import bedrock_pkg::*;
(
    bedrock_core_if bus
);
  logic core_pm_en;
  logic core_pm_we;
  logic [PC_W-1:0] core_pm_addr;
  logic [PM_WORD_W-1:0] core_pm_wdata;
  logic core_mem_error;
  logic pm_en;
  logic pm_we;
  logic [PC_W-1:0] pm_addr;
  logic [PM_WORD_W-1:0] pm_rdata;
  logic [PM_WORD_W-1:0] load_word;

  bedrock_timing_gen u_timing_gen (
      .clk_i     (bus.clk),
      .rst_ni    (bus.rst_n),
      .run_i     (!bus.held),
      .state_o   (bus.state),
      .boundary_o(bus.boundary),
      .ale_o     (bus.ale)
  );

  bedrock_core u_core (
      .clk_i        (bus.clk),
      .rst_ni       (bus.rst_n),
      .state_i      (bus.state),
      .boundary_i   (bus.boundary),
      .hold_req_i   (bus.hold_req),
      .held_o       (bus.held),
      .pm_en_o      (core_pm_en),
      .pm_we_o      (core_pm_we),
      .pm_addr_o    (core_pm_addr),
      .pm_wdata_o   (core_pm_wdata),
      .pm_rdata_i   (pm_rdata),
      .mem_error_o  (core_mem_error),
      .t1_filt_i    (bus.t1_filt),
      .p0_in_i      (bus.p0_in),
      .p1_in_i      (bus.p1_in),
      .p2_in_i      (bus.p2_in),
      .t0_i         (bus.t0),
      .t1_i         (bus.t1),
      .exp_data_i   (bus.exp_data),
      .p0_o         (bus.p0),
      .p0_oe_o      (bus.p0_oe),
      .p1_o         (bus.p1),
      .p1_oe_o      (bus.p1_oe),
      .p2_o         (bus.p2),
      .p2_oe_o      (bus.p2_oe),
      .prog_o       (bus.prog),
      .sel_valid_o  (bus.sel_valid),
      .sel_channel_o(bus.sel_channel),
      .crr_i        (bus.crr),
      .evt_valid_o  (bus.evt_valid),
      .evt_o        (bus.evt)
  );

  // The memory port belongs to the testbench's loader while it loads (core held) and to the
  // core's fetch and scrub otherwise; the loader stores each byte with its check bits
  assign pm_en   = bus.load_active ? bus.load_we : core_pm_en;
  assign pm_we   = bus.load_active ? bus.load_we : core_pm_we;
  assign pm_addr = bus.load_active ? bus.load_addr : core_pm_addr;

  bedrock_ecc_enc u_load_enc (
      .data_i(bus.load_data),
      .word_o(load_word)
  );

  bedrock_progmem u_progmem (
      .clk_i  (bus.clk),
      .rst_ni (bus.rst_n),
      .en_i   (pm_en),
      .we_i   (pm_we),
      .addr_i (pm_addr),
      .wdata_i(bus.load_active ? load_word : core_pm_wdata),
      .rdata_o(pm_rdata)
  );

  assign bus.instr_start    = u_core.instr_start;
  assign bus.instr_pc       = u_core.instr_pc;
  assign bus.instr_is_entry = u_core.instr_is_entry;
  bedrock_core_cover u_core_cover ();
endmodule
