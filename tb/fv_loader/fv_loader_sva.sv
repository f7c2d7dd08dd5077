// Concurrent-assertion form of the bedrock_loader control properties proved by the formal
// harness, bound to the loader: the same reference state and one tracked request at a time
// (chosen at random at its pop), stream assumptions checked as assumptions, every property
// evaluation counted in checks.
module fv_loader_sva
  import bedrock_pkg::*;
  import bedrock_loader_pkg::*;
#(
    parameter int unsigned T1_FILT_MAX = 15,
    parameter int unsigned RSP_DEPTH = 16,
    parameter int unsigned MC_CLKS = 30,
    // As in the formal harness: every request ahead may wait up to three machine cycles
    parameter int unsigned AGE_MAX = (RSP_DEPTH + 1) * (3 * MC_CLKS + 8)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic                       boundary_i,
    input logic                       cfg_valid_i,
    input logic                       cfg_ready_o,
    input cfg_beat_t                  cfg_i,
    input logic                       prog_valid_i,
    input logic                       prog_ready_o,
    input prog_beat_t                 prog_i,
    input logic                       rsp_valid_o,
    input logic                       rsp_ready_i,
    input rsp_beat_t                  rsp_o,
    input logic                       pm_en_o,
    input logic                       pm_we_o,
    input logic       [     PC_W-1:0] pm_addr_o,
    input logic       [PM_WORD_W-1:0] pm_wdata_o,
    input logic       [PM_WORD_W-1:0] pm_rdata_i,
    input logic                       hold_req_o,
    input logic                       held_i,
    input logic                       mem_error_i,
    input config_t                    cfg_o
);

  localparam logic [DATA_W-1:0] T1_FILT_LIMIT = DATA_W'(T1_FILT_MAX);
  localparam int unsigned CNT_W = $clog2(RSP_DEPTH + 1) + 1;
  localparam int unsigned SLOT_W = (RSP_DEPTH > 1) ? $clog2(RSP_DEPTH) : 1;
  // A held prog READ's clocks, counted from P + 1 (specification, loader table): the value
  // seen at edge P + 4, when the memory's output holds the word and its decode enters the
  // completion queue (the READ complete), and at edge P + 6, the first at which its response
  // can be written to cfg_rsp (the response register at P + 5); the count stops there
  localparam logic [2:0] READ_CLK_WORD = 3'd2;
  localparam logic [2:0] READ_CLK_ANSWER = 3'd4;

  longint unsigned checks = 0;
  int unsigned ok_writes_answered = 0;
  int unsigned prog_writes = 0;
  int unsigned reads_answered = 0;
  int unsigned not_held_answered = 0;
  int unsigned runs_answered = 0;
  int unsigned refusals_answered = 0;
  int unsigned error_responses = 0;
  int unsigned coalesced = 0;
  int unsigned tracked = 0;
  // How often the READ completion checks' antecedents held: the word due at P + 4, the clocks
  // before it, a response due from P + 6 with none ahead, and of those, at P + 6 itself
  int unsigned reads_done_due = 0;
  int unsigned reads_done_early_checked = 0;
  int unsigned reads_answer_due = 0;
  int unsigned reads_answered_at_p6 = 0;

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

  // {status, corrected byte}: Hamming positions 1..12 hold c0, c1, d0, c2, d1, d2, d3, c3,
  // d4, d5, d6, d7; the overall parity tells a single from a double error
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

  logic cfg_pop;
  logic prog_pop;
  logic rsp_push;
  rsp_status_e pop_status;
  logic pop_ok;
  logic rsp_is_hold;
  logic rsp_is_run;
  assign cfg_pop = cfg_valid_i && cfg_ready_o;
  assign prog_pop = prog_valid_i && prog_ready_o;
  assign rsp_push = rsp_valid_o && rsp_ready_i;
  assign pop_status = expected_status(cfg_i);
  assign pop_ok = cfg_pop && (pop_status == ST_OK);
  assign rsp_is_hold = rsp_push && (rsp_o.source == SRC_CFG) && (rsp_o.status == ST_OK) &&
      (rsp_o.command == CMD_HOLD);
  assign rsp_is_run = rsp_push && (rsp_o.source == SRC_CFG) && (rsp_o.status == ST_OK) &&
      (rsp_o.command == CMD_RUN);

  // -----------------------------------------------------------------------------------------
  // Reference state, as in the formal harness
  // -----------------------------------------------------------------------------------------
  logic past_q;
  logic [CNT_W-1:0] open_q;
  logic [CNT_W-1:0] hold_open_q;
  logic [CNT_W-1:0] run_open_q;
  logic take_hold_run_q;
  logic last_hold_q;
  logic err_since_q;
  logic last_prog_q;
  config_t cfg_ref_q;
  logic err_q;
  logic err_now;
  logic err_wait_q;
  logic hold_req_q;
  logic hold_fall;
  logic [1:0] writes_staged_q;
  assign hold_fall = past_q && hold_req_q && !hold_req_o;
  assign err_now   = err_q && !hold_fall;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_q          <= 1'b0;
      open_q          <= '0;
      hold_open_q     <= '0;
      run_open_q      <= '0;
      take_hold_run_q <= 1'b0;
      last_hold_q     <= 1'b1;
      err_since_q     <= 1'b0;
      last_prog_q     <= 1'b0;
      cfg_ref_q       <= CONFIG_DEFAULT;
      err_q           <= 1'b0;
      err_wait_q      <= 1'b0;
      hold_req_q      <= 1'b1;
      writes_staged_q <= '0;
    end else begin
      past_q <= 1'b1;
      hold_req_q <= hold_req_o;
      open_q <= open_q + CNT_W'(cfg_pop || prog_pop) - CNT_W'(rsp_push);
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
      if (pop_ok && (cfg_i.command == CMD_WRITE)) cfg_ref_q <= cfg_i.cfg;
      if (mem_error_i) err_q <= 1'b1;
      else if (hold_fall) err_q <= 1'b0;
      if (mem_error_i) err_wait_q <= 1'b1;
      else if (held_i) err_wait_q <= 1'b0;
      // Two WRITEs checked between boundaries take effect together
      if (boundary_i) writes_staged_q <= '0;
      else if (pop_ok && (cfg_i.command == CMD_WRITE) && (writes_staged_q != 2'd3))
        writes_staged_q <= writes_staged_q + 2'd1;
      if (boundary_i && (writes_staged_q >= 2'd2)) coalesced++;
      if (pm_we_o) prog_writes++;
    end
  end

  // -----------------------------------------------------------------------------------------
  // One tracked request
  // -----------------------------------------------------------------------------------------
  logic track;
  always @(negedge clk_i) track = ($urandom_range(1) == 0);

  logic trk_q;
  logic trk_new_q;
  logic [CNT_W-1:0] ahead_q;
  int unsigned age_q;
  rsp_source_e trk_source_q;
  rsp_status_e trk_status_q;
  logic [CMD_W-1:0] trk_command_q;
  prog_beat_t trk_prog_q;
  config_t trk_cfg_q;
  logic trk_boundary_q;
  logic trk_read_q;
  // Clocks since P + 1: the memory's output holds the word in the third, from P + 3 to P + 4
  logic [2:0] trk_read_clk_q;
  logic [DATA_W+1:0] trk_word_q;  // {ecc, byte} decoded from the memory's output then
  logic [SLOT_W-1:0] trk_slot_q;  // its completion queue slot, the tail at its check
  logic trk_after_hold_q;
  logic trk_after_run_q;
  logic trk_start;
  logic trk_answer;
  logic trk_ok_write;
  assign trk_start = !trk_q && track && (cfg_pop || prog_pop);
  assign trk_answer = trk_q && rsp_push && (ahead_q == '0);
  assign trk_ok_write = (trk_source_q == SRC_CFG) && (trk_status_q == ST_OK) &&
      (trk_command_q == CMD_WRITE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_q            <= 1'b0;
      trk_new_q        <= 1'b0;
      ahead_q          <= '0;
      age_q            <= 0;
      trk_source_q     <= SRC_CFG;
      trk_status_q     <= ST_OK;
      trk_command_q    <= '0;
      trk_prog_q       <= '0;
      trk_cfg_q        <= CONFIG_DEFAULT;
      trk_boundary_q   <= 1'b0;
      trk_read_q       <= 1'b0;
      trk_read_clk_q   <= '0;
      trk_word_q       <= '0;
      trk_slot_q       <= '0;
      trk_after_hold_q <= 1'b0;
      trk_after_run_q  <= 1'b0;
    end else begin
      trk_new_q <= trk_start;
      if (trk_start) begin
        trk_q            <= 1'b1;
        ahead_q          <= open_q - CNT_W'(rsp_push);
        age_q            <= 0;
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
        tracked++;
      end else if (trk_q) begin
        age_q <= age_q + 1;
        if (rsp_push) ahead_q <= ahead_q - CNT_W'(ahead_q != '0);
        if (trk_answer) trk_q <= 1'b0;
        if (!trk_new_q && boundary_i) trk_boundary_q <= 1'b1;
        if (trk_new_q) trk_slot_q <= u_cq.push_slot_o;
        if (trk_new_q && (trk_source_q == SRC_PROG)) begin
          trk_status_q <= (held_i && hold_req_o) ? ST_OK : ST_NOT_HELD;
          trk_read_q   <= held_i && hold_req_o && (trk_prog_q.op == PROG_READ);
        end
        if (trk_read_q && (trk_read_clk_q != READ_CLK_ANSWER))
          trk_read_clk_q <= trk_read_clk_q + 3'd1;
        if (trk_read_q && (trk_read_clk_q == READ_CLK_WORD)) trk_word_q <= decode(pm_rdata_i);
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && trk_answer) begin
      if (trk_ok_write) ok_writes_answered++;
      if (trk_read_q) reads_answered++;
      if (trk_source_q == SRC_PROG && trk_status_q == ST_NOT_HELD) not_held_answered++;
      if (trk_source_q == SRC_CFG && trk_status_q == ST_OK && trk_command_q == CMD_RUN)
        runs_answered++;
      if (trk_source_q == SRC_CFG && trk_status_q != ST_OK) refusals_answered++;
    end
    if (rst_ni && rsp_push && rsp_o.mem_error) error_responses++;
    if (rst_ni && trk_q && trk_read_q) begin
      if (trk_read_clk_q == READ_CLK_WORD) reads_done_due++;
      if (trk_read_clk_q < READ_CLK_WORD) reads_done_early_checked++;
      if ((trk_read_clk_q == READ_CLK_ANSWER) && (ahead_q == '0)) begin
        reads_answer_due++;
        if ($past(trk_read_clk_q) != READ_CLK_ANSWER) reads_answered_at_p6++;
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // The hold sequencer's ports (the loader's u_hold), as in the formal harness
  // -----------------------------------------------------------------------------------------
  logic hu_push;
  hold_op_e hu_op;
  logic [SLOT_W-1:0] hu_slot;
  logic hu_done;
  logic [SLOT_W-1:0] hu_done_slot;
  assign hu_push = u_hold.push_valid_i;
  assign hu_op = u_hold.push_op_i;
  assign hu_slot = u_hold.push_slot_i;
  assign hu_done = u_hold.done_valid_o;
  assign hu_done_slot = u_hold.done_slot_o;

  logic [RSP_DEPTH-1:0] hu_pending_q;
  logic [RSP_DEPTH-1:0] hu_run_q;
  logic hu_push_ref_q;
  hold_op_e hu_op_ref_q;
  logic hu_any_hold;
  logic hu_any_run;
  logic trk_hu_q;
  logic trk_hu_done_q;
  logic [SLOT_W-1:0] trk_hu_slot_q;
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

  // -----------------------------------------------------------------------------------------
  // Environment, as the formal harness assumes it
  // -----------------------------------------------------------------------------------------
  cfg_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_valid_i && !cfg_ready_o |=> cfg_valid_i && $stable(
      cfg_i
  ))
  else $fatal(1, "stimulus: cfg beat withdrawn");
  prog_held :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
                   prog_valid_i && !prog_ready_o |=> prog_valid_i && $stable(
      prog_i
  ))
  else $fatal(1, "stimulus: prog beat withdrawn");
  error_while_running :
  assume property (@(posedge clk_i) disable iff (!rst_ni) mem_error_i |-> !held_i && !$past(
      mem_error_i
  ))
  else $fatal(1, "stimulus: memory error while held");

  // -----------------------------------------------------------------------------------------
  // Properties
  // -----------------------------------------------------------------------------------------
  // One response per request; at most one take per clock; no response without room
  response_for_open_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> open_q != '0) checks++;
  else $fatal(1, "response without an open request");
  one_pop_per_clock :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cfg_pop && prog_pop)) checks++;
  else $fatal(1, "cfg and prog popped together");
  response_never_waits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> rsp_ready_i) checks++;
  else $fatal(1, "response offered without room");
  open_within_credits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) open_q <= CNT_W'(RSP_DEPTH)) checks++;
  else $fatal(1, "%0d requests open", open_q);
  // Never waiting, prog behind HOLD and RUN, round robin
  cfg_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_valid_i |-> cfg_pop || prog_pop)
    checks++;
  else $fatal(1, "cfg beat not taken");
  prog_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prog_valid_i && hold_open_q == '0 && run_open_q == '0 && !take_hold_run_q
                   |-> cfg_pop || prog_pop)
    checks++;
  else $fatal(1, "prog beat not taken with no HOLD or RUN open");
  prog_not_behind_hold_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_pop |-> !take_hold_run_q) checks++;
  else $fatal(1, "prog taken behind a HOLD or RUN in the take register");
  round_robin_cfg :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cfg_pop && prog_valid_i && hold_open_q == '0 && run_open_q == '0 &&
                   !take_hold_run_q |-> last_prog_q)
    checks++;
  else $fatal(1, "cfg taken twice with prog waiting");
  round_robin_prog :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prog_pop && cfg_valid_i |-> !last_prog_q)
    checks++;
  else $fatal(1, "prog taken twice with cfg waiting");

  // In request order: the tracked request's response is the one due, answered in time
  answered_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trk_q |-> age_q < AGE_MAX) checks++;
  else $fatal(1, "request open for %0d clocks", age_q);
  response_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer |-> rsp_o.source == trk_source_q && rsp_o.status == trk_status_q &&
                   rsp_o.command == trk_command_q &&
                   rsp_o.addr == ((trk_source_q == SRC_PROG) ? trk_prog_q.addr : '0) &&
                   rsp_o.cfg == trk_cfg_q)
    checks++;
  else
    $fatal(
        1,
        "response %h, expected source %0d status %0d command %0d addr %03h cfg %04h",
        rsp_o,
        trk_source_q,
        trk_status_q,
        trk_command_q,
        trk_prog_q.addr,
        trk_cfg_q
    );
  prog_behind_hold_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer && trk_after_hold_q |-> rsp_o.status == ST_OK)
    checks++;
  else $fatal(1, "prog request behind a HOLD refused");
  prog_behind_run_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer && trk_after_run_q |-> rsp_o.status == ST_NOT_HELD)
    checks++;
  else $fatal(1, "prog request behind a RUN not refused");
  read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer |-> (trk_read_q ? {rsp_o.ecc, rsp_o.rdata} == trk_word_q :
                                   rsp_o.ecc == ECC_CLEAN && rsp_o.rdata == '0))
    checks++;
  else $fatal(1, "read data %h ecc %0d, expected %h", rsp_o.rdata, rsp_o.ecc, trk_word_q);
  // A held prog READ is complete at P + 4 (specification, loader table): the memory unit's
  // decode of the memory's output enters the completion queue for its slot at that edge and
  // at no earlier one; its response is released at P + 5 if it is the head, so from P + 6
  // it is written as soon as no response is ahead of it, and never before P + 6
  read_done_at_p4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_q && trk_read_q && trk_read_clk_q == READ_CLK_WORD |->
                   u_cq.read_done_valid_i && u_cq.read_done_slot_i == trk_slot_q &&
                   {u_cq.read_done_ecc_i, u_cq.read_done_data_i} == decode(
      pm_rdata_i
  ))
    checks++;
  else
    $fatal(
        1,
        "READ of slot %0d: completion queue read done %0d slot %0d data %h ecc %0d at P + 4",
        trk_slot_q,
        u_cq.read_done_valid_i,
        u_cq.read_done_slot_i,
        u_cq.read_done_data_i,
        u_cq.read_done_ecc_i
    );
  read_done_not_before_p4 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_q && trk_read_q && trk_read_clk_q < READ_CLK_WORD |->
                   !(u_cq.read_done_valid_i && u_cq.read_done_slot_i == trk_slot_q))
    checks++;
  else $fatal(1, "READ of slot %0d done before P + 4", trk_slot_q);
  read_answered_once_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_q && trk_read_q && trk_read_clk_q == READ_CLK_ANSWER && ahead_q == '0 |->
                   rsp_push)
    checks++;
  else $fatal(1, "READ complete at P + 4 not answered with no response ahead of it");
  read_not_answered_before_p6 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer && trk_read_q |-> trk_read_clk_q == READ_CLK_ANSWER)
    checks++;
  else $fatal(1, "READ answered before P + 6");
  write_after_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer && trk_ok_write |-> trk_boundary_q)
    checks++;
  else $fatal(1, "WRITE answered before a boundary");
  released_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_push && past_q |-> rsp_o.held == $past(
      held_i
  ) && rsp_o.mem_error == $past(
      err_now
  ))
    checks++;
  else $fatal(1, "response held %0d mem_error %0d", rsp_o.held, rsp_o.mem_error);

  // The configuration changes only on a boundary edge, to the stage register before it
  cfg_only_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !boundary_i |=> $stable(cfg_o)) checks++;
  else $fatal(1, "cfg_o changed after a clock without boundary_i");
  cfg_stage_at_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni) boundary_i && $past(
      past_q
  ) |=> cfg_o == $past(
      cfg_ref_q, 2
  ))
    checks++;
  else $fatal(1, "cfg_o %04h after a boundary", cfg_o);
  cfg_default_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !past_q |-> cfg_o == CONFIG_DEFAULT)
    checks++;
  else $fatal(1, "cfg_o %04h after reset", cfg_o);

  // Program memory only while held: a prog request held at P + 1 drives the port from P + 1
  // (the memory's port register takes it at P + 2)
  memory_only_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_en_o || pm_we_o |-> held_i && hold_req_o)
    checks++;
  else $fatal(1, "program memory used while running");
  memory_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   prog_pop ##1 held_i && hold_req_o |=> pm_en_o &&
                   pm_we_o == ($past(
      prog_i.op, 2
  ) == PROG_WRITE) && pm_addr_o == $past(
      prog_i.addr, 2
  ) && (!pm_we_o || pm_wdata_o == encode(
      $past(prog_i.data, 2)
  )))
    checks++;
  else $fatal(1, "prog request held at its check not carried to the memory port");
  write_is_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_we_o |-> pm_en_o) checks++;
  else $fatal(1, "program memory write without enable");
  memory_only_for_requests :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pm_en_o && past_q |-> $past(
      prog_pop, 2
  ) && $past(
      held_i && hold_req_o
  ))
    checks++;
  else $fatal(1, "program memory port used without a held prog request");

  // Hold request and sticky memory-error flag
  hold_rises_for_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_q && $rose(
      hold_req_o
  ) |-> hold_open_q != '0 || $past(
      mem_error_i
  ))
    checks++;
  else $fatal(1, "hold request rose without a HOLD or memory error");
  hold_after_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_error_i |=> hold_req_o) checks++;
  else $fatal(1, "no hold request after a memory error");
  hold_falls_for_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_fall |-> run_open_q != '0 && !err_wait_q)
    checks++;
  else $fatal(1, "hold request fell without a RUN, or before the core held after an error");
  // The same at the hold sequencer's ports
  hold_pushes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   hu_push == hu_push_ref_q && (!hu_push || hu_op == hu_op_ref_q))
    checks++;
  else $fatal(1, "hold sequencer push not for an accepted HOLD or RUN");
  hold_push_free_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hu_push |-> !hu_pending_q[hu_slot])
    checks++;
  else $fatal(1, "hold sequencer push into a pending slot");
  hold_done_pending_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hu_done |-> hu_pending_q[hu_done_slot])
    checks++;
  else $fatal(1, "hold sequencer done for a slot not pending");
  hold_rises_for_pending_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_q && $rose(
      hold_req_o
  ) |-> hu_any_hold || $past(
      mem_error_i
  ))
    checks++;
  else $fatal(1, "hold request rose without a pending HOLD or memory error");
  hold_falls_for_pending_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_fall |-> hu_any_run) checks++;
  else $fatal(1, "hold request fell without a pending RUN");
  hold_answered_after_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   trk_answer && trk_source_q == SRC_CFG && trk_status_q == ST_OK &&
                   trk_command_q inside {CMD_HOLD, CMD_RUN} |-> trk_hu_q && trk_hu_done_q)
    checks++;
  else $fatal(1, "HOLD or RUN answered before its hold sequencer entry was done");
  hold_after_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !past_q |-> hold_req_o) checks++;
  else $fatal(1, "no hold request after reset");

endmodule
