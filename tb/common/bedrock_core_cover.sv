// Core cover points of the bedrock-mcu test plan: opcodes before an interrupt entry,
// interrupt decisions, timer and counter, PC and page ends, expander commands, pull-ups and the
// fetch check, from the ports of the core and its units, the retirement hooks and the program
// memory model. Instantiated next to u_core and u_progmem, which it reaches by upward names.
`include "bedrock_assert.svh"
`include "common/bedrock_tb_cover_row.svh"
module bedrock_core_cover;
  import bedrock_pkg::*;

  // Machine-cycle kinds as the specification names them
  typedef enum logic [2:0] {
    KIND_HELD,
    KIND_C1,
    KIND_C2,
    KIND_E1,
    KIND_E2
  } cycle_kind_e;

  typedef enum logic [1:0] {
    MODE_STOPPED,
    MODE_TIMER,
    MODE_COUNTER
  } timer_mode_e;

  localparam logic [DATA_W-1:0] OPCODE_RETI = 8'h93;
  localparam logic [DATA_W-1:0] OPCODE_JMPP = 8'hB3;
  localparam logic [DATA_W-1:0] OPCODE_MOVP = 8'hA3;
  localparam logic [DATA_W-1:0] PAGE_LAST = 8'hFF;
  localparam logic [DATA_W-1:0] PAGE_LAST_BUT_ONE = 8'hFE;
  localparam logic [PC_W-1:0] PC_LAST = 11'h7FF;
  localparam mc_state_t S_AFTER_SAMPLE = S_SAMPLE + 5'd1;

  logic clk;
  logic rst_n;
  assign clk   = u_core.clk_i;
  assign rst_n = u_core.rst_ni;

  // -----------------------------------------------------------------------------------------
  // The specification's opcode table: two-byte instructions and the jump classes
  // -----------------------------------------------------------------------------------------
  function automatic bit is_two_byte(logic [DATA_W-1:0] opcode);
    return (opcode inside {8'h03, 8'h13, 8'h23, 8'h43, 8'h53, 8'hD3, 8'hB0, 8'hB1}) ||
        (opcode[7:3] == 5'b10111) || (opcode[4:0] inside {5'h04, 5'h14}) ||
        (opcode[7:3] == 5'b11101) ||
        (opcode inside {8'hF6, 8'hE6, 8'hC6, 8'h96, 8'h36, 8'h26, 8'h56, 8'h46, 8'h16});
  endfunction

  function automatic bit is_cond_jump(logic [DATA_W-1:0] opcode);
    return opcode inside {8'hF6, 8'hE6, 8'hC6, 8'h96, 8'h36, 8'h26, 8'h56, 8'h46, 8'h16};
  endfunction

  function automatic bit is_djnz(logic [DATA_W-1:0] opcode);
    return opcode[7:3] == 5'b11101;
  endfunction

  // SECDED check bits of the specification's code: a word equal to this is stored clean
  function automatic logic [PM_WORD_W-1:0] ecc_encode(logic [DATA_W-1:0] data);
    logic [4:0] check;
    check[0] = data[0] ^ data[1] ^ data[3] ^ data[4] ^ data[6];
    check[1] = data[0] ^ data[2] ^ data[3] ^ data[5] ^ data[6];
    check[2] = data[1] ^ data[2] ^ data[3] ^ data[7];
    check[3] = data[4] ^ data[5] ^ data[6] ^ data[7];
    check[4] = ^{data, check[3:0]};
    return {check, data};
  endfunction

  // -----------------------------------------------------------------------------------------
  // Instruction starts: the opcode is the clean word at instr_pc in the memory model (a damaged
  // word is not counted, so a corrected or refused fetch never marks an opcode as executed)
  // -----------------------------------------------------------------------------------------
  logic [PM_WORD_W-1:0] start_word;
  logic [   DATA_W-1:0] start_op;
  logic                 start_clean;
  logic                 start_instr;
  logic                 start_entry;

  assign start_word  = u_progmem.u_macro.mem_q[u_core.instr_pc][PM_WORD_W-1:0];
  assign start_op    = start_word[DATA_W-1:0];
  assign start_clean = (start_word == ecc_encode(start_op));
  assign start_instr = u_core.instr_start && !u_core.instr_is_entry;
  assign start_entry = u_core.instr_start && u_core.instr_is_entry;

  // The last instruction started: its opcode (valid when clean), address and jump class
  logic last_valid_q;
  logic [DATA_W-1:0] last_op_q;
  logic [PC_W-1:0] last_pc_q;
  logic last_in_service_q;
  logic [PC_W-1:0] next_start_pc;
  logic fell_through;

  assign next_start_pc = u_core.instr_pc;
  assign fell_through  = next_start_pc == last_pc_q + PC_W'(is_two_byte(last_op_q) ? 2 : 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q      <= 1'b0;
      last_op_q         <= '0;
      last_pc_q         <= '0;
      last_in_service_q <= 1'b0;
    end else if (u_core.held_o && (u_core.state_i == S_LAST)) begin
      last_valid_q <= 1'b0;
    end else if (start_entry) begin
      // The handler's first start is no successor of the instruction before the entry
      last_valid_q <= 1'b0;
    end else if (start_instr) begin
      last_valid_q      <= start_clean;
      last_op_q         <= start_op;
      last_pc_q         <= u_core.instr_pc;
      last_in_service_q <= u_core.u_irq_ctrl.in_service_o;
    end
  end

  // Machine-cycle kind, set in S0 from the hold state and the retirement hooks
  cycle_kind_e kind_q;
  cycle_kind_e kind_now;

  always_comb begin
    kind_now = kind_q;
    if (u_core.state_i == S_FIRST) begin
      if (u_core.held_o) kind_now = KIND_HELD;
      else if (start_entry) kind_now = KIND_E1;
      else if (start_instr) kind_now = KIND_C1;
      else if (kind_q == KIND_E1) kind_now = KIND_E2;
      else kind_now = KIND_C2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) kind_q <= KIND_HELD;
    else kind_q <= kind_now;
  end

  // For the top level's RESET points
  logic cycle_held;
  logic cycle_c1;
  logic cycle_c2;
  logic cycle_e1;
  logic cycle_e2;
  assign cycle_held = kind_q == KIND_HELD;
  assign cycle_c1   = kind_q == KIND_C1;
  assign cycle_c2   = kind_q == KIND_C2;
  assign cycle_e1   = kind_q == KIND_E1;
  assign cycle_e2   = kind_q == KIND_E2;

  // -----------------------------------------------------------------------------------------
  // Every opcode as the last instruction before an interrupt entry (all 256 values)
  // -----------------------------------------------------------------------------------------
  logic entry_after_op;
  assign entry_after_op = start_entry && last_valid_q;

  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 0, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 1, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 2, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 3, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 4, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 5, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 6, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 7, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 8, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, 9, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, a, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, b, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, c, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, d, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, e, clk, rst_n)
  `BEDROCK_COVER_OP_ROW(cover_entry_after_op, entry_after_op, last_op_q, f, clk, rst_n)

  // -----------------------------------------------------------------------------------------
  // Interrupt decisions, from the controller's ports; the enables follow its pulses
  // -----------------------------------------------------------------------------------------
  logic t0_enable_q;
  logic timer_enable_q;
  logic t0_request;
  logic timer_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_enable_q    <= 1'b0;
      timer_enable_q <= 1'b0;
    end else if (u_core.u_irq_ctrl.clear_i) begin
      t0_enable_q    <= 1'b0;
      timer_enable_q <= 1'b0;
    end else begin
      if (u_core.u_irq_ctrl.en_i_i) t0_enable_q <= 1'b1;
      else if (u_core.u_irq_ctrl.dis_i_i) t0_enable_q <= 1'b0;
      if (u_core.u_irq_ctrl.en_tcnti_i) timer_enable_q <= 1'b1;
      else if (u_core.u_irq_ctrl.dis_tcnti_i) timer_enable_q <= 1'b0;
    end
  end

  assign t0_request    = u_core.u_irq_ctrl.t0_low_i && t0_enable_q;
  assign timer_request = u_core.u_irq_ctrl.timer_pending_o && timer_enable_q;

  // Per instruction: T0 sampled low and timer overflow seen in each of its cycles
  logic t0_low_c1_q;
  logic t0_low_c2_q;
  logic overflow_c1_q;
  logic overflow_c2_q;
  // Snapshot of the last decision, taken in the clock of decide_i
  logic decided_q;
  logic decided_t0_q;
  logic decided_timer_q;
  logic decided_in_service_q;
  logic decided_two_cycle_q;
  logic decided_t0_low_c1_q;
  logic decided_t0_low_c2_q;
  logic decided_overflow_c1_q;
  logic decided_overflow_c2_q;
  logic decided_reti_q;
  logic t0_enable_at_decide_q;
  logic timer_enable_at_decide_q;
  logic t0_was_enabled_q;
  logic timer_was_enabled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t0_low_c1_q              <= 1'b0;
      t0_low_c2_q              <= 1'b0;
      overflow_c1_q            <= 1'b0;
      overflow_c2_q            <= 1'b0;
      decided_q                <= 1'b0;
      decided_t0_q             <= 1'b0;
      decided_timer_q          <= 1'b0;
      decided_in_service_q     <= 1'b0;
      decided_two_cycle_q      <= 1'b0;
      decided_t0_low_c1_q      <= 1'b0;
      decided_t0_low_c2_q      <= 1'b0;
      decided_overflow_c1_q    <= 1'b0;
      decided_overflow_c2_q    <= 1'b0;
      decided_reti_q           <= 1'b0;
      t0_enable_at_decide_q    <= 1'b0;
      timer_enable_at_decide_q <= 1'b0;
      t0_was_enabled_q         <= 1'b0;
      timer_was_enabled_q      <= 1'b0;
    end else begin
      if (start_instr) begin
        t0_low_c1_q   <= 1'b0;
        t0_low_c2_q   <= 1'b0;
        overflow_c1_q <= 1'b0;
        overflow_c2_q <= 1'b0;
      end else begin
        if ((u_core.state_i == S_AFTER_SAMPLE) && u_core.u_irq_ctrl.t0_low_i) begin
          if (kind_q == KIND_C1) t0_low_c1_q <= 1'b1;
          if (kind_q == KIND_C2) t0_low_c2_q <= 1'b1;
        end
        if (u_core.u_irq_ctrl.timer_ovf_i) begin
          if (kind_q == KIND_C1) overflow_c1_q <= 1'b1;
          if (kind_q == KIND_C2) overflow_c2_q <= 1'b1;
        end
      end
      decided_q <= u_core.u_irq_ctrl.decide_i;
      if (u_core.u_irq_ctrl.decide_i) begin
        decided_t0_q             <= t0_request;
        decided_timer_q          <= timer_request;
        decided_in_service_q     <= u_core.u_irq_ctrl.in_service_o;
        decided_two_cycle_q      <= kind_q == KIND_C2;
        decided_t0_low_c1_q      <= t0_low_c1_q;
        decided_t0_low_c2_q      <= t0_low_c2_q;
        decided_overflow_c1_q    <= overflow_c1_q;
        decided_overflow_c2_q    <= overflow_c2_q;
        decided_reti_q           <= last_valid_q && (last_op_q == OPCODE_RETI) && last_in_service_q;
        t0_was_enabled_q         <= t0_enable_at_decide_q;
        timer_was_enabled_q      <= timer_enable_at_decide_q;
        t0_enable_at_decide_q    <= t0_enable_q;
        timer_enable_at_decide_q <= timer_enable_q;
      end
    end
  end

  logic took_t0;
  logic took_timer;
  logic took_none;
  assign took_t0 = decided_q && u_core.u_irq_ctrl.take_o &&
      (u_core.u_irq_ctrl.vector_o == VECTOR_T0);
  assign took_timer = decided_q && u_core.u_irq_ctrl.take_o &&
      (u_core.u_irq_ctrl.vector_o == VECTOR_TIMER);
  assign took_none = decided_q && !u_core.u_irq_ctrl.take_o;

  `COVER(cover_irq_t0_alone, took_t0 && !decided_timer_q, clk, rst_n)
  `COVER(cover_irq_timer_alone, took_timer && !decided_t0_q, clk, rst_n)
  `COVER(cover_irq_both_at_one_decision, took_t0 && decided_timer_q, clk, rst_n)
  `COVER(cover_irq_timer_request_in_c1, took_timer && decided_two_cycle_q && decided_overflow_c1_q,
         clk, rst_n)
  `COVER(cover_irq_timer_request_in_c2, took_timer && decided_two_cycle_q && decided_overflow_c2_q,
         clk, rst_n)
  `COVER(cover_irq_t0_request_in_c2,
         took_t0 && decided_two_cycle_q && decided_t0_low_c2_q && !decided_t0_low_c1_q, clk, rst_n)
  // T0 low in C1 only: the decision in C2 uses C2's sample, so no entry is made
  `COVER(
      cover_irq_t0_low_in_c1_only,
      took_none && decided_two_cycle_q && decided_t0_low_c1_q && !decided_t0_low_c2_q && t0_enable_at_decide_q && !decided_in_service_q,
      clk, rst_n)
  `COVER(cover_irq_at_reti, (took_t0 || took_timer) && decided_reti_q, clk, rst_n)
  `COVER(cover_irq_request_while_in_service,
         took_none && decided_in_service_q && (decided_t0_q || decided_timer_q), clk, rst_n)
  `COVER(cover_irq_t0_enabled_by_deciding_instr, took_t0 && !t0_was_enabled_q, clk, rst_n)
  `COVER(cover_irq_timer_enabled_by_deciding_instr, took_timer && !timer_was_enabled_q, clk, rst_n)
  // A hold and an entry decided at the same S27: the hold wins (held_o rises at S28 with the
  // entry request raised at that S27, not by an earlier decision whose entry is running)
  logic entry_decided_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) entry_decided_q <= 1'b0;
    else entry_decided_q <= took_t0 || took_timer;
  end
  `COVER(cover_irq_entry_lost_to_hold,
         entry_decided_q && u_core.held_o && (u_core.state_i == S_LAST), clk, rst_n)

  // -----------------------------------------------------------------------------------------
  // Timer and counter, from the timer's ports; the mode follows its commands
  // -----------------------------------------------------------------------------------------
  timer_mode_e mode_q;
  logic [2:0] fall_history_q;  // t1_fall_i in the three clocks before this one
  logic first_tick_pending_q;  // counter mode entered, its first tick not yet come
  logic fall_before_entry_q;  // a fall in S21..S23 of the STRT CNT's cycle
  logic fall_after_entry_q;  // a fall from the STRT CNT's clock to the first tick
  logic fall_since_tick_q;
  logic tf_cleared_c1_q;
  logic overflow_in_cycle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q               <= MODE_STOPPED;
      fall_history_q       <= '0;
      first_tick_pending_q <= 1'b0;
      fall_before_entry_q  <= 1'b0;
      fall_after_entry_q   <= 1'b0;
      fall_since_tick_q    <= 1'b0;
      tf_cleared_c1_q      <= 1'b0;
      overflow_in_cycle_q  <= 1'b0;
    end else begin
      fall_history_q <= {fall_history_q[1:0], u_core.u_timer.t1_fall_i};
      if (u_core.u_timer.clear_i || u_core.u_timer.stop_i) mode_q <= MODE_STOPPED;
      else if (u_core.u_timer.strt_t_i) mode_q <= MODE_TIMER;
      else if (u_core.u_timer.strt_cnt_i) mode_q <= MODE_COUNTER;
      if (u_core.u_timer.strt_cnt_i && (mode_q != MODE_COUNTER)) begin
        first_tick_pending_q <= 1'b1;
        fall_before_entry_q  <= |fall_history_q;
        fall_after_entry_q   <= u_core.u_timer.t1_fall_i;
      end else if (u_core.u_timer.tick_i || u_core.u_timer.clear_i || u_core.u_timer.stop_i ||
                   u_core.u_timer.strt_t_i) begin
        first_tick_pending_q <= 1'b0;
      end else if (u_core.u_timer.t1_fall_i) begin
        fall_after_entry_q <= 1'b1;
      end
      if (u_core.u_timer.tick_i) fall_since_tick_q <= 1'b0;
      else if (u_core.u_timer.t1_fall_i) fall_since_tick_q <= 1'b1;
      if (start_instr) tf_cleared_c1_q <= 1'b0;
      else if (u_core.u_timer.tf_clear_i) tf_cleared_c1_q <= 1'b1;
      if (u_core.state_i == S_FIRST) overflow_in_cycle_q <= 1'b0;
      else if (u_core.u_timer.overflow_o) overflow_in_cycle_q <= 1'b1;
    end
  end

  logic first_tick;
  assign first_tick = u_core.u_timer.tick_i && first_tick_pending_q && (mode_q == MODE_COUNTER);

  `COVER(cover_timer_overflow_timer_mode, u_core.u_timer.overflow_o && (mode_q == MODE_TIMER), clk,
         rst_n)
  `COVER(cover_timer_overflow_counter_mode, u_core.u_timer.overflow_o && (mode_q == MODE_COUNTER),
         clk, rst_n)
  // STRT CNT: a fall in S21..S23 of its cycle is not counted, one from its S24 on is
  `COVER(cover_strt_cnt_fall_before_s24,
         first_tick && fall_before_entry_q && !fall_after_entry_q && !u_core.u_timer.t1_fall_i,
         clk, rst_n)
  `COVER(cover_strt_cnt_fall_after_s24,
         first_tick && (fall_after_entry_q || u_core.u_timer.t1_fall_i), clk, rst_n)
  `COVER(cover_strt_cnt_while_counting,
         u_core.u_timer.strt_cnt_i && (mode_q == MODE_COUNTER) && fall_since_tick_q, clk, rst_n)
  // JTF clears TF at S23 of C1; an overflow at S20 of C2 sets it again
  `COVER(cover_jtf_then_overflow_in_c2,
         u_core.u_timer.overflow_o && (kind_q == KIND_C2) && tf_cleared_c1_q, clk, rst_n)
  // DIS TCNTI clears a pending latch set at the S20 of its own cycle
  `COVER(cover_dis_tcnti_after_overflow, u_core.u_irq_ctrl.dis_tcnti_i && overflow_in_cycle_q, clk,
         rst_n)

  // -----------------------------------------------------------------------------------------
  // PC and page ends
  // -----------------------------------------------------------------------------------------
  logic next_start;
  logic last_taken;
  logic last_at_page_end;
  logic last_before_page_end;
  assign next_start           = u_core.instr_start && last_valid_q;
  assign last_taken           = next_start && !fell_through;
  assign last_at_page_end     = last_pc_q[DATA_W-1:0] == PAGE_LAST;
  assign last_before_page_end = last_pc_q[DATA_W-1:0] == PAGE_LAST_BUT_ONE;

  `COVER(cover_pc_wrap_one_byte, next_start && (last_pc_q == PC_LAST) && !is_two_byte(last_op_q
         ) && fell_through, clk, rst_n)
  `COVER(cover_pc_wrap_second_byte_at_000, next_start && (last_pc_q == PC_LAST) && is_two_byte(
         last_op_q), clk, rst_n)
  // Opcode at a page's last address: the target is in the next page; byte 2 there: same page
  `COVER(cover_jcc_taken_opcode_at_page_end, last_taken && is_cond_jump(last_op_q
         ) && last_at_page_end, clk, rst_n)
  `COVER(cover_jcc_taken_byte2_at_page_end, last_taken && is_cond_jump(last_op_q
         ) && last_before_page_end, clk, rst_n)
  `COVER(cover_djnz_taken_opcode_at_page_end, last_taken && is_djnz(last_op_q) && last_at_page_end,
         clk, rst_n)
  `COVER(cover_djnz_taken_byte2_at_page_end, last_taken && is_djnz(last_op_q
         ) && last_before_page_end, clk, rst_n)
  `COVER(cover_jmpp_at_page_end, next_start && (last_op_q == OPCODE_JMPP) && last_at_page_end, clk,
         rst_n)
  `COVER(cover_movp_at_page_end, next_start && (last_op_q == OPCODE_MOVP) && last_at_page_end, clk,
         rst_n)

  // -----------------------------------------------------------------------------------------
  // Expander: the command {code, port} on P23:P20 as PROG falls, for every code and port
  // -----------------------------------------------------------------------------------------
  logic prog_q;
  logic prog_fall;
  logic [3:0] exp_command;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) prog_q <= 1'b1;
    else prog_q <= u_core.prog_o;
  end

  assign prog_fall   = prog_q && !u_core.prog_o;
  assign exp_command = u_core.p2_o[3:0];

  `COVER(cover_exp_read_p4, prog_fall && (exp_command == 4'b0000), clk, rst_n)
  `COVER(cover_exp_read_p5, prog_fall && (exp_command == 4'b0001), clk, rst_n)
  `COVER(cover_exp_read_p6, prog_fall && (exp_command == 4'b0010), clk, rst_n)
  `COVER(cover_exp_read_p7, prog_fall && (exp_command == 4'b0011), clk, rst_n)
  `COVER(cover_exp_write_p4, prog_fall && (exp_command == 4'b0100), clk, rst_n)
  `COVER(cover_exp_write_p5, prog_fall && (exp_command == 4'b0101), clk, rst_n)
  `COVER(cover_exp_write_p6, prog_fall && (exp_command == 4'b0110), clk, rst_n)
  `COVER(cover_exp_write_p7, prog_fall && (exp_command == 4'b0111), clk, rst_n)
  `COVER(cover_exp_or_p4, prog_fall && (exp_command == 4'b1000), clk, rst_n)
  `COVER(cover_exp_or_p5, prog_fall && (exp_command == 4'b1001), clk, rst_n)
  `COVER(cover_exp_or_p6, prog_fall && (exp_command == 4'b1010), clk, rst_n)
  `COVER(cover_exp_or_p7, prog_fall && (exp_command == 4'b1011), clk, rst_n)
  `COVER(cover_exp_and_p4, prog_fall && (exp_command == 4'b1100), clk, rst_n)
  `COVER(cover_exp_and_p5, prog_fall && (exp_command == 4'b1101), clk, rst_n)
  `COVER(cover_exp_and_p6, prog_fall && (exp_command == 4'b1110), clk, rst_n)
  `COVER(cover_exp_and_p7, prog_fall && (exp_command == 4'b1111), clk, rst_n)

  // -----------------------------------------------------------------------------------------
  // Strong pull-up pulses of P1 and P2 (value 1 with drive enable 1)
  // -----------------------------------------------------------------------------------------
  logic [DATA_W-1:0] p1_strong;
  logic [DATA_W-1:0] p2_strong;
  logic [DATA_W-1:0] p1_strong_q;
  logic [DATA_W-1:0] p2_strong_q;
  assign p1_strong = u_core.p1_o & u_core.p1_oe_o;
  assign p2_strong = u_core.p2_o & u_core.p2_oe_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_strong_q <= '0;
      p2_strong_q <= '0;
    end else begin
      p1_strong_q <= p1_strong;
      p2_strong_q <= p2_strong;
    end
  end

  `COVER(cover_pullup_p1_outl, (p1_strong != '0) && (p1_strong_q == '0), clk, rst_n)
  `COVER(cover_pullup_p2_outl,
         (p2_strong != '0) && (p2_strong_q == '0) && (u_core.state_i == S_OUT + 5'd1), clk, rst_n)
  `COVER(cover_pullup_p2_expander_return,
         (p2_strong[3:0] != '0) && (p2_strong_q == '0) && (u_core.state_i == S_FIRST), clk, rst_n)
  `COVER(
      cover_pullup_cut_by_hold,
      ((p1_strong_q | p2_strong_q) != '0) && u_core.held_o && (u_core.state_i == S_FIRST) && (kind_now == KIND_HELD),
      clk, rst_n)

  // -----------------------------------------------------------------------------------------
  // Fetch check: the corrected bit of every scrub write-back (the stored word against the
  // word written back), and uncorrectable words in each kind of fetch
  // -----------------------------------------------------------------------------------------
  logic [PM_WORD_W-1:0] stored_word;
  logic [PM_WORD_W-1:0] scrub_flip;
  logic scrub;
  assign stored_word = u_progmem.u_macro.mem_q[u_core.pm_addr_o][PM_WORD_W-1:0];
  assign scrub = u_core.pm_en_o && u_core.pm_we_o;
  assign scrub_flip = stored_word ^ u_core.pm_wdata_o;

  `COVER(cover_scrub_in_c1, scrub && (kind_q == KIND_C1), clk, rst_n)
  `COVER(cover_scrub_in_c2, scrub && (kind_q == KIND_C2), clk, rst_n)
  `COVER(cover_scrub_bit_0, scrub && (scrub_flip == 13'h0001), clk, rst_n)
  `COVER(cover_scrub_bit_1, scrub && (scrub_flip == 13'h0002), clk, rst_n)
  `COVER(cover_scrub_bit_2, scrub && (scrub_flip == 13'h0004), clk, rst_n)
  `COVER(cover_scrub_bit_3, scrub && (scrub_flip == 13'h0008), clk, rst_n)
  `COVER(cover_scrub_bit_4, scrub && (scrub_flip == 13'h0010), clk, rst_n)
  `COVER(cover_scrub_bit_5, scrub && (scrub_flip == 13'h0020), clk, rst_n)
  `COVER(cover_scrub_bit_6, scrub && (scrub_flip == 13'h0040), clk, rst_n)
  `COVER(cover_scrub_bit_7, scrub && (scrub_flip == 13'h0080), clk, rst_n)
  `COVER(cover_scrub_bit_8, scrub && (scrub_flip == 13'h0100), clk, rst_n)
  `COVER(cover_scrub_bit_9, scrub && (scrub_flip == 13'h0200), clk, rst_n)
  `COVER(cover_scrub_bit_10, scrub && (scrub_flip == 13'h0400), clk, rst_n)
  `COVER(cover_scrub_bit_11, scrub && (scrub_flip == 13'h0800), clk, rst_n)
  `COVER(cover_scrub_bit_12, scrub && (scrub_flip == 13'h1000), clk, rst_n)
  `COVER(cover_uncorrectable_in_c1, u_core.mem_error_o && (kind_q == KIND_C1), clk, rst_n)
  `COVER(cover_uncorrectable_in_c2, u_core.mem_error_o && (kind_q == KIND_C2), clk, rst_n)
endmodule
