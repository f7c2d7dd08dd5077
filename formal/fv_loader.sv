// Formal harness for bedrock_loader: FIFO read sides that hold a beat until it is popped,
// requests only while a response credit is free (the response FIFO's room as the credit rule
// guarantees), a core that holds and releases at machine-cycle boundaries (at most one cycle
// late), any memory read data, and the loader's control properties against a reference.
module fv_loader
  import bedrock_pkg::*;
  import bedrock_loader_pkg::*;
#(
    parameter int unsigned T1_FILT_MAX = 15,
    parameter int unsigned RSP_DEPTH = 4,
    parameter int unsigned MC_CLKS = 6,  // clocks per machine cycle (30 in the block)
    // A request's response comes within this many clocks: every request ahead may wait up
    // to three machine cycles for a HOLD or RUN event (a RUN after a memory error)
    parameter int unsigned AGE_MAX = (RSP_DEPTH + 1) * (3 * MC_CLKS + 8),
    // Which group of properties is asserted (0: all; 9: all but the answer time), so that a
    // proof task can take a cone of logic of its own
    parameter int unsigned GROUP = 0,
    // The lemmas below: 0 unused, 1 asserted, 2 assumed
    parameter int unsigned LEMMAS = 1
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       cfg_valid_i,
    input cfg_beat_t                  cfg_i,
    input logic                       prog_valid_i,
    input prog_beat_t                 prog_i,
    input logic                       drain_i,         // the fabric takes a response
    input logic                       hold_late_i,     // the core holds one cycle later
    input logic                       run_late_i,      // the core runs one cycle later
    input logic                       mem_error_i,
    input logic       [PM_WORD_W-1:0] pm_rdata_any_i,
    input logic                       track_i          // follow the request popped now
);

  localparam logic [DATA_W-1:0] T1_FILT_LIMIT = DATA_W'(T1_FILT_MAX);
  localparam int unsigned CNT_W = $clog2(RSP_DEPTH + 1) + 1;
  localparam int unsigned AGE_W = $clog2(AGE_MAX + 1) + 1;
  localparam int unsigned MC_W = $clog2(MC_CLKS);
  localparam int unsigned ALL_BUT_AGE = 9;
  // one response per request, in order
  localparam bit ON_ORDER = (GROUP == 0) || (GROUP == 1) || (GROUP == ALL_BUT_AGE);
  // taking requests, round robin
  localparam bit ON_TAKE = (GROUP == 0) || (GROUP == 2) || (GROUP == ALL_BUT_AGE);
  // configuration, memory, flags
  localparam bit ON_STATE = (GROUP == 0) || (GROUP == 3) || (GROUP == ALL_BUT_AGE);
  // every request answered in time
  localparam bit ON_AGE = (GROUP == 0) || (GROUP == 4);
  // prog READ data
  localparam bit ON_READ = (GROUP == 0) || (GROUP == 5) || (GROUP == ALL_BUT_AGE);
  // hold request against HOLD and RUN
  localparam bit ON_HOLD = (GROUP == 0) || (GROUP == 6) || (GROUP == ALL_BUT_AGE);
  // prog behind HOLD and RUN
  localparam bit ON_PROG = (GROUP == 0) || (GROUP == 7) || (GROUP == ALL_BUT_AGE);
  // the same at the hold sequencer
  localparam bit ON_UNIT = (GROUP == 0) || (GROUP == 8) || (GROUP == ALL_BUT_AGE);
  localparam int unsigned SLOT_W = (RSP_DEPTH > 1) ? $clog2(RSP_DEPTH) : 1;
  localparam int unsigned LEMMA_COUNT = 48;
  // A held prog READ's clocks, counted from P + 1 (specification, loader table): the value
  // seen at edge P + 4, when the memory's output holds the word and its decode enters the
  // completion queue (the READ complete), at P + 5, when its response may be in the response
  // register, and at edge P + 6, the first at which the response can be written to cfg_rsp;
  // the count stops there
  localparam logic [2:0] READ_CLK_WORD = 3'd2;
  localparam logic [2:0] READ_CLK_DONE = 3'd3;
  localparam logic [2:0] READ_CLK_ANSWER = 3'd4;

  logic                      cfg_ready;
  logic                      prog_ready;
  logic                      rsp_valid;
  logic                      rsp_ready;
  rsp_beat_t                 rsp;
  logic                      pm_en;
  logic                      pm_we;
  logic      [     PC_W-1:0] pm_addr;
  logic      [PM_WORD_W-1:0] pm_wdata;
  logic                      hold_req;
  logic                      held;
  config_t                   cfg;
  logic                      boundary;

  bedrock_loader #(
      .T1_FILT_MAX(T1_FILT_MAX),
      .RSP_DEPTH  (RSP_DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .boundary_i  (boundary),
      .cfg_valid_i (cfg_valid_i),
      .cfg_ready_o (cfg_ready),
      .cfg_i       (cfg_i),
      .prog_valid_i(prog_valid_i),
      .prog_ready_o(prog_ready),
      .prog_i      (prog_i),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp),
      .pm_en_o     (pm_en),
      .pm_we_o     (pm_we),
      .pm_addr_o   (pm_addr),
      .pm_wdata_o  (pm_wdata),
      .pm_rdata_i  (pm_rdata_any_i),
      .hold_req_o  (hold_req),
      .held_i      (held),
      .mem_error_i (mem_error_i),
      .cfg_o       (cfg)
  );

  // ---------------------------------------------------------------------------------------
  // Reference functions, from the specification
  // ---------------------------------------------------------------------------------------
  function automatic rsp_status_e expected_status(cfg_beat_t request);
    if (!(request.command inside {CMD_WRITE, CMD_READ, CMD_HOLD, CMD_RUN})) return ST_COMMAND;
    if (request.reserved != '0) return ST_RESERVED;
    if ((request.command == CMD_WRITE) && (request.cfg.t1_filt > T1_FILT_LIMIT)) return ST_RANGE;
    return ST_OK;
  endfunction

  function automatic logic [PM_WORD_W-1:0] encode(logic [DATA_W-1:0] d);
    logic [ECC_CHECK_W-1:0] c;
    c[0] = d[0] ^ d[1] ^ d[3] ^ d[4] ^ d[6];
    c[1] = d[0] ^ d[2] ^ d[3] ^ d[5] ^ d[6];
    c[2] = d[1] ^ d[2] ^ d[3] ^ d[7];
    c[3] = d[4] ^ d[5] ^ d[6] ^ d[7];
    c[4] = ^{d, c[3:0]};
    return {c, d};
  endfunction

  // {status, corrected byte} of a stored word: Hamming positions 1..12 hold c0, c1, d0, c2,
  // d1, d2, d3, c3, d4, d5, d6, d7; the overall parity tells a single from a double error
  function automatic logic [DATA_W+1:0] decode(logic [PM_WORD_W-1:0] word);
    logic [PM_WORD_W-1:0] recomputed;
    logic [3:0] syndrome;
    logic [DATA_W-1:0] data;
    logic [7:0][3:0] position;
    position = {4'd12, 4'd11, 4'd10, 4'd9, 4'd7, 4'd6, 4'd5, 4'd3};
    recomputed = encode(word[DATA_W-1:0]);
    syndrome = recomputed[DATA_W+3:DATA_W] ^ word[DATA_W+3:DATA_W];
    data = word[DATA_W-1:0];
    if (!(^word) && (syndrome == 4'd0)) return {ECC_CLEAN, data};
    if ((^word) && (syndrome <= 4'd12)) begin
      for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
        if (position[bit_index] == syndrome) data[bit_index] = !data[bit_index];
      end
      return {ECC_CORRECTED, data};
    end
    return {ECC_UNCORRECTABLE, data};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;

  // Machine cycle: boundary in the last clock; the core's held state is registered one clock
  // before it, for the cycle that starts at the boundary
  logic [MC_W-1:0] mc_q;
  logic            update;
  assign boundary = (mc_q == MC_W'(MC_CLKS - 1));
  assign update   = (mc_q == MC_W'(MC_CLKS - 2));

  logic cfg_pop;
  logic prog_pop;
  logic rsp_push;
  assign cfg_pop  = cfg_valid_i && cfg_ready;
  assign prog_pop = prog_valid_i && prog_ready;
  assign rsp_push = rsp_valid && rsp_ready;

  rsp_status_e pop_status;
  logic        pop_ok;
  logic        rsp_is_hold;
  logic        rsp_is_run;
  assign pop_status = expected_status(cfg_i);
  assign pop_ok = cfg_pop && (pop_status == ST_OK);
  assign rsp_is_hold = rsp_push && (rsp.source == SRC_CFG) && (rsp.status == ST_OK) &&
      (rsp.command == CMD_HOLD);
  assign rsp_is_run = rsp_push && (rsp.source == SRC_CFG) && (rsp.status == ST_OK) &&
      (rsp.command == CMD_RUN);

  logic                   past_q;
  logic                   cfg_wait_q;
  cfg_beat_t              cfg_in_q;
  logic                   prog_wait_q;
  prog_beat_t             prog_in_q;
  logic                   held_q;
  logic                   hold_req_q;
  logic                   boundary_q;
  config_t                cfg_out_q;
  logic                   core_held_q;
  logic                   late_q;  // the core has let one update pass
  logic                   err_hold_q;  // a memory error holds the core at the next update
  logic                   mem_error_q;
  logic       [CNT_W-1:0] open_q;  // requests popped, not yet answered
  logic       [CNT_W-1:0] occ_q;  // responses in the response FIFO
  logic       [CNT_W-1:0] hold_open_q;  // OK HOLDs popped, not yet answered
  logic       [CNT_W-1:0] run_open_q;  // OK RUNs popped, not yet answered
  logic                   take_hold_run_q;  // the request popped last clock is a HOLD or RUN
  logic                   last_hold_q;  // the last OK HOLD or RUN taken was a HOLD (RESET: held)
  logic                   err_since_q;  // a memory error since then
  logic                   last_prog_q;  // the stream popped last

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_q            <= '0;
      past_q          <= 1'b0;
      cfg_wait_q      <= 1'b0;
      cfg_in_q        <= '0;
      prog_wait_q     <= 1'b0;
      prog_in_q       <= '0;
      held_q          <= 1'b1;
      hold_req_q      <= 1'b1;
      boundary_q      <= 1'b0;
      cfg_out_q       <= CONFIG_DEFAULT;
      core_held_q     <= 1'b1;
      late_q          <= 1'b0;
      err_hold_q      <= 1'b0;
      mem_error_q     <= 1'b0;
      open_q          <= '0;
      occ_q           <= '0;
      hold_open_q     <= '0;
      run_open_q      <= '0;
      take_hold_run_q <= 1'b0;
      last_hold_q     <= 1'b1;
      err_since_q     <= 1'b0;
      last_prog_q     <= 1'b0;
    end else begin
      mc_q        <= boundary ? '0 : mc_q + MC_W'(1);
      past_q      <= 1'b1;
      cfg_wait_q  <= cfg_valid_i && !cfg_ready;
      cfg_in_q    <= cfg_i;
      prog_wait_q <= prog_valid_i && !prog_ready;
      prog_in_q   <= prog_i;
      held_q      <= held;
      hold_req_q  <= hold_req;
      boundary_q  <= boundary;
      cfg_out_q   <= cfg;
      mem_error_q <= mem_error_i;
      if (mem_error_i) err_hold_q <= 1'b1;
      // The core: held from an update with the hold request (or a memory error), running
      // from an update without it; either may let one update pass
      if (update) begin
        if (!core_held_q && (err_hold_q || (hold_req && (!hold_late_i || late_q)))) begin
          core_held_q <= 1'b1;
          late_q      <= 1'b0;
          err_hold_q  <= 1'b0;
        end else if (!core_held_q && hold_req) begin
          late_q <= 1'b1;
        end else if (core_held_q && !hold_req && (!run_late_i || late_q)) begin
          core_held_q <= 1'b0;
          late_q      <= 1'b0;
        end else if (core_held_q && !hold_req) begin
          late_q <= 1'b1;
        end else begin
          late_q <= 1'b0;
        end
      end
      open_q <= open_q + CNT_W'(cfg_pop || prog_pop) - CNT_W'(rsp_push);
      occ_q <= occ_q + CNT_W'(rsp_push) - CNT_W'(drain_i && (occ_q != '0));
      hold_open_q <= hold_open_q + CNT_W'(pop_ok && (cfg_i.command == CMD_HOLD)) -
          CNT_W'(rsp_is_hold);
      run_open_q <= run_open_q + CNT_W'(pop_ok && (cfg_i.command == CMD_RUN)) - CNT_W'(rsp_is_run);
      take_hold_run_q <= cfg_pop && (cfg_i.command inside {CMD_HOLD, CMD_RUN});
      if (pop_ok && (cfg_i.command inside {CMD_HOLD, CMD_RUN})) begin
        last_hold_q <= (cfg_i.command == CMD_HOLD);
        err_since_q <= 1'b0;
      end else if (mem_error_i) begin
        err_since_q <= 1'b1;
      end
      if (cfg_pop || prog_pop) last_prog_q <= prog_pop;
    end
  end
  assign held      = core_held_q;
  assign rsp_ready = (occ_q < CNT_W'(RSP_DEPTH));

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (rst_ni) begin
      // FIFO read sides: a beat stays, unchanged, until it is popped
      if (cfg_wait_q) assume (cfg_valid_i && (cfg_i == cfg_in_q));
      if (prog_wait_q) assume (prog_valid_i && (prog_i == prog_in_q));
      // Credits: every request offered or in the loader, and every response in the FIFO,
      // holds one of RSP_DEPTH
      assume ((open_q + occ_q + CNT_W'(cfg_valid_i) + CNT_W'(prog_valid_i)) <= CNT_W'(RSP_DEPTH));
      // The core raises a memory error only while it runs, one pulse per machine cycle
      if (mem_error_i) assume (!core_held_q && !err_hold_q && !mem_error_q);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference state
  // ---------------------------------------------------------------------------------------
  config_t cfg_ref_q;  // the stage register: the last accepted WRITE's fields
  config_t cfg_ref_1_q;  // one and two clocks before
  config_t cfg_ref_2_q;
  // Program memory port: a prog request popped one and two clocks before
  logic pm_req_1_q;
  prog_beat_t pm_beat_1_q;
  logic pm_req_2_q;
  logic pm_write_2_q;
  prog_beat_t pm_beat_2_q;
  // Sticky memory-error flag: set by mem_error_i, cleared when a RUN acts (the hold request
  // falls); err_wait_q: no held core seen since the last memory error
  logic err_q;
  logic err_now;
  logic err_now_q;
  logic err_wait_q;
  logic hold_fall;
  assign hold_fall = past_q && hold_req_q && !hold_req;
  assign err_now   = err_q && !hold_fall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_ref_q    <= CONFIG_DEFAULT;
      cfg_ref_1_q  <= CONFIG_DEFAULT;
      cfg_ref_2_q  <= CONFIG_DEFAULT;
      pm_req_1_q   <= 1'b0;
      pm_beat_1_q  <= '0;
      pm_req_2_q   <= 1'b0;
      pm_write_2_q <= 1'b0;
      pm_beat_2_q  <= '0;
      err_q        <= 1'b0;
      err_now_q    <= 1'b0;
      err_wait_q   <= 1'b0;
    end else begin
      if (pop_ok && (cfg_i.command == CMD_WRITE)) cfg_ref_q <= cfg_i.cfg;
      cfg_ref_1_q  <= cfg_ref_q;
      cfg_ref_2_q  <= cfg_ref_1_q;
      pm_req_1_q   <= prog_pop;
      pm_beat_1_q  <= prog_i;
      // The held decision at P + 1: held and the hold request both 1
      pm_req_2_q   <= pm_req_1_q && held && hold_req;
      pm_write_2_q <= pm_req_1_q && held && hold_req && (pm_beat_1_q.op == PROG_WRITE);
      pm_beat_2_q  <= pm_beat_1_q;
      if (mem_error_i) err_q <= 1'b1;
      else if (hold_fall) err_q <= 1'b0;
      err_now_q <= err_now;
      if (mem_error_i) err_wait_q <= 1'b1;
      else if (held) err_wait_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // One tracked request, chosen freely at its pop: its response is the one after the open
  // requests ahead of it, with its source, status, command, address and configuration
  // ---------------------------------------------------------------------------------------
  logic                     trk_q;
  logic                     trk_new_q;  // popped in the clock before
  logic        [ CNT_W-1:0] ahead_q;
  logic        [ AGE_W-1:0] age_q;
  rsp_source_e              trk_source_q;
  rsp_status_e              trk_status_q;
  logic        [ CMD_W-1:0] trk_command_q;
  prog_beat_t               trk_prog_q;
  config_t                  trk_cfg_q;
  logic                     trk_boundary_q;  // a boundary edge after the check (WRITE)
  logic                     trk_read_q;  // a prog READ that was held at P + 1
  logic                     trk_after_hold_q;  // prog behind a HOLD (no RUN, no memory error)
  logic                     trk_after_run_q;  // prog behind a RUN (no memory error)
  // Clocks since P + 1: the memory's output holds the word in the third, from P + 3 to P + 4
  logic        [       2:0] trk_read_clk_q;
  logic        [DATA_W+1:0] trk_word_q;  // {ecc, byte} decoded from the memory's output then
  logic                     trk_start;
  logic                     trk_answer;
  assign trk_start  = !trk_q && track_i && (cfg_pop || prog_pop);
  assign trk_answer = trk_q && rsp_push && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q            <= 1'b0;
      trk_new_q        <= 1'b0;
      ahead_q          <= '0;
      age_q            <= '0;
      trk_source_q     <= SRC_CFG;
      trk_status_q     <= ST_OK;
      trk_command_q    <= '0;
      trk_prog_q       <= '0;
      trk_cfg_q        <= CONFIG_DEFAULT;
      trk_boundary_q   <= 1'b0;
      trk_read_q       <= 1'b0;
      trk_read_clk_q   <= '0;
      trk_word_q       <= '0;
      trk_after_hold_q <= 1'b0;
      trk_after_run_q  <= 1'b0;
    end else begin
      trk_new_q <= trk_start;
      if (trk_start) begin
        trk_q            <= 1'b1;
        ahead_q          <= open_q - CNT_W'(rsp_push);
        age_q            <= '0;
        trk_source_q     <= prog_pop ? SRC_PROG : SRC_CFG;
        trk_status_q     <= prog_pop ? ST_OK : pop_status;
        trk_command_q    <= prog_pop ? '0 : cfg_i.command;
        trk_prog_q       <= prog_i;
        trk_cfg_q        <= (pop_ok && (cfg_i.command == CMD_WRITE)) ? cfg_i.cfg : cfg_ref_q;
        trk_boundary_q   <= 1'b0;
        trk_read_q       <= 1'b0;
        trk_read_clk_q   <= '0;
        trk_after_hold_q <= prog_pop && last_hold_q && !err_since_q;
        trk_after_run_q  <= prog_pop && !last_hold_q && !err_since_q && !mem_error_i;
      end else if (trk_q) begin
        age_q <= age_q + AGE_W'(age_q != '1);
        if (rsp_push) ahead_q <= ahead_q - CNT_W'(ahead_q != '0);
        if (trk_answer) trk_q <= 1'b0;
        if (!trk_new_q && boundary) trk_boundary_q <= 1'b1;
        // The prog status is the held decision at P + 1
        if (trk_new_q && (trk_source_q == SRC_PROG)) begin
          trk_status_q <= (held && hold_req) ? ST_OK : ST_NOT_HELD;
          trk_read_q   <= held && hold_req && (trk_prog_q.op == PROG_READ);
        end
        if (trk_read_q && (trk_read_clk_q != READ_CLK_ANSWER))
          trk_read_clk_q <= trk_read_clk_q + 3'd1;
        if (trk_read_q && (trk_read_clk_q == READ_CLK_WORD)) trk_word_q <= decode(pm_rdata_any_i);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // The hold request at the hold sequencer's ports (specification, "Unit interfaces"): the
  // HOLDs and RUNs pushed into its queue at P + 1 and not yet done, one entry per completion
  // queue slot. With the pushes made exactly for the accepted HOLDs and RUNs, and a HOLD or
  // RUN answered only after its done, these give the loader-level hold properties.
  // ---------------------------------------------------------------------------------------
  logic                  hu_push;
  hold_op_e              hu_op;
  logic     [SLOT_W-1:0] hu_slot;
  logic                  hu_done;
  logic     [SLOT_W-1:0] hu_done_slot;
  assign hu_push      = u_dut.u_hold.push_valid_i;
  assign hu_op        = u_dut.u_hold.push_op_i;
  assign hu_slot      = u_dut.u_hold.push_slot_i;
  assign hu_done      = u_dut.u_hold.done_valid_o;
  assign hu_done_slot = u_dut.u_hold.done_slot_o;

  logic     [RSP_DEPTH-1:0] hu_pending_q;  // a pushed entry not yet done, by slot
  logic     [RSP_DEPTH-1:0] hu_run_q;  // its operation is RUN
  logic                     hu_push_ref_q;  // an accepted HOLD or RUN popped in the clock before
  hold_op_e                 hu_op_ref_q;
  logic                     hu_any_hold;
  logic                     hu_any_run;
  logic                     trk_hu_q;  // the tracked HOLD or RUN is in the hold queue
  logic                     trk_hu_done_q;  // and has been done
  logic     [   SLOT_W-1:0] trk_hu_slot_q;
  assign hu_any_hold = |(hu_pending_q & ~hu_run_q);
  assign hu_any_run  = |(hu_pending_q & hu_run_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hu_pending_q  <= '0;
      hu_run_q      <= '0;
      hu_push_ref_q <= 1'b0;
      hu_op_ref_q   <= HOLD_OP_HOLD;
      trk_hu_q      <= 1'b0;
      trk_hu_done_q <= 1'b0;
      trk_hu_slot_q <= '0;
    end else begin
      hu_push_ref_q <= pop_ok && (cfg_i.command inside {CMD_HOLD, CMD_RUN});
      hu_op_ref_q   <= (cfg_i.command == CMD_RUN) ? HOLD_OP_RUN : HOLD_OP_HOLD;
      for (int slot = 0; slot < RSP_DEPTH; slot++) begin
        if (hu_done && (hu_done_slot == SLOT_W'(slot))) hu_pending_q[slot] <= 1'b0;
        if (hu_push && (hu_slot == SLOT_W'(slot))) begin
          hu_pending_q[slot] <= 1'b1;
          hu_run_q[slot]     <= (hu_op == HOLD_OP_RUN);
        end
      end
      if (trk_start) begin
        trk_hu_q      <= 1'b0;
        trk_hu_done_q <= 1'b0;
      end else if (trk_q) begin
        if (trk_new_q && hu_push) begin
          trk_hu_q      <= 1'b1;
          trk_hu_slot_q <= hu_slot;
        end
        if (trk_hu_q && hu_done && (hu_done_slot == trk_hu_slot_q)) trk_hu_done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Lemmas: invariants that tie the reference state above to the units' queues and pipelines,
  // so that the properties below are inductive (k-induction). They are proof aids, not part of
  // the specification: asserted where LEMMAS is 1, assumed where LEMMAS is 2 (a task that
  // assumes them relies on another task of this harness that proves them).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned PTR_W = SLOT_W + 1;
  typedef logic [PTR_W-1:0] ptr_t;

  logic pop_1_q;  // a request was popped in the clock before
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_1_q <= 1'b0;
    end else begin
      pop_1_q <= cfg_pop || prog_pop;
    end
  end

  ptr_t                      cq_head;
  ptr_t                      cq_tail;
  ptr_t                      cq_count;
  logic      [   SLOT_W-1:0] cq_head_slot;
  ptr_t                      hq_head;
  ptr_t                      hq_tail;
  ptr_t                      hq_count;
  rsp_beat_t                 cq_entry          [RSP_DEPTH];
  hold_op_e                  hq_op             [RSP_DEPTH];
  logic      [   SLOT_W-1:0] hq_slot           [RSP_DEPTH];
  logic      [RSP_DEPTH-1:0] cq_wait_boundary;
  logic      [RSP_DEPTH-1:0] cq_wait_event;
  // An accepted HOLD, an accepted RUN, either of them: by cq slot
  logic      [RSP_DEPTH-1:0] entry_ok_hold;
  logic      [RSP_DEPTH-1:0] entry_ok_run;
  logic      [RSP_DEPTH-1:0] entry_ok_hold_run;
  assign cq_head          = u_dut.u_cq.head_q;
  assign cq_tail          = u_dut.u_cq.tail_q;
  assign cq_count         = cq_tail - cq_head;
  assign cq_head_slot     = cq_head[SLOT_W-1:0];
  assign hq_head          = u_dut.u_hold.head_q;
  assign hq_tail          = u_dut.u_hold.tail_q;
  assign hq_count         = hq_tail - hq_head;
  assign cq_wait_boundary = u_dut.u_cq.wait_boundary_q;
  assign cq_wait_event    = u_dut.u_cq.wait_event_q;
  for (genvar slot = 0; slot < RSP_DEPTH; slot++) begin : gen_views
    assign cq_entry[slot] = u_dut.u_cq.entry_q[slot];
    assign hq_op[slot] = u_dut.u_hold.op_q[slot];
    assign hq_slot[slot] = u_dut.u_hold.slot_q[slot];
    assign entry_ok_hold[slot] = (cq_entry[slot].source == SRC_CFG) &&
        (cq_entry[slot].status == ST_OK) && (cq_entry[slot].command == CMD_HOLD);
    assign entry_ok_run[slot] = (cq_entry[slot].source == SRC_CFG) &&
        (cq_entry[slot].status == ST_OK) && (cq_entry[slot].command == CMD_RUN);
  end
  assign entry_ok_hold_run = entry_ok_hold | entry_ok_run;

  // Which cq slots are occupied, which are in the hold queue, which in the memory pipeline
  logic [RSP_DEPTH-1:0] cq_occupied;
  logic [RSP_DEPTH-1:0] in_hold_queue;
  logic [RSP_DEPTH-1:0] in_mem_pipe;
  logic [    CNT_W-1:0] ok_holds_open;
  logic [    CNT_W-1:0] ok_runs_open;
  logic                 read_issued;
  logic                 take_ok_cfg;
  logic [   SLOT_W-1:0] slot_offset;
  logic                 youngest_open;
  logic                 youngest_hold;
  always_comb begin
    slot_offset = '0;
    read_issued = u_dut.u_mem.pm_en_q && !u_dut.u_mem.pm_we_q;
    take_ok_cfg = u_dut.take_valid_q && !u_dut.take_prog_q &&
        (expected_status(u_dut.take_cfg_q) == ST_OK);
    ok_holds_open = CNT_W'(take_ok_cfg && (u_dut.take_cfg_q.command == CMD_HOLD));
    ok_runs_open = CNT_W'(take_ok_cfg && (u_dut.take_cfg_q.command == CMD_RUN));
    if (u_dut.u_cq.rsp_valid_q && (u_dut.u_cq.rsp_q.source == SRC_CFG) &&
        (u_dut.u_cq.rsp_q.status == ST_OK)) begin
      ok_holds_open = ok_holds_open + CNT_W'(u_dut.u_cq.rsp_q.command == CMD_HOLD);
      ok_runs_open  = ok_runs_open + CNT_W'(u_dut.u_cq.rsp_q.command == CMD_RUN);
    end
    // The youngest open accepted HOLD or RUN: the response register is the oldest request,
    // then the queue from head to tail, then the take register
    youngest_open = 1'b0;
    youngest_hold = 1'b0;
    if (u_dut.u_cq.rsp_valid_q && (u_dut.u_cq.rsp_q.source == SRC_CFG) &&
        (u_dut.u_cq.rsp_q.status == ST_OK) &&
        (u_dut.u_cq.rsp_q.command inside {CMD_HOLD, CMD_RUN})) begin
      youngest_open = 1'b1;
      youngest_hold = (u_dut.u_cq.rsp_q.command == CMD_HOLD);
    end
    for (int pos = 0; pos < RSP_DEPTH; pos++) begin
      if ((PTR_W'(pos) < cq_count) && entry_ok_hold_run[cq_head_slot+SLOT_W'(pos)]) begin
        youngest_open = 1'b1;
        youngest_hold = entry_ok_hold[cq_head_slot+SLOT_W'(pos)];
      end
    end
    if (take_ok_cfg && (u_dut.take_cfg_q.command inside {CMD_HOLD, CMD_RUN})) begin
      youngest_open = 1'b1;
      youngest_hold = (u_dut.take_cfg_q.command == CMD_HOLD);
    end
    for (int slot = 0; slot < RSP_DEPTH; slot++) begin
      // The offset wraps at the queue size (a cast would widen the subtraction)
      slot_offset = SLOT_W'(slot) - cq_head_slot;
      cq_occupied[slot] = {1'b0, slot_offset} < cq_count;
      if (cq_occupied[slot]) begin
        ok_holds_open = ok_holds_open + CNT_W'(entry_ok_hold[slot]);
        ok_runs_open  = ok_runs_open + CNT_W'(entry_ok_run[slot]);
      end
      in_hold_queue[slot] = 1'b0;
      for (int pos = 0; pos < RSP_DEPTH; pos++) begin
        if ((PTR_W'(pos) < hq_count) && (hq_slot[SLOT_W'(hq_head+PTR_W'(pos))] == SLOT_W'(slot)))
          in_hold_queue[slot] = 1'b1;
      end
      in_mem_pipe[slot] = (read_issued && (u_dut.u_mem.read_issued_slot_q == SLOT_W'(slot))) ||
          (u_dut.u_mem.read_stage_q && (u_dut.u_mem.read_stage_slot_q == SLOT_W'(slot))) ||
          (u_dut.u_mem.word_valid_q && (u_dut.u_mem.word_slot_q == SLOT_W'(slot)));
    end
  end

  // Where the tracked request is: in the take register (trk_new_q), in the response register
  // (nothing ahead), or in the completion queue at the slot after those ahead of it
  logic                   trk_in_rsp;
  logic                   trk_in_cq;
  logic      [SLOT_W-1:0] trk_slot;
  rsp_beat_t              trk_entry;
  logic                   trk_ok_write;
  logic                   trk_ok_hold_run;
  assign trk_in_rsp = trk_q && !trk_new_q && (ahead_q == '0) && u_dut.u_cq.rsp_valid_q;
  assign trk_in_cq = trk_q && !trk_new_q && !trk_in_rsp;
  assign trk_slot = cq_head_slot + SLOT_W'(ahead_q - CNT_W'(u_dut.u_cq.rsp_valid_q));
  assign trk_ok_write = (trk_source_q == SRC_CFG) && (trk_status_q == ST_OK) &&
      (trk_command_q == CMD_WRITE);
  assign trk_ok_hold_run = (trk_source_q == SRC_CFG) && (trk_status_q == ST_OK) &&
      (trk_command_q inside {CMD_HOLD, CMD_RUN});
  always_comb begin
    trk_entry = cq_entry[0];
    for (int slot = 0; slot < RSP_DEPTH; slot++) begin
      if (trk_slot == SLOT_W'(slot)) trk_entry = cq_entry[slot];
    end
  end

  logic [LEMMA_COUNT-1:0] lemma;
  always_comb begin
    lemma = '1;
    // Take register and round robin
    lemma[0] = (u_dut.take_valid_q == pop_1_q) && (u_dut.take_prog_q == pm_req_1_q) &&
        (u_dut.last_prog_q == last_prog_q);
    lemma[1] = !(pop_1_q && !pm_req_1_q) || (u_dut.take_cfg_q == cfg_in_q);
    lemma[2] = !pm_req_1_q || (u_dut.take_prog_req_q == pm_beat_1_q);
    lemma[3] = take_hold_run_q == (u_dut.take_valid_q && !u_dut.take_prog_q &&
        (u_dut.take_cfg_q.command inside {CMD_HOLD, CMD_RUN}));
    // Stage register, the hold sequencer's flags against the reference
    lemma[4] = (u_dut.u_check.stage_q == cfg_ref_1_q) && (u_dut.u_check.cfg_q == cfg);
    lemma[5] = (u_dut.u_hold.sticky_q == err_now) && (u_dut.u_hold.error_wait_q == err_wait_q) &&
        (!u_dut.u_hold.sticky_q || u_dut.u_hold.hold_req_q);
    lemma[6] = !err_hold_q || (!core_held_q && u_dut.u_hold.error_wait_q);
    // Completion queue: counts, wait flags only on occupied slots and only one at a time
    lemma[7] = (cq_count <= PTR_W'(RSP_DEPTH)) && (hq_count <= PTR_W'(RSP_DEPTH)) &&
        (open_q == CNT_W'(u_dut.take_valid_q) + CNT_W'(cq_count) +
         CNT_W'(u_dut.u_cq.rsp_valid_q));
    lemma[8] = ((cq_wait_boundary | cq_wait_event) & ~cq_occupied) == '0;
    lemma[9] = (cq_wait_boundary & cq_wait_event) == '0;
    lemma[10] = (hold_open_q == ok_holds_open) && (run_open_q == ok_runs_open);
    lemma[11] = hu_pending_q == in_hold_queue;
    for (int slot = 0; slot < RSP_DEPTH; slot++) begin
      // A boundary wait is an accepted WRITE's; an event wait a HOLD or RUN in the hold
      // queue or a held READ in the memory pipeline
      if (cq_wait_boundary[slot]) begin
        lemma[12] = lemma[12] && (cq_entry[slot].source == SRC_CFG) &&
            (cq_entry[slot].status == ST_OK) && (cq_entry[slot].command == CMD_WRITE);
      end
      if (cq_wait_event[slot] && (cq_entry[slot].source == SRC_CFG)) begin
        lemma[13] = lemma[13] && entry_ok_hold_run[slot] &&
            in_hold_queue[slot] && !in_mem_pipe[slot];
      end
      if (cq_wait_event[slot] && (cq_entry[slot].source == SRC_PROG)) begin
        lemma[14] = lemma[14] && (cq_entry[slot].status == ST_OK) && in_mem_pipe[slot] &&
            !in_hold_queue[slot];
      end
      if (in_hold_queue[slot]) begin
        lemma[15] = lemma[15] && cq_occupied[slot] && cq_wait_event[slot] &&
            (cq_entry[slot].source == SRC_CFG) && (hu_run_q[slot] == entry_ok_run[slot]);
      end
      if (in_mem_pipe[slot]) begin
        lemma[16] = lemma[16] && cq_occupied[slot] && cq_wait_event[slot] &&
            (cq_entry[slot].source == SRC_PROG);
      end
    end
    // Hold queue: each entry's operation is its cq entry's command, slots distinct, in cq order
    for (int pos = 0; pos < RSP_DEPTH; pos++) begin
      if (PTR_W'(pos) < hq_count) begin
        lemma[17] = lemma[17] &&
            ((hq_op[SLOT_W'(hq_head + PTR_W'(pos))] == HOLD_OP_RUN) ==
             hu_run_q[hq_slot[SLOT_W'(hq_head + PTR_W'(pos))]]);
      end
    end
    // (two entries at most: the depth the proof runs at)
    if (hq_count == PTR_W'(2)) begin
      lemma[18] = (hq_slot[SLOT_W'(hq_head)] != hq_slot[SLOT_W'(hq_head + 1'b1)]) &&
          ((hq_slot[SLOT_W'(hq_head)] - cq_head_slot) <
           (hq_slot[SLOT_W'(hq_head + 1'b1)] - cq_head_slot));
    end
    // Memory pipeline: one READ per stage, distinct slots
    lemma[19] = !(read_issued && u_dut.u_mem.read_stage_q &&
                  (u_dut.u_mem.read_issued_slot_q == u_dut.u_mem.read_stage_slot_q)) &&
        !(read_issued && u_dut.u_mem.word_valid_q &&
          (u_dut.u_mem.read_issued_slot_q == u_dut.u_mem.word_slot_q)) &&
        !(u_dut.u_mem.read_stage_q && u_dut.u_mem.word_valid_q &&
          (u_dut.u_mem.read_stage_slot_q == u_dut.u_mem.word_slot_q));
    // The hold sequencer's head against the core and the last accepted HOLD or RUN
    lemma[20] = !u_dut.u_hold.acted_q || (hq_count != '0);
    lemma[21] = !(u_dut.u_hold.acted_q && (hq_op[SLOT_W'(hq_head)] == HOLD_OP_HOLD)) ||
        u_dut.u_hold.hold_req_q;
    lemma[22] = !(u_dut.u_hold.acted_q && (hq_op[SLOT_W'(hq_head)] == HOLD_OP_RUN)) ||
        !u_dut.u_hold.hold_req_q;
    lemma[23] = !((hq_count == '0) && !take_hold_run_q && last_hold_q && !err_since_q) ||
        (u_dut.u_hold.hold_req_q && core_held_q);
    lemma[24] = !((hq_count == '0) && !take_hold_run_q && !last_hold_q && !err_since_q) ||
        (!u_dut.u_hold.hold_req_q && !core_held_q && !err_hold_q);
    // The tracked request's position and its entry
    lemma[25] = !trk_q || (ahead_q < open_q);
    lemma[26] = !(trk_q && trk_new_q) || (u_dut.take_valid_q &&
        (ahead_q == CNT_W'(cq_count) + CNT_W'(u_dut.u_cq.rsp_valid_q)));
    lemma[27] = !trk_in_cq || ((ahead_q - CNT_W'(u_dut.u_cq.rsp_valid_q)) < CNT_W'(cq_count));
    lemma[28] = !trk_in_cq || ((trk_entry.source == trk_source_q) &&
        (trk_entry.status == trk_status_q) && (trk_entry.command == trk_command_q) &&
        (trk_entry.addr == ((trk_source_q == SRC_PROG) ? trk_prog_q.addr : '0)) &&
        (trk_entry.cfg == trk_cfg_q));
    lemma[29] = !trk_in_cq || trk_read_q || ((trk_entry.ecc == ECC_CLEAN) &&
        (trk_entry.rdata == '0));
    lemma[30] = !(trk_in_cq && trk_ok_write && !trk_boundary_q) || cq_wait_boundary[trk_slot];
    lemma[31] = !(trk_q && trk_read_q) || ((trk_source_q == SRC_PROG) &&
        (trk_status_q == ST_OK) && (trk_prog_q.op == PROG_READ));
    lemma[32] = !(trk_in_cq && trk_read_q && (trk_read_clk_q == 3'd0)) ||
        (read_issued && (u_dut.u_mem.read_issued_slot_q == trk_slot));
    lemma[33] = !(trk_in_cq && trk_read_q && (trk_read_clk_q == 3'd1)) ||
        (u_dut.u_mem.read_stage_q && (u_dut.u_mem.read_stage_slot_q == trk_slot));
    // (the word itself is the memory's output in that clock, held in no register)
    lemma[34] = !(trk_in_cq && trk_read_q && (trk_read_clk_q == READ_CLK_WORD)) ||
        (u_dut.u_mem.word_valid_q && (u_dut.u_mem.word_slot_q == trk_slot));
    lemma[35] = !(trk_q && !trk_new_q && trk_read_q && (trk_read_clk_q >= READ_CLK_DONE)) ||
        (trk_in_rsp ? ({u_dut.u_cq.rsp_q.ecc, u_dut.u_cq.rsp_q.rdata} == trk_word_q) :
         (!cq_wait_event[trk_slot] && ({trk_entry.ecc, trk_entry.rdata} == trk_word_q)));
    lemma[36] = !(trk_in_cq && trk_read_q && (trk_read_clk_q < READ_CLK_DONE)) ||
        cq_wait_event[trk_slot];
    lemma[37] = !(trk_in_cq && trk_ok_hold_run) ||
        (trk_hu_q && (trk_hu_slot_q == trk_slot) &&
         (trk_hu_done_q ? !cq_wait_event[trk_slot] : in_hold_queue[trk_slot]));
    lemma[38] = !(trk_in_rsp && trk_ok_hold_run) || (trk_hu_q && trk_hu_done_q);
    lemma[39] = !(trk_q && !trk_new_q && (trk_source_q == SRC_PROG)) || !trk_hu_q;
    // The counters stay in range, so their sums in the credit rule do not wrap
    lemma[40] = (open_q <= CNT_W'(RSP_DEPTH)) && (occ_q <= CNT_W'(RSP_DEPTH)) &&
        (hold_open_q <= CNT_W'(RSP_DEPTH)) && (run_open_q <= CNT_W'(RSP_DEPTH));
    // A prog request taken behind a HOLD finds the core held, behind a RUN running
    lemma[41] = !(trk_after_hold_q || trk_after_run_q) || ((trk_source_q == SRC_PROG) &&
        !(trk_after_hold_q && trk_after_run_q));
    lemma[42] = !(trk_q && trk_new_q && trk_after_hold_q) ||
        (u_dut.u_hold.hold_req_q && core_held_q);
    lemma[43] = !(trk_q && trk_new_q && trk_after_run_q) ||
        (!u_dut.u_hold.hold_req_q && !core_held_q);
    // The last accepted HOLD or RUN is the open one when only one kind is open
    lemma[45] = ((hold_open_q == '0) || (run_open_q != '0) || last_hold_q) &&
        ((run_open_q == '0) || (hold_open_q != '0) || !last_hold_q);
    lemma[46] = !youngest_open || (last_hold_q == youngest_hold);
    // HOLDs and RUNs complete in request order: one still waiting has no completed one behind
    for (int older = 0; older < RSP_DEPTH; older++) begin
      for (int younger = older + 1; younger < RSP_DEPTH; younger++) begin
        if ((PTR_W'(younger) < cq_count) && entry_ok_hold_run[cq_head_slot+SLOT_W'(older)] &&
            cq_wait_event[cq_head_slot+SLOT_W'(older)] &&
            entry_ok_hold_run[cq_head_slot+SLOT_W'(younger)]) begin
          lemma[47] = lemma[47] && cq_wait_event[cq_head_slot+SLOT_W'(younger)];
        end
      end
    end
    lemma[44] = !(trk_q && !trk_new_q) ||
        ((!trk_after_hold_q || (trk_status_q == ST_OK)) &&
         (!trk_after_run_q || (trk_status_q == ST_NOT_HELD)));
  end

  for (genvar index = 0; index < LEMMA_COUNT; index++) begin : gen_lemma
    always_comb begin
      if (rst_ni && (LEMMAS == 1)) assert (lemma[index]);
      if (rst_ni && (LEMMAS == 2)) assume (lemma[index]);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (rst_ni) begin
      // Hold sequencer: pushed exactly for the accepted HOLDs and RUNs, at P + 1; the hold
      // request rises only for a pending HOLD or a memory error and falls only for a pending
      // RUN; a done only for a pending entry
      if (ON_UNIT) assert (hu_push == hu_push_ref_q);
      if (ON_UNIT && hu_push) assert (hu_op == hu_op_ref_q);
      if (ON_UNIT && hu_push) assert (!hu_pending_q[hu_slot]);
      if (ON_UNIT && hu_done) assert (hu_pending_q[hu_done_slot]);
      if (ON_UNIT && past_q && hold_req && !hold_req_q) assert (hu_any_hold || mem_error_q);
      if (ON_UNIT && hold_fall) assert (hu_any_run);
      // A HOLD or RUN is answered only after its entry is done
      if (ON_UNIT && trk_answer && (trk_source_q == SRC_CFG) && (trk_status_q == ST_OK) &&
          (trk_command_q inside {CMD_HOLD, CMD_RUN}))
        assert (trk_hu_q && trk_hu_done_q);
      // One response per request: a response only for an open request; at most one take
      // per clock; no response pushed without room in the response FIFO
      if (ON_ORDER && rsp_push) assert (open_q != '0);
      if (ON_ORDER) assert (!(cfg_pop && prog_pop));
      if (ON_ORDER && rsp_valid) assert (rsp_ready);
      if (ON_ORDER) assert ((open_q + occ_q) <= CNT_W'(RSP_DEPTH));
      // Never waiting: a cfg beat is taken unless prog is, and prog is taken when it may be
      if (ON_TAKE && cfg_valid_i) assert (cfg_pop || prog_pop);
      if (ON_TAKE && prog_valid_i && (hold_open_q == '0) && (run_open_q == '0) && !take_hold_run_q)
        assert (cfg_pop || prog_pop);
      // prog is not taken while a HOLD or RUN is in the take register
      if (ON_TAKE && prog_pop) assert (!take_hold_run_q);
      // Round robin when both can be taken
      if (ON_TAKE && cfg_pop && prog_valid_i && (hold_open_q == '0) && (run_open_q == '0) &&
          !take_hold_run_q)
        assert (last_prog_q);
      if (ON_TAKE && prog_pop && cfg_valid_i) assert (!last_prog_q);

      // In request order: the tracked request's response is the one due, answered in time
      if (ON_AGE && trk_q) assert (age_q < AGE_W'(AGE_MAX));
      if (ON_ORDER && trk_answer) begin
        assert (rsp.source == trk_source_q);
        assert (rsp.status == trk_status_q);
        assert (rsp.command == trk_command_q);
        assert (rsp.addr == ((trk_source_q == SRC_PROG) ? trk_prog_q.addr : '0));
        assert (rsp.cfg == trk_cfg_q);
        if (!trk_read_q) assert ((rsp.ecc == ECC_CLEAN) && (rsp.rdata == '0));
        // A WRITE is answered once a boundary has passed after its check
        if ((trk_source_q == SRC_CFG) && (trk_status_q == ST_OK) && (trk_command_q == CMD_WRITE))
          assert (trk_boundary_q);
      end
      // A prog request behind a HOLD is never refused; behind a RUN it is
      if (ON_PROG && trk_answer && trk_after_hold_q) assert (rsp.status == ST_OK);
      if (ON_PROG && trk_answer && trk_after_run_q) assert (rsp.status == ST_NOT_HELD);
      if (ON_READ && trk_answer && trk_read_q) assert ({rsp.ecc, rsp.rdata} == trk_word_q);
      // A held prog READ is complete at P + 4: the memory unit's decode of the memory's output
      // enters the completion queue for its slot at that edge and at no earlier one; its
      // response is released at P + 5 if it is the head, so from P + 6 it is written as soon
      // as no response is ahead of it, and never before P + 6
      if (ON_READ && trk_q && trk_read_q && (trk_read_clk_q == READ_CLK_WORD)) begin
        assert (u_dut.u_cq.read_done_valid_i && (u_dut.u_cq.read_done_slot_i == trk_slot));
        assert ({u_dut.u_cq.read_done_ecc_i, u_dut.u_cq.read_done_data_i} == decode(
            pm_rdata_any_i
        ));
      end
      if (ON_READ && trk_q && trk_read_q && (trk_read_clk_q < READ_CLK_WORD))
        assert (!(u_dut.u_cq.read_done_valid_i && (u_dut.u_cq.read_done_slot_i == trk_slot)));
      if (ON_READ && trk_q && trk_read_q && (trk_read_clk_q == READ_CLK_ANSWER) && (ahead_q == '0))
        assert (rsp_push);
      if (ON_READ && trk_answer && trk_read_q) assert (trk_read_clk_q == READ_CLK_ANSWER);
      // held and mem_error as they stood when the response was released (a HOLD's response
      // released after a RUN behind it has acted shows the core running)
      if (ON_ORDER && rsp_push) assert ((rsp.held == held_q) && (rsp.mem_error == err_now_q));

      // The configuration changes only on a boundary edge, to the stage register as it was
      // before that edge: the last WRITE checked before it
      if (ON_STATE && past_q && !boundary_q) assert (cfg == cfg_out_q);
      if (ON_STATE && past_q && boundary_q) assert (cfg == cfg_ref_2_q);
      if (ON_STATE && !past_q) assert (cfg == CONFIG_DEFAULT);

      // Program memory only while held: each prog request held at P + 1 drives the port from
      // P + 1 (the memory's port register takes it at P + 2), a WRITE with its encoded word,
      // and nothing else does
      if (ON_STATE && (pm_en || pm_we)) assert (held && hold_req);
      if (ON_STATE) assert (pm_en == pm_req_2_q);
      if (ON_STATE) assert (pm_we == pm_write_2_q);
      if (ON_STATE && pm_en) assert (pm_addr == pm_beat_2_q.addr);
      if (ON_STATE && pm_we) assert (pm_wdata == encode(pm_beat_2_q.data));

      // Hold request: rises only for a HOLD or a memory error (at the next edge), falls only
      // for a RUN, and never before the core was held after a memory error
      if (ON_HOLD && past_q && hold_req && !hold_req_q) assert ((hold_open_q != '0) || mem_error_q);
      if (ON_STATE && mem_error_q) assert (hold_req);
      if (ON_HOLD && hold_fall) assert (run_open_q != '0);
      if (ON_STATE && hold_fall) assert (!err_wait_q);
      if (ON_STATE && !past_q) assert (hold_req);
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (trk_answer && (trk_status_q == ST_OK) && (trk_command_q == CMD_WRITE) &&
             (trk_source_q == SRC_CFG) && (trk_cfg_q != CONFIG_DEFAULT));
      cover (trk_answer && (trk_command_q == CMD_RUN) && (trk_status_q == ST_OK));
      cover (trk_answer && trk_read_q && (rsp.ecc == ECC_CORRECTED));
      cover (trk_q && trk_read_q && (trk_read_clk_q == READ_CLK_ANSWER) && (ahead_q == '0));
      cover (pm_we);
      cover (rsp_push && rsp.mem_error);
      cover (trk_answer && (trk_status_q == ST_NOT_HELD));
      cover (trk_answer && (trk_status_q == ST_RANGE));
      cover (past_q && boundary_q && (cfg != cfg_out_q));
    end
  end

endmodule
