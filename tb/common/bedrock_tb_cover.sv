// Top-level cover points of the bedrock-mcu test plan: opcodes run on bedrock_mcu, cfg
// and prog requests with their responses, port_evt and port_in, the converter, program memory
// ECC through prog READ and RESET in each state, from the ports of the top level's units. Bound
// into bedrock_mcu, which it reaches by upward names; the core's points come with it.
`include "bedrock_assert.svh"
`include "common/bedrock_tb_cover_row.svh"
module bedrock_tb_cover #(
    parameter int unsigned T1_FILT_MAX = 15
);
  import bedrock_pkg::*;
  import bedrock_loader_pkg::*;

  typedef enum int {
    REQ_WRITE,
    REQ_READ,
    REQ_HOLD,
    REQ_RUN,
    REQ_OTHER
  } req_kind_e;

  localparam logic [DATA_W-1:0] OPCODE_RAD = 8'h80;
  localparam int unsigned WINDOW_CYCLES = 4;
  localparam mc_state_t S_COMMIT_EARLY = S_LAST - 5'd1;
  localparam mc_state_t S_SCRUB_FIRST = 5'd1;

  bedrock_core_cover u_core_cover ();

  logic xtal_clk;
  logic xtal_rst_n;
  logic sys_clk;
  logic sys_rst_n;
  logic reset;
  assign xtal_clk   = u_core.clk_i;
  assign xtal_rst_n = u_core.rst_ni;
  assign sys_clk    = u_rsp_credit.clk_i;
  assign sys_rst_n  = u_rsp_credit.rst_ni;
  assign reset      = u_reset_seq.reset_i;

  // -----------------------------------------------------------------------------------------
  // Every opcode run at the top level (all 256 values, illegal ones included)
  // -----------------------------------------------------------------------------------------
  logic top_start;
  assign top_start = u_core_cover.start_instr && u_core_cover.start_clean;

  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 0, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 1, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 2, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 3, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 4, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 5, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 6, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 7, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 8, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, 9, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, a, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, b, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, c, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, d, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, e, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_top_op, top_start, u_core_cover.start_op, f, xtal_clk, xtal_rst_n)

  // -----------------------------------------------------------------------------------------
  // cfg and prog: each response paired with its request (responses leave in request order per
  // source); the flags are registered, so every point is one clock after its response
  // -----------------------------------------------------------------------------------------
  cfg_beat_t cfg_sent[$];
  prog_beat_t prog_sent[$];
  rsp_beat_t rsp;
  logic rsp_take;
  cfg_beat_t cfg_head;
  prog_beat_t prog_head;
  logic cfg_rsp_q;
  logic prog_rsp_q;
  cfg_beat_t cfg_req_q;
  prog_beat_t prog_req_q;
  rsp_beat_t rsp_q;

  assign rsp      = rsp_beat_t'(u_rsp_fifo.rd_data_o);
  assign rsp_take = u_rsp_fifo.rd_valid_o && u_rsp_fifo.rd_ready_i;

  always @(posedge sys_clk) begin
    cfg_rsp_q  <= 1'b0;
    prog_rsp_q <= 1'b0;
    if (!sys_rst_n) begin
      cfg_sent.delete();
      prog_sent.delete();
    end else begin
      cfg_head  = (cfg_sent.size() != 0) ? cfg_sent[0] : '0;
      prog_head = (prog_sent.size() != 0) ? prog_sent[0] : '0;
      if (rsp_take && (rsp.source == SRC_CFG) && (cfg_sent.size() != 0)) begin
        cfg_rsp_q <= 1'b1;
        cfg_req_q <= cfg_head;
        void'(cfg_sent.pop_front());
      end
      if (rsp_take && (rsp.source == SRC_PROG) && (prog_sent.size() != 0)) begin
        prog_rsp_q <= 1'b1;
        prog_req_q <= prog_head;
        void'(prog_sent.pop_front());
      end
      rsp_q <= rsp;
      if (u_rsp_credit.cfg_push_o) cfg_sent.push_back(cfg_beat_t'(u_cfg_fifo.wr_data_i));
      if (u_rsp_credit.prog_push_o) prog_sent.push_back(prog_beat_t'(u_prog_fifo.wr_data_i));
    end
  end

  req_kind_e cfg_kind_q;
  logic reserved_q;
  logic over_range_q;
  assign reserved_q   = cfg_req_q.reserved != '0;
  assign over_range_q = 32'(cfg_req_q.cfg.t1_filt) > T1_FILT_MAX;

  always_comb begin
    unique case (cfg_req_q.command)
      CMD_WRITE: cfg_kind_q = REQ_WRITE;
      CMD_READ:  cfg_kind_q = REQ_READ;
      CMD_HOLD:  cfg_kind_q = REQ_HOLD;
      CMD_RUN:   cfg_kind_q = REQ_RUN;
      default:   cfg_kind_q = REQ_OTHER;
    endcase
  end

  // Every cfg command crossed with every status it can be given (section 9: COMMAND is checked
  // first, then RESERVED, then RANGE, which only a WRITE can fail; NOT_HELD is prog's only)
  logic cfg_done;
  assign cfg_done = cfg_rsp_q;
  `COVER(cover_cfg_write_ok, cfg_done && cfg_kind_q == REQ_WRITE && rsp_q.status == ST_OK, sys_clk,
         sys_rst_n)
  `COVER(cover_cfg_write_reserved,
         cfg_done && cfg_kind_q == REQ_WRITE && rsp_q.status == ST_RESERVED, sys_clk, sys_rst_n)
  `COVER(cover_cfg_write_range, cfg_done && cfg_kind_q == REQ_WRITE && rsp_q.status == ST_RANGE,
         sys_clk, sys_rst_n)
  `COVER(cover_cfg_write_reserved_over_range,
         cfg_done && cfg_kind_q == REQ_WRITE && rsp_q.status == ST_RESERVED && over_range_q,
         sys_clk, sys_rst_n)
  `COVER(cover_cfg_read_ok, cfg_done && cfg_kind_q == REQ_READ && rsp_q.status == ST_OK, sys_clk,
         sys_rst_n)
  `COVER(cover_cfg_read_reserved,
         cfg_done && cfg_kind_q == REQ_READ && rsp_q.status == ST_RESERVED, sys_clk, sys_rst_n)
  `COVER(cover_cfg_hold_ok, cfg_done && cfg_kind_q == REQ_HOLD && rsp_q.status == ST_OK, sys_clk,
         sys_rst_n)
  `COVER(cover_cfg_hold_reserved,
         cfg_done && cfg_kind_q == REQ_HOLD && rsp_q.status == ST_RESERVED, sys_clk, sys_rst_n)
  `COVER(cover_cfg_run_ok, cfg_done && cfg_kind_q == REQ_RUN && rsp_q.status == ST_OK, sys_clk,
         sys_rst_n)
  `COVER(cover_cfg_run_reserved, cfg_done && cfg_kind_q == REQ_RUN && rsp_q.status == ST_RESERVED,
         sys_clk, sys_rst_n)
  `COVER(cover_cfg_other_command,
         cfg_done && cfg_kind_q == REQ_OTHER && rsp_q.status == ST_COMMAND, sys_clk, sys_rst_n)
  `COVER(cover_cfg_other_command_with_reserved,
         cfg_done && cfg_kind_q == REQ_OTHER && rsp_q.status == ST_COMMAND && reserved_q, sys_clk,
         sys_rst_n)
  // A READ, HOLD or RUN with a filter length above the limit is not refused: RANGE is WRITE's
  `COVER(
      cover_cfg_non_write_over_range,
      cfg_done && cfg_kind_q inside {REQ_READ, REQ_HOLD, REQ_RUN} && rsp_q.status == ST_OK && over_range_q,
      sys_clk, sys_rst_n)

  // prog WRITE and READ, held and not held; READ of a corrected and of an uncorrectable word
  logic prog_done;
  assign prog_done = prog_rsp_q;
  `COVER(cover_prog_write_held, prog_done && prog_req_q.op == PROG_WRITE && rsp_q.status == ST_OK,
         sys_clk, sys_rst_n)
  `COVER(cover_prog_write_not_held,
         prog_done && prog_req_q.op == PROG_WRITE && rsp_q.status == ST_NOT_HELD, sys_clk,
         sys_rst_n)
  `COVER(cover_prog_read_held, prog_done && prog_req_q.op == PROG_READ && rsp_q.status == ST_OK,
         sys_clk, sys_rst_n)
  `COVER(cover_prog_read_not_held,
         prog_done && prog_req_q.op == PROG_READ && rsp_q.status == ST_NOT_HELD, sys_clk, sys_rst_n)
  `COVER(
      cover_prog_read_corrected,
      prog_done && prog_req_q.op == PROG_READ && rsp_q.status == ST_OK && rsp_q.ecc == ECC_CORRECTED,
      sys_clk, sys_rst_n)
  `COVER(
      cover_prog_read_uncorrectable,
      prog_done && prog_req_q.op == PROG_READ && rsp_q.status == ST_OK && rsp_q.ecc == ECC_UNCORRECTABLE,
      sys_clk, sys_rst_n)
  `COVER(cover_rsp_mem_error_flag, (cfg_done || prog_done) && rsp_q.mem_error, sys_clk, sys_rst_n)

  // -----------------------------------------------------------------------------------------
  // Loader, from its units' ports: WRITEs staged before one boundary, and what each OK WRITE
  // is checked behind (requests taken earlier whose responses have not left the loader)
  // -----------------------------------------------------------------------------------------
  req_kind_e open_kinds[$];
  int unsigned staged_writes;
  int unsigned coalesced_q;
  logic coalesced_valid_q;
  logic behind_hold_q;
  logic behind_run_q;
  logic behind_read_q;
  logic ok_write_now;
  hold_op_e hold_ops[$];
  int open_requests;
  logic head_hold;
  logic head_run;

  assign ok_write_now = u_loader.u_check.req_valid_i && !u_loader.u_check.req_prog_i &&
      (u_loader.u_check.wait_o == CQ_WAIT_BOUNDARY);

  always @(posedge xtal_clk) begin
    coalesced_valid_q <= 1'b0;
    behind_hold_q     <= 1'b0;
    behind_run_q      <= 1'b0;
    behind_read_q     <= 1'b0;
    if (!xtal_rst_n) begin
      open_kinds.delete();
      hold_ops.delete();
      staged_writes = 0;
      open_requests = 0;
    end else begin
      if (ok_write_now) begin
        foreach (open_kinds[i]) begin
          if (open_kinds[i] == REQ_HOLD) behind_hold_q <= 1'b1;
          if (open_kinds[i] == REQ_RUN) behind_run_q <= 1'b1;
          if (open_kinds[i] == REQ_READ) behind_read_q <= 1'b1;
        end
      end
      if (u_loader.rsp_valid_o && (open_kinds.size() != 0)) void'(open_kinds.pop_front());
      if (u_loader.u_check.req_valid_i) begin
        if (u_loader.u_check.req_prog_i) open_kinds.push_back(REQ_OTHER);
        else if (u_loader.u_check.entry_o.status != ST_OK) open_kinds.push_back(REQ_OTHER);
        else if (u_loader.u_check.cfg_req_i.command == CMD_WRITE) open_kinds.push_back(REQ_WRITE);
        else if (u_loader.u_check.cfg_req_i.command == CMD_READ) open_kinds.push_back(REQ_READ);
        else if (u_loader.u_check.cfg_req_i.command == CMD_HOLD) open_kinds.push_back(REQ_HOLD);
        else open_kinds.push_back(REQ_RUN);
      end
      // A WRITE checked in a boundary clock takes effect at the next boundary
      if (u_loader.u_check.boundary_i) begin
        coalesced_valid_q <= 1'b1;
        coalesced_q       <= staged_writes;
        staged_writes = int'(ok_write_now);
      end else if (ok_write_now) begin
        staged_writes++;
      end
      if (u_loader.u_hold.done_valid_o && (hold_ops.size() != 0)) void'(hold_ops.pop_front());
      if (u_loader.u_hold.push_valid_i) hold_ops.push_back(u_loader.u_hold.push_op_i);
      open_requests = open_requests + int'(u_loader.cfg_ready_o) + int'(u_loader.prog_ready_o) -
          int'(u_loader.rsp_valid_o);
    end
  end

  always_comb begin
    head_hold = (hold_ops.size() != 0) && (hold_ops[0] == HOLD_OP_HOLD);
    head_run  = (hold_ops.size() != 0) && (hold_ops[0] == HOLD_OP_RUN);
  end

  `COVER(cover_writes_coalesced_2, coalesced_valid_q && coalesced_q == 2, xtal_clk, xtal_rst_n)
  `COVER(cover_writes_coalesced_3, coalesced_valid_q && coalesced_q == 3, xtal_clk, xtal_rst_n)
  `COVER(cover_writes_coalesced_4, coalesced_valid_q && coalesced_q == 4, xtal_clk, xtal_rst_n)
  `COVER(cover_write_behind_hold, behind_hold_q, xtal_clk, xtal_rst_n)
  `COVER(cover_write_behind_run, behind_run_q, xtal_clk, xtal_rst_n)
  `COVER(cover_write_behind_read, behind_read_q, xtal_clk, xtal_rst_n)
  `COVER(cover_memory_error_raises_hold,
         u_loader.mem_error_i && !u_loader.hold_req_o && (hold_ops.size() == 0), xtal_clk,
         xtal_rst_n)

  // -----------------------------------------------------------------------------------------
  // port_evt: every kind delivered, the FIFO full, a beat dropped, the overflow bit carried
  // -----------------------------------------------------------------------------------------
  evt_beat_t evt;
  logic evt_take;
  assign evt      = evt_beat_t'(u_evt_fifo.rd_data_o);
  assign evt_take = u_evt_fifo.rd_valid_o && u_evt_fifo.rd_ready_i;

  `COVER(cover_evt_outl, evt_take && evt.kind == EVT_OUTL, sys_clk, sys_rst_n)
  `COVER(cover_evt_illegal_opcode, evt_take && evt.kind == EVT_ILLEGAL_OPCODE, sys_clk, sys_rst_n)
  `COVER(cover_evt_conv_overrun, evt_take && evt.kind == EVT_CONV_OVERRUN, sys_clk, sys_rst_n)
  `COVER(cover_evt_mem_corrected, evt_take && evt.kind == EVT_MEM_CORRECTED, sys_clk, sys_rst_n)
  `COVER(cover_evt_mem_uncorrectable, evt_take && evt.kind == EVT_MEM_UNCORRECTABLE, sys_clk,
         sys_rst_n)
  `COVER(cover_evt_overflow_carried, evt_take && evt.overflow, sys_clk, sys_rst_n)
  // Full: ready low right after a write (never the clock after the RESET release)
  `COVER(cover_evt_fifo_full, $past(u_evt_fifo.wr_valid_i && u_evt_fifo.wr_ready_o)
         && !u_evt_fifo.wr_ready_o, xtal_clk, xtal_rst_n)
  `COVER(cover_evt_dropped, u_evt_arbiter.fifo_valid_o && !u_evt_arbiter.fifo_ready_i, xtal_clk,
         xtal_rst_n)

  // -----------------------------------------------------------------------------------------
  // port_in: FIFO empty at a boundary, FIFO full, beats faster than boundaries
  // -----------------------------------------------------------------------------------------
  int unsigned port_in_accepted;
  int unsigned port_in_accepted_at_boundary;
  logic port_in_two_in_cycle_q;
  logic port_in_applied_q;

  always @(posedge sys_clk) begin
    if (!sys_rst_n) port_in_accepted = 0;
    else if (u_port_in_fifo.wr_valid_i && u_port_in_fifo.wr_ready_o) port_in_accepted++;
  end

  always @(posedge xtal_clk) begin
    port_in_two_in_cycle_q <= 1'b0;
    if (!xtal_rst_n) begin
      port_in_accepted_at_boundary = port_in_accepted;
      port_in_applied_q <= 1'b0;
    end else if (u_port_in_apply.boundary_i) begin
      port_in_two_in_cycle_q <= port_in_accepted >= port_in_accepted_at_boundary + 2;
      port_in_accepted_at_boundary = port_in_accepted;
      port_in_applied_q <= u_port_in_apply.in_valid_i;
    end
  end

  `COVER(cover_port_in_empty_at_boundary,
         u_port_in_apply.boundary_i && !u_port_in_apply.in_valid_i, xtal_clk, xtal_rst_n)
  `COVER(cover_port_in_fifo_full, $past(u_port_in_fifo.wr_valid_i && u_port_in_fifo.wr_ready_o)
         && u_port_in_fifo.wr_valid_i && !u_port_in_fifo.wr_ready_o, sys_clk, sys_rst_n)
  `COVER(cover_port_in_two_beats_in_one_cycle, port_in_two_in_cycle_q, xtal_clk, xtal_rst_n)
  `COVER(cover_port_in_applied_back_to_back,
         u_port_in_apply.boundary_i && u_port_in_apply.in_valid_i && port_in_applied_q, xtal_clk,
         xtal_rst_n)

  // -----------------------------------------------------------------------------------------
  // Converter: every CRR value taken (a change that is not the hold's clear), RAD before the
  // first conversion after SEL AN (its C2 within the SEL AN's cycle plus four)
  // -----------------------------------------------------------------------------------------
  logic [DATA_W-1:0] crr_q;
  logic clear_q;
  logic crr_taken;
  int unsigned boundaries_since_sel;
  logic sel_seen;
  logic conv_busy_q;
  logic overrun_seen_q;

  always @(posedge xtal_clk) begin
    if (!xtal_rst_n) begin
      crr_q   <= '0;
      clear_q <= 1'b1;
      sel_seen = 1'b0;
      boundaries_since_sel = 0;
      conv_busy_q <= 1'b0;
      overrun_seen_q <= 1'b0;
    end else begin
      crr_q   <= u_conv_ctrl.crr_o;
      clear_q <= u_conv_ctrl.clear_i;
      if (u_conv_ctrl.clear_i) sel_seen = 1'b0;
      if (u_core.sel_valid_o) begin
        sel_seen = 1'b1;
        boundaries_since_sel = 0;
      end else if (u_core.boundary_i && sel_seen) begin
        boundaries_since_sel++;
      end
      if (u_conv_ctrl.clear_i) overrun_seen_q <= 1'b0;
      else if (u_conv_ctrl.ovr_valid_o) overrun_seen_q <= 1'b1;
      else if (crr_taken) overrun_seen_q <= 1'b0;
      if (u_conv_ctrl.start_valid_o) conv_busy_q <= 1'b1;
      else if (u_conv_ctrl.result_valid_i || u_conv_ctrl.clear_i) conv_busy_q <= 1'b0;
    end
  end

  assign crr_taken = (u_conv_ctrl.crr_o != crr_q) && !clear_q;

  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 0, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 1, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 2, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 3, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 4, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 5, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 6, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 7, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 8, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, 9, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, a, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, b, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, c, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, d, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, e, xtal_clk, xtal_rst_n)
  `BEDROCK_COVER_OP_ROW(cover_crr, crr_taken, u_conv_ctrl.crr_o, f, xtal_clk, xtal_rst_n)

  // CRR takes a result again after overruns: conv_clk is back within the bound
  `COVER(cover_overrun_recovered, crr_taken && overrun_seen_q, xtal_clk, xtal_rst_n)
  `COVER(
      cover_rad_before_first_conversion,
      top_start && (u_core_cover.start_op == OPCODE_RAD) && sel_seen && (boundaries_since_sel >= 1) && (boundaries_since_sel < WINDOW_CYCLES),
      xtal_clk, xtal_rst_n)

  // -----------------------------------------------------------------------------------------
  // RESET in each state. The state is taken in the middle of every xtal_clk period, so a
  // RESET edge finds the state of the clock it arrives in (or of the half period before)
  // -----------------------------------------------------------------------------------------
  bit snap_valid = 1'b0;
  logic snap_loader_idle;
  logic snap_loader_take;
  logic snap_loader_staged;
  logic snap_loader_hold_wait;
  logic snap_loader_run_wait;
  logic snap_loader_prog_write;
  logic snap_loader_prog_read;
  logic snap_loader_responses;
  logic snap_held;
  logic snap_c1;
  logic snap_c2;
  logic snap_e1;
  logic snap_e2;
  logic snap_conversion;
  logic snap_expander;
  logic snap_scrub;
  logic snap_commit;
  logic [PM_WORD_W-1:0] fetch_word;

  assign fetch_word = u_progmem.u_macro.mem_q[u_core.pm_addr_o][PM_WORD_W-1:0];

  // Before the first RESET the state is the random initial one and means nothing
  bit powered = 1'b0;
  always @(posedge reset) powered = 1'b1;

  always @(negedge xtal_clk) begin
    snap_valid <= powered && xtal_rst_n && !reset;
    snap_loader_take <= u_loader.u_check.req_valid_i;
    snap_loader_staged <= staged_writes != 0;
    snap_loader_hold_wait <= head_hold;
    snap_loader_run_wait <= head_run;
    snap_loader_prog_write <= u_loader.pm_we_o;
    snap_loader_prog_read <= u_loader.u_mem.busy_o && !u_loader.pm_we_o;
    snap_loader_responses <= open_requests != 0;
    snap_loader_idle <= (open_requests == 0) && (staged_writes == 0) && (hold_ops.size() == 0) &&
        !u_loader.u_mem.busy_o && !u_loader.u_check.req_valid_i;
    snap_held <= u_core_cover.cycle_held;
    snap_c1 <= u_core_cover.cycle_c1;
    snap_c2 <= u_core_cover.cycle_c2;
    snap_e1 <= u_core_cover.cycle_e1;
    snap_e2 <= u_core_cover.cycle_e2;
    snap_conversion <= conv_busy_q;
    snap_expander <= !u_core.prog_o && !u_core.held_o;
    snap_scrub <= !u_core.held_o && (u_core.state_i >= S_SCRUB_FIRST) &&
        (u_core.state_i <= S_SCRUB) && ^fetch_word;
    snap_commit <= (staged_writes != 0) &&
        ((u_core.state_i >= S_COMMIT_EARLY) || (u_core.state_i == S_FIRST));
  end

  `COVER(cover_reset_loader_idle, snap_valid && snap_loader_idle, reset, 1'b1)
  `COVER(cover_reset_loader_take, snap_valid && snap_loader_take, reset, 1'b1)
  `COVER(cover_reset_loader_staged_write, snap_valid && snap_loader_staged, reset, 1'b1)
  `COVER(cover_reset_loader_hold_wait, snap_valid && snap_loader_hold_wait, reset, 1'b1)
  `COVER(cover_reset_loader_run_wait, snap_valid && snap_loader_run_wait, reset, 1'b1)
  `COVER(cover_reset_loader_prog_write, snap_valid && snap_loader_prog_write, reset, 1'b1)
  `COVER(cover_reset_loader_prog_read, snap_valid && snap_loader_prog_read, reset, 1'b1)
  `COVER(cover_reset_loader_responses_queued, snap_valid && snap_loader_responses, reset, 1'b1)
  `COVER(cover_reset_in_c1, snap_valid && snap_c1, reset, 1'b1)
  `COVER(cover_reset_in_c2, snap_valid && snap_c2, reset, 1'b1)
  `COVER(cover_reset_in_e1, snap_valid && snap_e1, reset, 1'b1)
  `COVER(cover_reset_in_e2, snap_valid && snap_e2, reset, 1'b1)
  `COVER(cover_reset_while_held, snap_valid && snap_held, reset, 1'b1)
  `COVER(cover_reset_mid_conversion, snap_valid && snap_conversion, reset, 1'b1)
  `COVER(cover_reset_mid_expander, snap_valid && snap_expander, reset, 1'b1)
  `COVER(cover_reset_during_scrub, snap_valid && snap_scrub, reset, 1'b1)
  `COVER(cover_reset_at_cfg_commit, snap_valid && snap_commit, reset, 1'b1)
endmodule

// Every top-level test that builds tb/common/env.f gets these points
bind bedrock_mcu bedrock_tb_cover #(.T1_FILT_MAX(T1_FILT_MAX)) u_tb_cover ();
