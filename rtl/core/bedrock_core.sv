// 8022-compatible CPU core: a multi-cycle machine that runs each instruction through fixed
// xtal_clk states of its 30-state machine cycles, with the decoder, ALU, data RAM, timer,
// interrupt controller, T0/T1 conditioning, port unit and the SECDED check of every program
// word fetched, around one accumulator datapath.
`include "bedrock_assert.svh"
module bedrock_core
  import bedrock_pkg::*;
#(
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned T1_FILT_MAX = 15
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  mc_state_t                 state_i,
    input  logic                      boundary_i,
    input  logic                      hold_req_i,
    output logic                      held_o,
    output logic                      pm_en_o,
    output logic                      pm_we_o,
    output logic      [     PC_W-1:0] pm_addr_o,
    output logic      [PM_WORD_W-1:0] pm_wdata_o,
    input  logic      [PM_WORD_W-1:0] pm_rdata_i,
    output logic                      mem_error_o,
    input  logic      [   DATA_W-1:0] t1_filt_i,
    input  logic      [   DATA_W-1:0] p0_in_i,
    input  logic      [   DATA_W-1:0] p1_in_i,
    input  logic      [   DATA_W-1:0] p2_in_i,
    input  logic                      t0_i,
    input  logic                      t1_i,
    input  logic      [          3:0] exp_data_i,
    output logic      [   DATA_W-1:0] p0_o,
    output logic      [   DATA_W-1:0] p0_oe_o,
    output logic      [   DATA_W-1:0] p1_o,
    output logic      [   DATA_W-1:0] p1_oe_o,
    output logic      [   DATA_W-1:0] p2_o,
    output logic      [   DATA_W-1:0] p2_oe_o,
    output logic                      prog_o,
    output logic                      sel_valid_o,
    output logic                      sel_channel_o,
    input  logic      [   DATA_W-1:0] crr_i,
    output logic                      evt_valid_o,
    output evt_t                      evt_o
);


  `ELAB_ASSERT(gen_chk_sync_stages, (SYNC_STAGES >= 2) && (SYNC_STAGES <= 4),
               "SYNC_STAGES must be 2..4")
  `ELAB_ASSERT(gen_chk_t1_filt_max, T1_FILT_MAX <= 255, "T1_FILT_MAX must be 0..255")

  // -----------------------------------------------------------------------------------------
  // Datapath state table. "Sn" is the xtal_clk in which state_i = n; the action is registered
  // on the edge that ends Sn. "exec" is the instruction's last cycle (C1 of a one-cycle
  // instruction, else C2); entry cycles are E1 and E2. A machine cycle "reads" when it fetches
  // a program word: C1 always, C2 for a second byte or a JMPP/MOVP table byte.
  //
  //  state  cycle     action
  //  S0     C1        pm_en/pm_addr <= PC (the memory's port register takes it at S1)
  //  S0     C2        pm_en/pm_addr <= PC (2-byte) or {PC[10:8], A} (JMPP, MOVP)
  //  S2     reads     the memory reads the word; C1: opcode address kept
  //  S3     reads     SECDED: IR (C1) or IMM and its page (C2), ECC status, corrected word
  //                   <= decode of pm_rdata, the memory's output in S3 (status clean in a
  //                   cycle that does not read)
  //  S3     C1, C2    PC <= PC + 1 (C1, and C2 of a 2-byte instruction)
  //  S4     C1        DEC <= decode(IR)
  //  S5     exec      RAM read: R0/R1 (@Ri), Rr, or stack low byte at SP-1 (RET, RETI)
  //  S6     exec      RD1 <= RAM data
  //  S7     exec      RAM read: RD1[5:0] (@Ri), Rr, or stack high byte; OPADDR <= address
  //  S8     exec      OPND <= RAM data
  //  S8     reads     corrected word: pm_en, pm_we <= 1 (port register at S9, the
  //                   memory stores it at S10)
  //  S9     exec      ALU: RES, RES_C, RES_AC <= alu(A or OPND, OPND or IMM, C, AC)
  //  S10    exec      DJNZ: JUMP <= RES != 0
  //  S10    reads     corrected word written back at the fetch address; MEM_CORRECTED or
  //                   MEM_UNCORRECTABLE {address} raised, mem_error with the latter
  //  S14    C1        expander: P23:P20 <= {code, port}
  //  S18    C2        expander read: exp_data_i sampled (MOVD A,Pp)
  //  S19    C1        expander: PROG low
  //  S20    any       T0, T1 sampled; timer tick; C2 of an expander instruction: PROG high
  //  S23    C1        JCC: JUMP <= condition (S20 samples of C1, TF, A, C); JTF clears TF
  //  S23    exec, E2  CALL and entry: RAM[8+2*SP] <= PC[7:0] (in the array at S25)
  //  S24    exec, E2  commit: A, C, AC, PC, SP, one RAM write (CALL and entry: high byte; in
  //                   the array at S26, through the RESET-safe write stage),
  //                   OUTL latch and pads (a latch bit from 0 to 1 starts its strong
  //                   pull-up), event, SEL AN, timer and interrupt commands
  //  S27    exec      interrupt decision; hold request sampled (also in E2)
  //  S27    reads     an uncorrectable fetch takes the hold, over any entry
  //  S28    any       held_o <= held state of the next cycle
  //  S29    any       next cycle: held, C1, C2, E1 or E2; entry vector kept
  //  S29    C1        expander: P23:P20 <= A[3:0] or released
  //  S29    C2        expander: P23:P20 <= P2 latch, strong pull-up on the bits that were
  //                   driven low
  //
  // After an uncorrectable fetch (from S4 of that cycle) nothing of the instruction takes
  // effect: every step from S4 on that changes architectural state, a pin or an event is
  // blocked, and the core is held from the next boundary.
  // -----------------------------------------------------------------------------------------
  // A read request leaves the core at S0, the memory's port register takes it at S1 and the
  // memory reads at S2; a write-back request leaves at S8 and is stored at S10
  localparam mc_state_t S_FETCH_ISSUE = 5'd0;
  localparam mc_state_t S_FETCH_STAGE = 5'd1;
  localparam mc_state_t S_FETCH_READ = 5'd2;
  localparam mc_state_t S_FETCH_ADVANCE = S_ECC_CHECK;
  localparam mc_state_t S_DECODE = 5'd4;
  localparam mc_state_t S_PTR_READ = 5'd5;
  localparam mc_state_t S_PTR_CAPTURE = 5'd6;
  localparam mc_state_t S_OPND_READ = 5'd7;
  localparam mc_state_t S_OPND_CAPTURE = 5'd8;
  localparam mc_state_t S_ALU_STEP = 5'd9;
  localparam mc_state_t S_SCRUB_ISSUE = S_SCRUB - 5'd2;
  localparam mc_state_t S_SCRUB_STAGE = S_SCRUB - 5'd1;
  localparam mc_state_t S_ZERO_TEST = 5'd10;
  localparam mc_state_t S_COND_TEST = 5'd23;
  localparam mc_state_t S_STACK_LOW = 5'd23;
  localparam mc_state_t S_HELD_UPDATE = 5'd28;

  localparam logic [1:0] BYTES_2 = 2'd2;
  localparam logic [1:0] CYCLES_1 = 2'd1;
  localparam logic [1:0] CYCLES_2 = 2'd2;
  localparam logic [RAM_ADDR_W-1:0] STACK_LOW_BASE = RAM_ADDR_W'(STACK_BASE);
  localparam logic [RAM_ADDR_W-1:0] STACK_HIGH_BASE = RAM_ADDR_W'(STACK_BASE + 1);

  typedef enum logic [2:0] {
    MC_HELD     = 3'd0,
    MC_INSTR_C1 = 3'd1,
    MC_INSTR_C2 = 3'd2,
    MC_ENTRY_E1 = 3'd3,
    MC_ENTRY_E2 = 3'd4
  } mcycle_e;

  // -----------------------------------------------------------------------------------------
  // Registers, in groups with one reset value each; the memory port's address and write data
  // have none (see their flops). The core hold clears every group but the sequencer's (which
  // is the hold) through the next-state logic.
  // -----------------------------------------------------------------------------------------
  // Machine-cycle sequencer and hold
  typedef struct packed {
    mcycle_e cycle;
    logic    held;
    logic    hold_take;
  } seq_regs_t;

  // Program memory port enables, the word read, its check, and the instruction it holds
  typedef struct packed {
    logic              pm_en;
    logic              pm_we;
    ecc_status_e       ecc;          // check of this machine cycle's read (S3)
    logic [DATA_W-1:0] opcode;
    logic [PC_W-1:0]   opcode_addr;
    logic [DATA_W-1:0] imm;
    logic [2:0]        imm_page;
    decode_t           dec;
  } fetch_regs_t;

  // Program memory port address and write data: datapath without reset (see their flops)
  typedef struct packed {
    logic [PC_W-1:0]      pm_addr;
    logic [PM_WORD_W-1:0] fixed;    // corrected word: the write-back data (S3)
  } pm_regs_t;

  // Firmware-visible CPU registers and the vector of an entry in progress
  typedef struct packed {
    logic [PC_W-1:0]   pc;
    logic [SP_W-1:0]   sp;
    logic [DATA_W-1:0] acc;
    logic              carry;
    logic              aux_carry;
    logic [PC_W-1:0]   entry_vector;
  } arch_regs_t;

  // Operand reads, ALU result, jump condition and the S20 samples
  typedef struct packed {
    logic [DATA_W-1:0]     rd1;
    logic [DATA_W-1:0]     opnd;
    logic [RAM_ADDR_W-1:0] opaddr;
    logic [DATA_W-1:0]     res;
    logic                  res_carry;
    logic                  res_aux_carry;
    logic                  jump;
    logic                  t0_level;
    logic                  t1_level;
  } exec_regs_t;

  // One-clock outputs: event, memory error, converter select
  typedef struct packed {
    logic evt_valid;
    evt_t evt;
    logic mem_error;
    logic sel_valid;
    logic sel_channel;
  } out_regs_t;

  // After reset the core is held until a RUN
  localparam seq_regs_t SEQ_RESET = '{cycle: MC_HELD, held: 1'b1, hold_take: 1'b0};
  localparam fetch_regs_t FETCH_RESET = '{
      pm_en: 1'b0,
      pm_we: 1'b0,
      ecc: ECC_CLEAN,
      opcode: '0,
      opcode_addr: '0,
      imm: '0,
      imm_page: '0,
      dec: '0
  };
  // No reset value: this is the core hold's value only
  localparam pm_regs_t PM_CLEAR = '{pm_addr: '0, fixed: '0};
  localparam arch_regs_t ARCH_RESET = '{
      pc: VECTOR_RESET,
      sp: '0,
      acc: '0,
      carry: 1'b0,
      aux_carry: 1'b0,
      entry_vector: VECTOR_RESET
  };
  // T0 and T1 samples rest at the synchronizers' reset level
  localparam exec_regs_t EXEC_RESET = '{
      rd1: '0,
      opnd: '0,
      opaddr: '0,
      res: '0,
      res_carry: 1'b0,
      res_aux_carry: 1'b0,
      jump: 1'b0,
      t0_level: 1'b1,
      t1_level: 1'b1
  };
  localparam out_regs_t OUT_RESET = '{
      evt_valid: 1'b0,
      evt: '0,
      mem_error: 1'b0,
      sel_valid: 1'b0,
      sel_channel: 1'b0
  };

  seq_regs_t   seq_q;
  seq_regs_t   seq_d;
  fetch_regs_t fetch_q;
  fetch_regs_t fetch_next;
  fetch_regs_t fetch_d;
  pm_regs_t    pm_q;
  pm_regs_t    pm_next;
  pm_regs_t    pm_d;
  arch_regs_t  arch_q;
  arch_regs_t  arch_next;
  arch_regs_t  arch_d;
  exec_regs_t  exec_q;
  exec_regs_t  exec_next;
  exec_regs_t  exec_d;
  out_regs_t   out_q;
  out_regs_t   out_next;
  out_regs_t   out_d;

  // -----------------------------------------------------------------------------------------
  // Cycle and step qualifiers
  // -----------------------------------------------------------------------------------------
  // The hold clears firmware-visible state on every edge from the boundary that starts a
  // held cycle until the boundary that ends the last one.
  logic        core_clear;
  logic        running;
  logic        in_c1;
  logic        in_c2;
  logic        in_e2;
  logic        exec_cycle;
  logic        last_cycle;
  logic        second_read;
  logic        read_cycle;
  logic        table_read;
  logic        two_bytes;
  logic        is_expander;
  logic        stack_push;
  logic        fetch_fault;
  logic        commit;
  logic        cond_true;

  // The core tells an illegal opcode by its class; the decoder's illegal flag is not read
  /* verilator lint_off UNUSEDSIGNAL */
  decode_t     dec;
  /* verilator lint_on UNUSEDSIGNAL */
  decode_t     dec_table;
  op_class_e   op;

  assign dec = fetch_q.dec;
  assign op = dec.op;
  assign core_clear = seq_q.held;
  assign running = (seq_q.cycle != MC_HELD);
  assign in_c1 = (seq_q.cycle == MC_INSTR_C1);
  assign in_c2 = (seq_q.cycle == MC_INSTR_C2);
  assign in_e2 = (seq_q.cycle == MC_ENTRY_E2);
  // dec holds the current instruction from S5 of C1 on; these are used only from there
  assign exec_cycle = (in_c1 && (dec.cycles == CYCLES_1)) || in_c2;
  assign last_cycle = exec_cycle || in_e2;
  assign two_bytes = (dec.bytes == BYTES_2);
  assign table_read = (op == OP_JMPP) || (op == OP_MOVP);
  assign second_read = two_bytes || table_read;
  // C1 always reads its opcode; in C2 dec is the instruction's own from S0 on
  assign read_cycle = in_c1 || (in_c2 && second_read);
  assign is_expander = (op == OP_MOVD_A_P) || (op == OP_MOVD_P_A) || (op == OP_ANLD) ||
      (op == OP_ORLD);
  // The status is this cycle's from S4 on; a fault is never followed by a running cycle, so
  // in S0..S3 it is the previous cycle's, which was clean
  assign fetch_fault = (fetch_q.ecc == ECC_UNCORRECTABLE);
  assign stack_push = in_e2 || (in_c2 && (op == OP_CALL) && !fetch_fault);
  assign commit = (state_i == S_OUT) && exec_cycle && !fetch_fault;

  // -----------------------------------------------------------------------------------------
  // Units
  // -----------------------------------------------------------------------------------------
  logic t0_sync;
  logic t1_sync;
  logic t1_filtered;
  logic t1_fall;

  bedrock_sync_bit #(
      .SYNC_STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_t0_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (t0_i),
      .q_o   (t0_sync)
  );

  bedrock_sync_bit #(
      .SYNC_STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b1)
  ) u_t1_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (t1_i),
      .q_o   (t1_sync)
  );

  bedrock_t1_filter #(
      .T1_FILT_MAX(T1_FILT_MAX)
  ) u_t1_filter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .t1_sync_i(t1_sync),
      .length_i (t1_filt_i),
      .t1_o     (t1_filtered),
      .fall_o   (t1_fall)
  );

  logic        [   DATA_W-1:0] ecc_data;
  logic        [PM_WORD_W-1:0] ecc_word;
  ecc_status_e                 ecc_status;

  bedrock_ecc_dec u_ecc_dec (
      .word_i  (pm_rdata_i),
      .data_o  (ecc_data),
      .word_o  (ecc_word),
      .status_o(ecc_status)
  );

  bedrock_decoder u_decoder (
      .opcode_i(fetch_q.opcode),
      .dec_o   (dec_table)
  );

  alu_op_e              alu_op;
  logic    [DATA_W-1:0] alu_a;
  logic    [DATA_W-1:0] alu_b;
  logic    [DATA_W-1:0] alu_result;
  logic                 alu_carry;
  logic                 alu_aux_carry;

  always_comb begin
    unique case (op)
      OP_INC_REG: alu_op = ALU_INC;
      OP_DJNZ:    alu_op = ALU_DEC;
      default:    alu_op = dec.alu;
    endcase
    alu_a = ((op == OP_INC_REG) || (op == OP_DJNZ)) ? exec_q.opnd : arch_q.acc;
    alu_b = (dec.src == SRC_IMM) ? fetch_q.imm : exec_q.opnd;
  end

  bedrock_alu u_alu (
      .op_i    (alu_op),
      .a_i     (alu_a),
      .b_i     (alu_b),
      .c_i     (arch_q.carry),
      .ac_i    (arch_q.aux_carry),
      .result_o(alu_result),
      .c_o     (alu_carry),
      .ac_o    (alu_aux_carry)
  );

  logic                  ram_we;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [    DATA_W-1:0] ram_wdata;
  logic                  ram_array_we;
  logic [RAM_ADDR_W-1:0] ram_array_waddr;
  logic [    DATA_W-1:0] ram_array_wdata;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [    DATA_W-1:0] ram_rdata;

  // The write decoded at S23/S24 reaches the array two edges later (S25/S26), from registers
  // that RESET's asynchronous edge does not move; the next operand read is at S5
  bedrock_ram_write_stage #(
      .ADDR_W(RAM_ADDR_W),
      .DATA_W(DATA_W)
  ) u_ram_write_stage (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (ram_we),
      .waddr_i(ram_waddr),
      .wdata_i(ram_wdata),
      .we_o   (ram_array_we),
      .waddr_o(ram_array_waddr),
      .wdata_o(ram_array_wdata)
  );

  bedrock_dataram u_dataram (
      .clk_i  (clk_i),
      .we_i   (ram_array_we),
      .waddr_i(ram_array_waddr),
      .wdata_i(ram_array_wdata),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  logic [DATA_W-1:0] timer_count;
  logic              timer_flag;
  logic              timer_overflow;
  logic              timer_tick;
  logic              tf_clear;

  assign timer_tick = running && (state_i == S_SAMPLE);
  assign tf_clear = (state_i == S_COND_TEST) && in_c1 && (op == OP_JCC) &&
      (dec.cond == COND_TF) && !fetch_fault;

  bedrock_timer u_timer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (core_clear),
      .tick_i      (timer_tick),
      .t1_fall_i   (t1_fall),
      .strt_t_i    (commit && (op == OP_STRT_T)),
      .strt_cnt_i  (commit && (op == OP_STRT_CNT)),
      .stop_i      (commit && (op == OP_STOP_TCNT)),
      .load_i      (commit && (op == OP_MOV_T_A)),
      .load_value_i(arch_q.acc),
      .tf_clear_i  (tf_clear),
      .count_o     (timer_count),
      .tf_o        (timer_flag),
      .overflow_o  (timer_overflow)
  );

  logic            irq_decide;
  logic            irq_take;
  logic [PC_W-1:0] irq_vector;
  logic            irq_in_service;
  logic            irq_timer_pending;

  // The hold an uncorrectable fetch takes wins over an entry, so that decision is not made
  assign irq_decide = (state_i == S_DECIDE) && exec_cycle && !fetch_fault;

  bedrock_irq_ctrl u_irq_ctrl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (core_clear),
      .decide_i       (irq_decide),
      .t0_low_i       (!exec_q.t0_level),
      .timer_ovf_i    (timer_overflow),
      .en_i_i         (commit && (op == OP_EN_I)),
      .dis_i_i        (commit && (op == OP_DIS_I)),
      .en_tcnti_i     (commit && (op == OP_EN_TCNTI)),
      .dis_tcnti_i    (commit && (op == OP_DIS_TCNTI)),
      .reti_i         (commit && (op == OP_RETI)),
      .take_o         (irq_take),
      .vector_o       (irq_vector),
      .in_service_o   (irq_in_service),
      .timer_pending_o(irq_timer_pending)
  );

  logic [DATA_W-1:0] port_in_value;
  logic [       3:0] exp_read;
  logic [       1:0] exp_code;
  logic              exp_c1;
  logic              exp_c2;
  logic              exp_cmd;
  logic              exp_prog_fall;
  logic              exp_drive;
  logic              exp_sample;
  logic              exp_prog_rise;
  logic              exp_end;

  always_comb begin
    unique case (op)
      OP_MOVD_A_P: exp_code = EXP_READ;
      OP_MOVD_P_A: exp_code = EXP_WRITE;
      OP_ORLD:     exp_code = EXP_OR;
      default:     exp_code = EXP_AND;
    endcase
  end

  // An expander instruction reads only its opcode, so only C1 can carry a fault
  assign exp_c1        = in_c1 && is_expander && !fetch_fault;
  assign exp_c2        = in_c2 && is_expander;
  assign exp_cmd       = exp_c1 && (state_i == S_EXP_CMD);
  assign exp_prog_fall = exp_c1 && (state_i == S_PROG_FALL);
  assign exp_drive     = exp_c1 && (state_i == S_LAST);
  assign exp_sample    = exp_c2 && (state_i == S_EXP_IN) && (op == OP_MOVD_A_P);
  assign exp_prog_rise = exp_c2 && (state_i == S_PROG_RISE);
  assign exp_end       = exp_c2 && (state_i == S_LAST);

  bedrock_port_unit u_port_unit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (core_clear),
      .latch_we_i     (commit && (op == OP_OUTL)),
      .latch_sel_i    (dec.port),
      .latch_value_i  (arch_q.acc),
      .in_sel_i       (dec.port),
      .p0_in_i        (p0_in_i),
      .p1_in_i        (p1_in_i),
      .p2_in_i        (p2_in_i),
      .in_value_o     (port_in_value),
      .exp_cmd_i      (exp_cmd),
      .exp_code_i     (exp_code),
      .exp_port_i     (dec.port),
      .exp_prog_fall_i(exp_prog_fall),
      .exp_drive_i    (exp_drive),
      .exp_write_i    (op != OP_MOVD_A_P),
      .exp_nibble_i   (arch_q.acc[3:0]),
      .exp_sample_i   (exp_sample),
      .exp_data_i     (exp_data_i),
      .exp_read_o     (exp_read),
      .exp_prog_rise_i(exp_prog_rise),
      .exp_end_i      (exp_end),
      .p0_o           (p0_o),
      .p0_oe_o        (p0_oe_o),
      .p1_o           (p1_o),
      .p1_oe_o        (p1_oe_o),
      .p2_o           (p2_o),
      .p2_oe_o        (p2_oe_o),
      .prog_o         (prog_o)
  );

  // -----------------------------------------------------------------------------------------
  // Machine-cycle sequencer and hold
  // -----------------------------------------------------------------------------------------
  // held_o is the held state of the cycle that starts at the next boundary: it is updated
  // at S28, so the timing generator, which samples run_i = !held_o on the boundary edge,
  // shows ALE in exactly the cycles the core runs. The clear follows it one edge later.
  // An uncorrectable fetch takes the hold at S27 of its own cycle, even in C1 of a two-cycle
  // instruction; the core then stays held while the loader keeps the hold request up.
  logic entry_start;

  assign entry_start = boundary_i && !seq_q.held && (in_c1 || in_c2) &&
      !(in_c1 && (dec.cycles == CYCLES_2)) && irq_take;

  always_comb begin
    seq_d = seq_q;
    if ((state_i == S_DECIDE) && running) begin
      seq_d.hold_take = (last_cycle && hold_req_i) || fetch_fault;
    end
    if (state_i == S_HELD_UPDATE) begin
      seq_d.held = running ? seq_q.hold_take : hold_req_i;
    end
    if (boundary_i) begin
      if (seq_q.held) begin
        seq_d.cycle = MC_HELD;
      end else begin
        unique case (seq_q.cycle)
          MC_HELD:     seq_d.cycle = MC_INSTR_C1;
          MC_INSTR_C1, MC_INSTR_C2: begin
            if (in_c1 && (dec.cycles == CYCLES_2)) begin
              seq_d.cycle = MC_INSTR_C2;
            end else if (entry_start) begin
              seq_d.cycle = MC_ENTRY_E1;
            end else begin
              seq_d.cycle = MC_INSTR_C1;
            end
          end
          MC_ENTRY_E1: seq_d.cycle = MC_ENTRY_E2;
          MC_ENTRY_E2: seq_d.cycle = MC_INSTR_C1;
          // Unreachable: the register holds only the five mcycle_e states after reset
          /* verilator coverage_off */
          default:     seq_d.cycle = MC_HELD;
          /* verilator coverage_on */
        endcase
      end
    end
  end

  // -----------------------------------------------------------------------------------------
  // Fetch: opcode in C1, operand or table byte in C2; SECDED check of the memory's output in
  // its own step, then the decode; a corrected word goes back to memory at S10 (the port is
  // otherwise idle there)
  // -----------------------------------------------------------------------------------------
  always_comb begin
    fetch_next       = fetch_q;
    pm_next          = pm_q;
    fetch_next.pm_en = 1'b0;
    fetch_next.pm_we = 1'b0;
    if ((state_i == S_FETCH_ISSUE) && in_c1) begin
      fetch_next.pm_en = 1'b1;
      pm_next.pm_addr  = arch_q.pc;
    end
    if ((state_i == S_FETCH_ISSUE) && in_c2 && second_read) begin
      fetch_next.pm_en = 1'b1;
      pm_next.pm_addr  = table_read ? {arch_q.pc[PC_W-1:DATA_W], arch_q.acc} : arch_q.pc;
    end
    if ((state_i == S_FETCH_READ) && in_c1) begin
      fetch_next.opcode_addr = pm_q.pm_addr;
    end
    if ((state_i == S_ECC_CHECK) && running) begin
      fetch_next.ecc = ECC_CLEAN;
      if (read_cycle) begin
        fetch_next.ecc = ecc_status;
        pm_next.fixed  = ecc_word;
      end
      if (in_c1) begin
        fetch_next.opcode = ecc_data;
      end
      if (in_c2 && second_read) begin
        fetch_next.imm      = ecc_data;
        fetch_next.imm_page = pm_q.pm_addr[PC_W-1:DATA_W];
      end
    end
    if ((state_i == S_DECODE) && in_c1) begin
      fetch_next.dec = dec_table;
    end
    if ((state_i == S_SCRUB_ISSUE) && running && (fetch_q.ecc == ECC_CORRECTED)) begin
      fetch_next.pm_en = 1'b1;
      fetch_next.pm_we = 1'b1;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Data RAM: operand reads in S5..S8 of the exec cycle, writes decoded at S23 and S24
  // -----------------------------------------------------------------------------------------
  logic [SP_W-1:0] sp_pop;
  logic [RAM_ADDR_W-1:0] stack_low_push;
  logic [RAM_ADDR_W-1:0] stack_high_push;
  logic [RAM_ADDR_W-1:0] stack_low_pop;
  logic [RAM_ADDR_W-1:0] stack_high_pop;
  logic [RAM_ADDR_W-1:0] reg_addr;
  logic [RAM_ADDR_W-1:0] ptr_addr;
  logic is_return;

  assign sp_pop          = arch_q.sp - 1'b1;
  assign stack_low_push  = STACK_LOW_BASE + {2'b00, arch_q.sp, 1'b0};
  assign stack_high_push = STACK_HIGH_BASE + {2'b00, arch_q.sp, 1'b0};
  assign stack_low_pop   = STACK_LOW_BASE + {2'b00, sp_pop, 1'b0};
  assign stack_high_pop  = STACK_HIGH_BASE + {2'b00, sp_pop, 1'b0};
  assign reg_addr        = {3'b000, dec.reg_idx};
  assign ptr_addr        = {5'b00000, dec.reg_idx[0]};
  assign is_return       = (op == OP_RET) || (op == OP_RETI);

  always_comb begin
    unique case (dec.cond)
      COND_C:   cond_true = arch_q.carry;
      COND_NC:  cond_true = !arch_q.carry;
      COND_Z:   cond_true = (arch_q.acc == '0);
      COND_NZ:  cond_true = (arch_q.acc != '0);
      COND_T0:  cond_true = exec_q.t0_level;
      COND_NT0: cond_true = !exec_q.t0_level;
      COND_T1:  cond_true = exec_q.t1_level;
      COND_NT1: cond_true = !exec_q.t1_level;
      COND_TF:  cond_true = timer_flag;
      default:  cond_true = 1'b0;
    endcase
  end

  // Operand reads, the ALU step, jump conditions and the S20 samples
  always_comb begin
    exec_next = exec_q;
    ram_raddr = reg_addr;
    if ((state_i == S_PTR_READ) && exec_cycle) begin
      if (is_return) begin
        ram_raddr = stack_low_pop;
      end else if (dec.src == SRC_IND) begin
        ram_raddr = ptr_addr;
      end
    end
    if ((state_i == S_PTR_CAPTURE) && exec_cycle) begin
      exec_next.rd1 = ram_rdata;
    end
    if ((state_i == S_OPND_READ) && exec_cycle) begin
      if (is_return) begin
        ram_raddr = stack_high_pop;
      end else if (dec.src == SRC_IND) begin
        ram_raddr = exec_q.rd1[RAM_ADDR_W-1:0];
      end
      exec_next.opaddr = ram_raddr;
    end
    if ((state_i == S_OPND_CAPTURE) && exec_cycle) begin
      exec_next.opnd = ram_rdata;
    end
    if ((state_i == S_ALU_STEP) && exec_cycle) begin
      exec_next.res           = alu_result;
      exec_next.res_carry     = alu_carry;
      exec_next.res_aux_carry = alu_aux_carry;
    end
    if ((state_i == S_ZERO_TEST) && exec_cycle && (op == OP_DJNZ)) begin
      exec_next.jump = (exec_q.res != '0);
    end
    if ((state_i == S_COND_TEST) && in_c1 && (op == OP_JCC)) begin
      exec_next.jump = cond_true;
    end
    if ((state_i == S_SAMPLE) && running) begin
      exec_next.t0_level = t0_sync;
      exec_next.t1_level = t1_filtered;
    end
  end

  always_comb begin
    ram_we    = 1'b0;
    ram_waddr = exec_q.opaddr;
    ram_wdata = arch_q.acc;
    if ((state_i == S_STACK_LOW) && stack_push) begin
      ram_we    = 1'b1;
      ram_waddr = stack_low_push;
      ram_wdata = arch_q.pc[DATA_W-1:0];
    end
    if ((state_i == S_OUT) && stack_push) begin
      ram_we    = 1'b1;
      ram_waddr = stack_high_push;
      ram_wdata = {5'b00000, arch_q.pc[PC_W-1:DATA_W]};
    end
    if (commit) begin
      unique case (op)
        OP_MOV_TO_REG, OP_XCH: begin
          ram_we    = 1'b1;
          ram_wdata = arch_q.acc;
        end
        OP_MOV_IMM_TO_REG: begin
          ram_we    = 1'b1;
          ram_wdata = fetch_q.imm;
        end
        OP_XCHD: begin
          ram_we    = 1'b1;
          ram_wdata = {exec_q.opnd[7:4], arch_q.acc[3:0]};
        end
        OP_INC_REG, OP_DJNZ: begin
          ram_we    = 1'b1;
          ram_wdata = exec_q.res;
        end
        default: begin
        end
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------
  // Commit at S24 of the last cycle: architectural registers
  // -----------------------------------------------------------------------------------------
  logic jump_target_taken;
  assign jump_target_taken = ((op == OP_JCC) || (op == OP_DJNZ)) && exec_q.jump;

  always_comb begin
    arch_next = arch_q;
    if ((state_i == S_FETCH_ADVANCE) && (in_c1 || (in_c2 && two_bytes))) begin
      arch_next.pc = arch_q.pc + 1'b1;
    end
    if (entry_start) begin
      arch_next.entry_vector = irq_vector;
    end
    if ((state_i == S_OUT) && in_e2) begin
      arch_next.pc = arch_q.entry_vector;
      arch_next.sp = arch_q.sp + 1'b1;
    end
    if (commit) begin
      unique case (op)
        OP_ALU, OP_ACC: begin
          arch_next.acc       = exec_q.res;
          arch_next.carry     = exec_q.res_carry;
          arch_next.aux_carry = exec_q.res_aux_carry;
        end
        OP_MOV_A:    arch_next.acc = exec_q.res;
        OP_XCH:      arch_next.acc = exec_q.opnd;
        OP_XCHD:     arch_next.acc = {arch_q.acc[7:4], exec_q.opnd[3:0]};
        OP_MOVP:     arch_next.acc = fetch_q.imm;
        OP_MOV_A_T:  arch_next.acc = timer_count;
        OP_IN:       arch_next.acc = port_in_value;
        OP_MOVD_A_P: arch_next.acc = {4'b0000, exp_read};
        OP_RAD:      arch_next.acc = crr_i;
        OP_JMP:      arch_next.pc = {fetch_q.opcode[7:5], fetch_q.imm};
        OP_CALL: begin
          arch_next.pc = {fetch_q.opcode[7:5], fetch_q.imm};
          arch_next.sp = arch_q.sp + 1'b1;
        end
        OP_JCC, OP_DJNZ: begin
          if (jump_target_taken) begin
            arch_next.pc = {fetch_q.imm_page, fetch_q.imm};
          end
        end
        OP_JMPP:     arch_next.pc = {arch_q.pc[PC_W-1:DATA_W], fetch_q.imm};
        OP_RET, OP_RETI: begin
          arch_next.pc = {exec_q.opnd[2:0], exec_q.rd1};
          arch_next.sp = sp_pop;
        end
        default: begin
          arch_next.acc = arch_q.acc;
        end
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------
  // Events and converter select: the fetch check's at S10, the instruction's at S24
  // -----------------------------------------------------------------------------------------
  always_comb begin
    out_next           = out_q;
    out_next.evt_valid = 1'b0;
    out_next.mem_error = 1'b0;
    out_next.sel_valid = 1'b0;
    if ((state_i == S_SCRUB) && running) begin
      if (fetch_q.ecc == ECC_CORRECTED) begin
        out_next.evt_valid = 1'b1;
        out_next.evt       = '{kind: EVT_MEM_CORRECTED, index: pm_q.pm_addr, data: '0};
      end else if (fetch_fault) begin
        out_next.evt_valid = 1'b1;
        out_next.evt       = '{kind: EVT_MEM_UNCORRECTABLE, index: pm_q.pm_addr, data: '0};
        out_next.mem_error = 1'b1;
      end
    end
    if (commit) begin
      unique case (op)
        OP_OUTL: begin
          out_next.evt_valid = 1'b1;
          out_next.evt = '{kind: EVT_OUTL, index: EVT_INDEX_W'(dec.port), data: arch_q.acc};
        end
        OP_ILLEGAL: begin
          out_next.evt_valid = 1'b1;
          out_next.evt = '{
              kind: EVT_ILLEGAL_OPCODE,
              index: fetch_q.opcode_addr,
              data: fetch_q.opcode
          };
        end
        OP_SEL_AN: begin
          out_next.sel_valid   = 1'b1;
          out_next.sel_channel = dec.port[0];
        end
        default: begin
          out_next.sel_valid = 1'b0;
        end
      endcase
    end
  end

  // -----------------------------------------------------------------------------------------
  // Flops: the asynchronous reset only; the core hold is part of the next state
  // -----------------------------------------------------------------------------------------
  assign fetch_d = core_clear ? FETCH_RESET : fetch_next;
  assign pm_d    = core_clear ? PM_CLEAR : pm_next;
  assign arch_d  = core_clear ? ARCH_RESET : arch_next;
  assign exec_d  = core_clear ? EXEC_RESET : exec_next;
  assign out_d   = core_clear ? OUT_RESET : out_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_q   <= SEQ_RESET;
      fetch_q <= FETCH_RESET;
      arch_q  <= ARCH_RESET;
      exec_q  <= EXEC_RESET;
      out_q   <= OUT_RESET;
    end else begin
      seq_q   <= seq_d;
      fetch_q <= fetch_d;
      arch_q  <= arch_d;
      exec_q  <= exec_d;
      out_q   <= out_d;
    end
  end

  // The memory port's address and write data have no reset: the memory's port register takes
  // them a clock after pm_en and pm_we, and they must not move on RESET's asynchronous edge
  // there, so that a request it still takes meets the memory with its own address and word.
  // Every clock loads them (the hold clear included); each access loads its address at S0 and
  // the scrub its word at S3 of the same machine cycle, so no reset value is ever read.
  always_ff @(posedge clk_i) begin
    pm_q <= pm_d;
  end

  assign held_o        = seq_q.held;
  assign pm_en_o       = fetch_q.pm_en;
  assign pm_we_o       = fetch_q.pm_we;
  assign pm_addr_o     = pm_q.pm_addr;
  assign pm_wdata_o    = pm_q.fixed;
  assign mem_error_o   = out_q.mem_error;
  assign evt_valid_o   = out_q.evt_valid;
  assign evt_o         = out_q.evt;
  assign sel_valid_o   = out_q.sel_valid;
  assign sel_channel_o = out_q.sel_channel;

  // -----------------------------------------------------------------------------------------
  // Retirement monitor hooks: one pulse in S0 of C1 of every instruction and of every entry
  // -----------------------------------------------------------------------------------------
  logic            instr_start;
  // instr_pc is read only by the testbench's retirement monitor, through the hierarchy
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PC_W-1:0] instr_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  logic            instr_is_entry;

  assign instr_start    = (state_i == S_FIRST) && (in_c1 || (seq_q.cycle == MC_ENTRY_E1));
  assign instr_pc       = arch_q.pc;
  assign instr_is_entry = (seq_q.cycle == MC_ENTRY_E1);

  // -----------------------------------------------------------------------------------------
  // Assertions
  // -----------------------------------------------------------------------------------------
  // Steps of an expander sequence in which PROG is low
  logic exp_prog_low;
  assign exp_prog_low = is_expander && ((in_c1 && !fetch_fault && (state_i > S_PROG_FALL)) ||
                                        (in_c2 && (state_i <= S_PROG_RISE)));

  // disable iff in the assertions reads rst_ni as a level; no flop is clocked from it there
  /* verilator lint_off SYNCASYNCNET */
  `ASSERT(state_in_range, state_i <= S_LAST, clk_i, rst_ni)
  `ASSERT(boundary_is_last_state, boundary_i == (state_i == S_LAST), clk_i, rst_ni)
  `ASSERT(event_at_check_or_commit,
          out_next.evt_valid |-> (state_i == S_SCRUB) || (state_i == S_OUT), clk_i, rst_ni)
  `ASSERT(event_one_clock, evt_valid_o |=> !evt_valid_o, clk_i, rst_ni)
  `ASSERT(sel_only_at_commit, out_next.sel_valid |-> state_i == S_OUT, clk_i, rst_ni)
  `ASSERT(no_memory_access_while_held, pm_en_o |-> running && !held_o, clk_i, rst_ni)
  `ASSERT(
      read_request_in_s1_write_in_s9,
      pm_en_o |-> (state_i == S_FETCH_STAGE && !pm_we_o) || (state_i == S_SCRUB_STAGE && pm_we_o),
      clk_i, rst_ni)
  `ASSERT(write_only_with_enable, pm_we_o |-> pm_en_o, clk_i, rst_ni)
  // The write-back is the corrected word of this cycle's read, at the address it was read from
  `ASSERT(write_back_after_correction,
          pm_we_o |-> running && (fetch_q.ecc == ECC_CORRECTED) && read_cycle, clk_i, rst_ni)
  `ASSERT(correction_written_back,
          state_i == S_SCRUB_STAGE && running && fetch_q.ecc == ECC_CORRECTED |-> pm_we_o, clk_i,
          rst_ni)
  `ASSERT(write_back_at_fetch_address, pm_we_o |-> $stable(pm_addr_o), clk_i, rst_ni)
  // The memory's output is defined only in the clock after its read: the S3 check reads it
  // only then
  `ASSERT(read_word_known_at_check,
          (state_i == S_ECC_CHECK) && running && read_cycle |-> !$isunknown(pm_rdata_i), clk_i,
          rst_ni)
  `ASSERT(status_only_after_a_read,
          fetch_q.ecc != ECC_CLEAN && state_i > S_ECC_CHECK |-> read_cycle, clk_i, rst_ni)
  `ASSERT(status_legal, fetch_q.ecc != ecc_status_e'(2'd3), clk_i, rst_ni)
  `ASSERT(mem_event_with_status,
          out_next.evt_valid && state_i == S_SCRUB |-> fetch_q.ecc != ECC_CLEAN, clk_i, rst_ni)
  `ASSERT(mem_error_with_event,
          mem_error_o == (evt_valid_o && evt_o.kind == EVT_MEM_UNCORRECTABLE), clk_i, rst_ni)
  // Nothing of an instruction takes effect after an uncorrectable fetch: no register, flag,
  // RAM, PC, SP, timer or interrupt command, port latch or pad, expander step, converter
  // select or instruction event, and the core is held from the next boundary
  `ASSERT(
      no_commit_after_fault,
      fetch_fault && running && !core_clear |-> (arch_next == arch_q) && !ram_we && !tf_clear && !irq_decide && !commit && !exp_cmd && !exp_prog_fall && !exp_drive && !out_next.sel_valid && !(out_next.evt_valid && state_i == S_OUT),
      clk_i, rst_ni)
  `ASSERT(fault_takes_hold, state_i == S_DECIDE && running && fetch_fault |=> seq_q.hold_take,
          clk_i, rst_ni)
  `ASSERT(fault_holds_at_boundary, boundary_i && running && fetch_fault |=> seq_q.cycle == MC_HELD,
          clk_i, rst_ni)
  `ASSERT(held_changes_at_s28, $changed(held_o) |-> $past(state_i) == S_HELD_UPDATE, clk_i, rst_ni)
  `ASSERT(cycle_changes_at_boundary, $changed(seq_q.cycle) |-> $past(boundary_i), clk_i, rst_ni)
  `ASSERT(held_cycle_follows_held_o, boundary_i |=> (seq_q.cycle == MC_HELD) == $past(held_o),
          clk_i, rst_ni)
  `ASSERT(
      held_state_is_reset,
      (seq_q.cycle == MC_HELD) |-> (arch_q.pc == VECTOR_RESET) && (arch_q.sp == '0) && (arch_q.acc == '0) && !arch_q.carry && !arch_q.aux_carry && prog_o && (p0_o == '1) && (p1_o == '1) && (p2_o == '1) && (p0_oe_o == '0) && (p1_oe_o == '0) && (p2_oe_o == '0) && !evt_valid_o && !mem_error_o && !sel_valid_o && !pm_we_o && !irq_in_service && !irq_timer_pending && (timer_count == '0),
      clk_i, rst_ni)
  `ASSERT(pc_advances_by_one, $past(state_i) == S_FETCH_ADVANCE && $changed(arch_q.pc)
                              |-> arch_q.pc == $past(arch_q.pc) + 1'b1, clk_i, rst_ni)
  `ASSERT(pc_changes_at_fetch_or_commit, $changed(arch_q.pc) |-> ($past(state_i)
                                         == S_FETCH_ADVANCE) || ($past(state_i) == S_OUT) || $past
                                         (core_clear), clk_i, rst_ni)
  `ASSERT(pc_advances_in_c1,
          state_i == S_FETCH_ADVANCE && in_c1 && !core_clear |=> arch_q.pc == $past(arch_q.pc)
          + 1'b1, clk_i, rst_ni)
  `ASSERT(entry_never_after_c1_of_two,
          boundary_i && in_c1 && dec.cycles == CYCLES_2 && !held_o |=> seq_q.cycle == MC_INSTR_C2,
          clk_i, rst_ni)
  `ASSERT(
      entry_vector_legal,
      seq_q.cycle == MC_ENTRY_E1 |-> (arch_q.entry_vector == VECTOR_T0) || (arch_q.entry_vector == VECTOR_TIMER),
      clk_i, rst_ni)
  `ASSERT(no_event_in_entry, (seq_q.cycle == MC_ENTRY_E1) || in_e2 |-> !out_next.evt_valid, clk_i,
          rst_ni)
  `ASSERT(instr_start_only_running, instr_start |-> running && !held_o, clk_i, rst_ni)
  `ASSERT(entry_start_marked, instr_is_entry |-> seq_q.cycle == MC_ENTRY_E1, clk_i, rst_ni)
  `ASSERT(
      decoded_cycles_legal,
      running && state_i > S_DECODE && (in_c1 || in_c2) |-> (dec.cycles == CYCLES_1) || (dec.cycles == CYCLES_2),
      clk_i, rst_ni)
  // Expander: the command stays on P23:P20 from S14 through S29 of C1 (set up before PROG
  // falls at S19, held after it), and PROG is low from S19 of C1 to S20 of C2
  `ASSERT(
      expander_command_stable,
      exp_c1 && state_i > S_EXP_CMD |-> (p2_o[3:0] == {exp_code, dec.port}) && (p2_oe_o[3:0] == ~{exp_code, dec.port}),
      clk_i, rst_ni)
  `ASSERT(prog_low_in_sequence, running |-> prog_o == !exp_prog_low, clk_i, rst_ni)
  // Stack wrap: a ninth push overwrites the first level, a pop at SP = 0 reads level 8
  `COVER(cover_stack_push_wraps, (state_i == S_OUT) && stack_push && (arch_q.sp == '1), clk_i,
         rst_ni)
  `COVER(cover_stack_pop_wraps, commit && is_return && (arch_q.sp == '0), clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */

`ifndef SYNTHESIS
  // At most one instruction event (OUTL or ILLEGAL_OPCODE) per instruction or entry, counted
  // from each instruction start; the fetch check's events come at most one per machine cycle
  logic [1:0] events_in_instr_q;
  logic       instr_event;
  assign instr_event = evt_valid_o && (evt_o.kind inside {EVT_OUTL, EVT_ILLEGAL_OPCODE});
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_in_instr_q <= '0;
    end else if (instr_start) begin
      events_in_instr_q <= '0;
    end else if (instr_event && (events_in_instr_q != 2'd3)) begin
      events_in_instr_q <= events_in_instr_q + 1'b1;
    end
  end
  /* verilator lint_off SYNCASYNCNET */
  `ASSERT(one_event_per_instruction, events_in_instr_q <= 2'd1, clk_i, rst_ni)
  `ASSERT(mem_event_at_s11, evt_valid_o && !instr_event |-> state_i == S_SCRUB + 5'd1, clk_i,
          rst_ni)
  /* verilator lint_on SYNCASYNCNET */

  // The port's address and scrub word have no reset: whatever reads them (the memory, the
  // opcode address, the operand page, the MEM event) reads a value loaded in the same machine
  // cycle, the address with the read's enable at S0 and the word at S3, never one that RESET
  // or the hold left
  logic pm_addr_loaded_q;
  logic pm_word_loaded_q;
  logic pm_addr_load;
  logic pm_word_load;
  assign pm_addr_load = fetch_d.pm_en && !fetch_d.pm_we;
  assign pm_word_load = (state_i == S_ECC_CHECK) && read_cycle && running && !core_clear;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_addr_loaded_q <= 1'b0;
      pm_word_loaded_q <= 1'b0;
    end else if (boundary_i) begin
      pm_addr_loaded_q <= 1'b0;
      pm_word_loaded_q <= 1'b0;
    end else begin
      pm_addr_loaded_q <= pm_addr_loaded_q || pm_addr_load;
      pm_word_loaded_q <= pm_word_loaded_q || pm_word_load;
    end
  end
  /* verilator lint_off SYNCASYNCNET */
  `ASSERT(port_addr_loaded, pm_en_o |-> pm_addr_loaded_q, clk_i, rst_ni)
  `ASSERT(scrub_word_loaded, pm_we_o |-> pm_word_loaded_q, clk_i, rst_ni)
  `ASSERT(opcode_addr_loaded, (state_i == S_FETCH_READ) && read_cycle |-> pm_addr_loaded_q, clk_i,
          rst_ni)
  `ASSERT(imm_page_loaded, (state_i == S_ECC_CHECK) && in_c2 && second_read |-> pm_addr_loaded_q,
          clk_i, rst_ni)
  `ASSERT(mem_event_addr_loaded, out_next.evt_valid && (state_i == S_SCRUB) |-> pm_addr_loaded_q,
          clk_i, rst_ni)
  // The hold clear loads them as it loads the other groups' reset values
  `ASSERT(hold_clears_port_data, $past(core_clear) |-> pm_q == PM_CLEAR, clk_i, rst_ni)
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
