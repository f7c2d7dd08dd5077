// Top-level RESET in operation: pulses of random width mid-instruction, -load, -config, -readback,
// around a WRITE burst's boundary, racing a WRITE's commit, at a prog WRITE or a scrub write-back in
// either stage before the memory, in a data RAM write. Memory and data RAM inputs change only at
// xtal_clk edges; after RESET configuration default, core held, pins released, words and RAM bytes
// old or new whole as predicted, responses a whole prefix before RESET and one per request after.
`include "common/bedrock_tb_paths.svh"
// The program memory macro's instance, whose port the RESET check watches
`ifndef BEDROCK_TB_PROGMEM_MACRO
`define BEDROCK_TB_PROGMEM_MACRO u_dut.u_progmem.u_macro
`endif
// The program memory wrapper, whose port register's request inputs tell the stage a write is in
`ifndef BEDROCK_TB_PROGMEM
`define BEDROCK_TB_PROGMEM u_dut.u_progmem
`endif
// The data RAM's instance, whose inputs and array the RESET check watches
`ifndef BEDROCK_TB_DATARAM
`define BEDROCK_TB_DATARAM u_dut.u_core.u_dataram
`endif
module tb_top_reset;
  import bedrock_pkg::*;
  import bedrock_tb_pkg::*;

  typedef bedrock_tb_loader_model::rsp_expect_t rsp_expect_t;

  localparam int unsigned ROUNDS = 216;  // 24 of each scenario
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned CFG_DEPTH = 4;

  typedef enum int {
    MID_INSTRUCTION,
    MID_LOAD,
    MID_CONFIG,
    COMMIT_RACE,
    MID_READBACK,
    MID_BURST,
    LOAD_WRITE_CUT,
    SCRUB_WRITE_CUT,
    RAM_WRITE_CUT,
    SCENARIOS
  } scenario_e;

  // RESET within this of an xtal_clk edge is near it; just before the memory's port register's
  // edge it races that edge, and a request then may be taken or dropped (section 13)
  localparam int unsigned EDGE_MARGIN_PS = 20;
  localparam int unsigned WRITE_WAIT_CLOCKS = 20_000;  // for the memory write RESET is aimed at
  localparam int unsigned MACRO_W = 39;  // the program memory macro's word, of which 13 are used
  // The words of evt_burst.hex's endless loop (its operand bytes included), which the core
  // fetches again and again
  localparam int unsigned LOOP_FIRST = 'h001;
  localparam int unsigned LOOP_LAST = 'h016;
  // Firmware that writes data RAM in almost every instruction, and its reference-model schedule
  localparam string RAM_LOOP_HEX = "ram_write_loop.hex";
  localparam int unsigned SCHEDULE_CYCLES = 400;  // machine cycles from RUN the schedule covers
  localparam int unsigned CUT_STATE_FIRST = 22;  // RESET aimed at S22..S26 of a writing step
  localparam int unsigned CUT_STATES = 5;
  localparam int unsigned RUN_WAIT_CLOCKS = 2000;  // for the first machine cycle after RUN

  bedrock_tb_env #(
      .SYNC_STAGES(SYNC_STAGES),
      .CFG_DEPTH  (CFG_DEPTH)
  ) env ();

  // The memory port around every RESET; the owner (core or loader) from the reference model's
  // held state, and whether an owner may use the port again from the streams
  logic core_running = 1'b0;
  logic port_claimed = 1'b0;
  top_reset_pm_watch #(
      .NEAR_EDGE_PS(EDGE_MARGIN_PS)
  ) u_pm_watch (
      .clk_i      (env.xtal_clk),
      .reset_i    (env.reset),
      .running_i  (core_running),
      .claimed_i  (port_claimed),
      .req_en_i   (env.`BEDROCK_TB_PROGMEM.en_i),
      .req_we_i   (env.`BEDROCK_TB_PROGMEM.we_i),
      .req_addr_i (env.`BEDROCK_TB_PROGMEM.addr_i),
      .req_wdata_i({{(MACRO_W - PM_WORD_W) {1'b0}}, env.`BEDROCK_TB_PROGMEM.wdata_i}),
      .en_i       (env.`BEDROCK_TB_PROGMEM_MACRO.ce_in),
      .we_i       (env.`BEDROCK_TB_PROGMEM_MACRO.we_in),
      .addr_i     (env.`BEDROCK_TB_PROGMEM_MACRO.addr_in),
      .wdata_i    (env.`BEDROCK_TB_PROGMEM_MACRO.wd_in)
  );

  // An owner may use the memory port again once a prog beat (the loader) or a cfg RUN (the
  // core) has been accepted after the last RESET rise; none is accepted while RESET is high
  longint unsigned prog_at_rise = 0;
  longint unsigned cfg_scan = 0;
  always @(posedge env.reset) begin
    port_claimed = 1'b0;
    prog_at_rise = env.u_prog_src.accepted;
    cfg_scan = env.u_cfg_src.accepted;
  end
  always @(negedge env.sys_clk) begin
    if (env.u_prog_src.accepted > prog_at_rise) port_claimed = 1'b1;
    while (cfg_scan < env.u_cfg_src.accepted) begin
      if (env.u_cfg_src.accepted_q[cfg_scan].command == CMD_RUN) port_claimed = 1'b1;
      cfg_scan++;
    end
  end

  // The data RAM's inputs and array around every RESET; what the write stage holds comes from
  // the timing model of the firmware RAM_WRITE_CUT runs (below)
  logic ram_decoding = 1'b0;
  logic ram_requested = 1'b0;
  top_reset_ram_watch u_ram_watch (
      .clk_i      (env.xtal_clk),
      .reset_i    (env.reset),
      .ale_i      (env.ale),
      .decoding_i (ram_decoding),
      .requested_i(ram_requested),
      .we_i       (env.`BEDROCK_TB_DATARAM.we_i),
      .waddr_i    (env.`BEDROCK_TB_DATARAM.waddr_i),
      .wdata_i    (env.`BEDROCK_TB_DATARAM.wdata_i),
      .mem_i      (env.`BEDROCK_TB_DATARAM.mem_q)
  );

  logic [PM_WORD_W-1:0] pm_old[PROG_WORDS];  // stored word before the round
  logic [DATA_W-1:0] pm_new[PROG_WORDS];  // value the round's prog beat carries
  bit pm_sent[PROG_WORDS];
  bit pm_confirmed[PROG_WORDS];  // OK response before RESET
  realtime reset_time;
  longint unsigned reset_edge;
  int unsigned race_after = 0;  // RESET in the clock after the commit edge
  int unsigned race_before = 0;  // RESET in the clock before a commit boundary, no commit
  int unsigned burst_committed = 0;  // a burst WRITE in effect before RESET
  int unsigned burst_cut = 0;  // RESET before any of the burst took effect
  int unsigned scenario_count[SCENARIOS];
  int unsigned responses_before = 0;
  int unsigned responses_lost = 0;
  int unsigned reads_by_status[3];  // READ responses before RESET: clean, corrected, uncorrectable
  // The round's expected responses, in order per stream, from the state before the round
  bedrock_tb_loader_model round_model;
  rsp_expect_t cfg_expected_q[$];
  rsp_expect_t prog_expected_q[$];
  longint unsigned cfg_before;
  longint unsigned prog_before;

  // -----------------------------------------------------------------------------------------
  // Configuration: always the defaults or the fields of one legal WRITE, never a mix
  // -----------------------------------------------------------------------------------------
  config_t legal_q[$];
  config_t cfg_prev = CONFIG_DEFAULT;
  longint unsigned commit_edge = 0;
  config_t watch_cfg = CONFIG_DEFAULT;
  always @(negedge env.xtal_clk) begin
    config_t now;
    bit legal;
    now = env.cfg_seen();
    if (env.powered && !$isunknown(now) && now != cfg_prev) begin
      legal = (now == CONFIG_DEFAULT);
      foreach (legal_q[i]) if (legal_q[i] == now) legal = 1;
      env.check(legal, $sformatf("configuration %04h is no WRITE's fields", now));
      if (watch_cfg != CONFIG_DEFAULT && now == watch_cfg) commit_edge = env.xtal_edges;
    end
    cfg_prev = now;
  end

  // The configuration just before the last RESET, and at the start of the round
  config_t cfg_before_reset = CONFIG_DEFAULT;
  config_t cfg_round_start = CONFIG_DEFAULT;
  always @(posedge env.reset) cfg_before_reset = cfg_prev;

  // While a RESET pulse is high the block accepts nothing and offers nothing (the power-up
  // RESET is left out: from random initial state a flop whose reset never saw an edge takes
  // it at its first clock)
  bit pulsing = 0;
  // RESET already high at the sys_clk falling edge before: at an edge that RESET itself meets,
  // the order of the pin and the flops in one time step is not defined
  bit reset_before_edge = 0;
  always @(negedge env.sys_clk) reset_before_edge = env.reset;
  always @(posedge env.sys_clk) begin
    if (env.reset && reset_before_edge && pulsing) begin
      env.check(!env.cfg_ready && !env.prog_ready && !env.port_in_ready,
                "stream ready during RESET");
      env.check(!env.cfg_rsp_valid && !env.port_evt_valid, "stream valid during RESET");
    end
  end

  // No event beat from RESET on: the core is held until RUN
  bit quiet = 0;
  always @(posedge env.sys_clk) begin
    if (quiet && env.port_evt_valid && env.port_evt_ready)
      env.check(0, $sformatf("event %s after RESET", evt_text(env.port_evt_data)));
  end

  // -----------------------------------------------------------------------------------------
  // Requests of a round, with their expected responses
  // -----------------------------------------------------------------------------------------
  task automatic start_round();
    round_model = new();
    round_model.cfg = env.loader_model.cfg;
    round_model.held = env.loader_model.held;
    round_model.mem_error = env.loader_model.mem_error;
    // Every stored word as it is, so that READs of words with check-bit errors (random
    // initial contents) expect their corrected byte and status
    for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
      round_model.set_stored(addr, pm_old[addr]);
    cfg_round_start = env.cfg_seen();
    cfg_expected_q.delete();
    prog_expected_q.delete();
    cfg_before  = env.u_cfg_src.accepted;
    prog_before = env.u_prog_src.accepted;
  endtask

  task automatic post_cfg(cfg_beat_t beat);
    bit held_before = round_model.held;
    cfg_expected_q.push_back(round_model.cfg_expect(beat));
    // A response's held bit is the core's state when it leaves the completion queue: a HOLD
    // or RUN may act before the responses ahead of it have left
    if (round_model.held != held_before) begin
      for (int index = 0; index < cfg_expected_q.size() - 1; index++)
      cfg_expected_q[index].care.held = 1'b0;
    end
    if (beat.command == CMD_WRITE && round_model.cfg_status(beat) == ST_OK)
      legal_q.push_back(beat.cfg);
    env.cfg_send(beat);
  endtask

  task automatic post_prog(prog_beat_t beat);
    bit written;
    prog_expected_q.push_back(round_model.prog_expect(beat, written));
    if (beat.op == PROG_WRITE) begin
      pm_new[beat.addr]  = beat.data;
      pm_sent[beat.addr] = 1;
    end
    env.u_prog_src.push(beat);
  endtask

  function automatic config_t legal_config();
    config_t cfg;
    cfg.t1_filt   = 8'($urandom_range(15));
    cfg.p0_pullup = 8'($urandom_range(254));
    return cfg;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Program memory writes RESET is aimed at: the round's writes, from the bench's model, each
  // followed through the two stages before the macro (section 13, "Memories"): the request in
  // its owner's register (a prog WRITE driven at P + 1, a scrub write-back requested in S9),
  // then the memory's port register (P + 2, the S9 edge), stored at the edge after (P + 3, the
  // S10 edge). The stages are read at the port register's inputs and at the macro's pins, for
  // timing only; each address and word there is checked against the model's.
  // -----------------------------------------------------------------------------------------
  typedef enum int {
    STAGE_REQUEST,  // in the owner's register: the port register takes it at the next edge
    STAGE_PORT,  // in the port register: the macro performs it at the next edge
    STAGES
  } stage_e;
  typedef enum int {
    PHASE_AFTER_EDGE,   // at most EDGE_MARGIN_PS after the edge that began the clock
    PHASE_MID,
    PHASE_BEFORE_EDGE,  // at most EDGE_MARGIN_PS before the next edge
    PHASES
  } phase_e;
  typedef enum int {
    OWNER_LOADER,
    OWNER_SCRUB,
    OWNERS
  } owner_e;
  // What a word must hold after the round's RESET: the general rule (old unless confirmed, or
  // new if sent), or as the stage RESET hit predicts
  typedef enum int {
    PREDICT_ANY,
    PREDICT_OLD,
    PREDICT_NEW,
    PREDICT_EITHER
  } predict_e;

  typedef struct {
    int unsigned addr;
    logic [PM_WORD_W-1:0] word;
    longint request_clock;  // the clock (numbered by the edge that began it) in each stage
    longint port_clock;  // -1: not (yet) seen there
  } cut_write_t;

  cut_write_t cut_writes[$];
  int unsigned request_order[$];  // indices into cut_writes, in the order of their requests
  int unsigned port_order[$];
  bit cut_in_order = 0;  // loader: the writes come in request order
  bit cut_scrub = 0;  // scrub: each request in S9
  bit tracking = 0;
  string track_error = "";  // the first mismatch, reported after the round's RESET
  predict_e pm_predict[PROG_WORDS];
  bedrock_tb_loader_model readback_model = new();
  int unsigned cut_rounds[OWNERS] = '{default: 0};
  int unsigned aimed[OWNERS][STAGES][PHASES] = '{default: '{default: '{default: 0}}};
  longint unsigned tracked_requests = 0;  // requests and port writes followed, all as modelled
  longint unsigned tracked_ports = 0;
  int unsigned words_new = 0;  // aimed-at rounds' words new as predicted
  int unsigned words_old = 0;  // old as predicted
  int unsigned racing_new = 0;  // requests racing the port register's edge: taken
  int unsigned racing_old = 0;  // dropped
  int unsigned words_same = 0;  // old and new the same word: either
  int unsigned words_read_back = 0;

  string owner_text[OWNERS] = '{"loader", "scrub"};
  string stage_text[STAGES] = '{"request", "port register"};
  string phase_text[PHASES] = '{"just after the edge", "mid-clock", "just before the edge"};

  initial foreach (pm_predict[i]) pm_predict[i] = PREDICT_ANY;

  function automatic void start_cut(bit in_order, bit scrub);
    cut_writes.delete();
    request_order.delete();
    port_order.delete();
    cut_in_order = in_order;
    cut_scrub = scrub;
    track_error = "";
    tracking = 1;
  endfunction

  function automatic void add_cut_write(int unsigned addr, logic [PM_WORD_W-1:0] word);
    cut_writes.push_back('{addr: addr, word: word, request_clock: -1, port_clock: -1});
  endfunction

  function automatic void track_note(string what);
    if (track_error == "") track_error = $sformatf("%0t ps: %s", $realtime, what);
  endfunction

  // Just after each edge of a round with aimed RESET: what each stage holds in the clock that
  // edge began
  function automatic void track_stages();
    longint clock = longint'(env.xtal_edges);
    bit req_write = env.`BEDROCK_TB_PROGMEM.en_i === 1'b1 && env.`BEDROCK_TB_PROGMEM.we_i === 1'b1;
    int unsigned req_addr = int'(env.`BEDROCK_TB_PROGMEM.addr_i);
    logic [PM_WORD_W-1:0] req_word = env.`BEDROCK_TB_PROGMEM.wdata_i;
    bit port_write = env.`BEDROCK_TB_PROGMEM_MACRO.ce_in === 1'b1 &&
        env.`BEDROCK_TB_PROGMEM_MACRO.we_in === 1'b1;
    int unsigned port_addr = int'(env.`BEDROCK_TB_PROGMEM_MACRO.addr_in);
    logic [MACRO_W-1:0] port_word = env.`BEDROCK_TB_PROGMEM_MACRO.wd_in;
    bit taken = 0;
    int found = -1;
    // A request of the clock before is in the port register from this clock's edge, whole
    foreach (cut_writes[i]) begin
      if (cut_writes[i].request_clock == clock - 1) begin
        if (port_write && port_addr == cut_writes[i].addr &&
            port_word === MACRO_W'(cut_writes[i].word)) begin
          cut_writes[i].port_clock = clock;
          port_order.push_back(i);
          tracked_ports++;
          taken = 1;
        end else begin
          track_note($sformatf(
                     "write request %04h to %03h, not on the memory's port in the next clock: %s",
                     cut_writes[i].word,
                     cut_writes[i].addr,
                     $sformatf(
                         "we %b %010h to %03h", port_write, port_word, port_addr
                     )
                     ));
        end
      end
    end
    if (port_write && !taken)
      track_note($sformatf(
                 "write %010h to %03h on the memory's port without its request in the clock before",
                 port_word,
                 port_addr
                 ));
    if (req_write) begin
      if (cut_in_order) begin
        if (request_order.size() < cut_writes.size() &&
            cut_writes[request_order.size()].addr == req_addr)
          found = request_order.size();
      end else begin
        foreach (cut_writes[i])
        if (found < 0 && cut_writes[i].request_clock < 0 && cut_writes[i].addr == req_addr)
          found = i;
      end
      if (found < 0 || req_word !== cut_writes[found].word) begin
        track_note($sformatf(
                   "write request %04h to %03h is no write the model expects next (%0d of %0d seen)",
                   req_word,
                   req_addr,
                   request_order.size(),
                   cut_writes.size()
                   ));
      end else begin
        cut_writes[found].request_clock = clock;
        request_order.push_back(found);
        tracked_requests++;
        if (cut_scrub && env.state_after(env.xtal_edges) != 9)
          track_note($sformatf(
                     "scrub write-back request for %03h in S%0d, not S9",
                     req_addr,
                     env.state_after(
                         env.xtal_edges
                     )
                     ));
      end
    end
  endfunction

  always @(posedge env.xtal_clk) begin
    if (tracking) begin
      #1;
      if (tracking) track_stages();
    end
  end

  // What each of the round's words must hold after a RESET at offset_ps into clock: a write
  // in the port register (or through it) is performed whole at the next edge; a request in its
  // owner's register is dropped, or either when RESET races the port register's edge; a later
  // one never reaches the memory
  function automatic void predict_cut(longint clock, int unsigned offset_ps);
    bit racing = (env.u_xtal_gen.period_ps - offset_ps <= EDGE_MARGIN_PS);
    foreach (cut_writes[i]) begin
      if (cut_writes[i].port_clock >= 0 && cut_writes[i].port_clock <= clock)
        pm_predict[cut_writes[i].addr] = PREDICT_NEW;
      else if (cut_writes[i].request_clock == clock)
        pm_predict[cut_writes[i].addr] = racing ? PREDICT_EITHER : PREDICT_OLD;
      else pm_predict[cut_writes[i].addr] = PREDICT_OLD;
    end
  endfunction

  // RESET while a write of the round not yet in that stage when the wait begins (chosen at
  // random among them) is in the stage: just after the edge that put it there, mid-clock, or
  // just before the next edge, the offset random within each
  task automatic reset_in_write(owner_e owner, stage_e stage, phase_e phase);
    int unsigned period = env.u_xtal_gen.period_ps;
    int unsigned offset_ps;
    int unsigned clocks = 0;
    int unsigned target;
    int unsigned seen;
    bit hit = 0;
    longint clock;
    case (phase)
      PHASE_AFTER_EDGE: offset_ps = $urandom_range(EDGE_MARGIN_PS, 3);
      PHASE_MID: offset_ps = $urandom_range(period - EDGE_MARGIN_PS - 1, EDGE_MARGIN_PS + 1);
      default: offset_ps = period - $urandom_range(EDGE_MARGIN_PS, 1);
    endcase
    // Polled after the tracker's look at each clock
    @(posedge env.xtal_clk);
    #2;
    seen = (stage == STAGE_REQUEST) ? request_order.size() : port_order.size();
    env.check(seen < cut_writes.size(), $sformatf(
              "all %0d writes of the round past stage %s before RESET could be aimed",
              cut_writes.size(),
              stage_text[stage]
              ));
    target = $urandom_range(cut_writes.size(), seen + 1);
    forever begin
      clock = longint'(env.xtal_edges);
      if (stage == STAGE_REQUEST)
        hit = request_order.size() >= target &&
            cut_writes[request_order[target-1]].request_clock == clock;
      else
        hit = port_order.size() >= target && cut_writes[port_order[target-1]].port_clock == clock;
      if (hit || clocks >= WRITE_WAIT_CLOCKS) break;
      if ((stage == STAGE_REQUEST ? request_order.size() : port_order.size()) >= target) break;
      @(posedge env.xtal_clk);
      #2;
      clocks++;
    end
    // A mismatch against the model is reported after the RESET (check_after_reset), so that a
    // RESET aimed at a write still shows what the port does at it
    env.check(hit, $sformatf(
              "%s write %0d of %0d awaited in stage %s, not seen there after %0d clocks; %s",
              owner_text[owner],
              target,
              cut_writes.size(),
              stage_text[stage],
              clocks,
              track_error == "" ? "the writes so far as the model has them" : track_error
              ));
    #(env.xtal_edge_time + real'(offset_ps) - $realtime);
    predict_cut(clock, offset_ps);
    if ($test$plusargs("debug"))
      $display(
          "%0t RESET at %s write %0d of %0d in stage %s, %0d ps into the clock",
          $realtime,
          owner_text[owner],
          target,
          cut_writes.size(),
          stage_text[stage],
          offset_ps
      );
    aimed[owner][stage][phase]++;
    tracking = 0;
    pulse_reset();
    // The watcher, from the port register's inputs and the macro's pins, saw the same
    env.check(
        (stage == STAGE_REQUEST ? u_pm_watch.last_request_write :
                                        u_pm_watch.last_port_write) &&
                  u_pm_watch.last_scrub == (owner == OWNER_SCRUB),
        $sformatf(
        "RESET aimed at a %s write in stage %s: the port watcher saw %s",
        owner_text[owner],
        stage_text[stage],
        $sformatf(
            "a request %0d, a write on the port %0d, scrub %0d",
            u_pm_watch.last_request_write,
            u_pm_watch.last_port_write,
            u_pm_watch.last_scrub
        )
        ));
  endtask

  // The round's words through the loader after a HOLD: each prog READ's response as the
  // predicted word gives it (the corrected byte and its status), old or new when either may be
  function automatic bedrock_tb_loader_model::rsp_expect_t read_expect(int unsigned addr,
                                                                       logic [PM_WORD_W-1:0] word);
    bit written;
    readback_model.cfg = env.loader_model.cfg;
    readback_model.held = env.loader_model.held;
    readback_model.mem_error = env.loader_model.mem_error;
    readback_model.set_stored(addr, word);
    return readback_model.prog_expect('{op: PROG_READ, addr: PC_W'(addr), data: '0}, written);
  endfunction

  task automatic read_back_cut_words();
    rsp_beat_t rsp;
    rsp_expect_t expect_old;
    rsp_expect_t expect_new;
    int unsigned addr;
    bit ok;
    env.hold();
    foreach (cut_writes[i])
      env.u_prog_src.push('{op: PROG_READ, addr: PC_W'(cut_writes[i].addr), data: 8'($urandom)});
    foreach (cut_writes[i]) begin
      addr = cut_writes[i].addr;
      expect_old = read_expect(addr, pm_old[addr]);
      expect_new = read_expect(addr, bedrock_tb_loader_model::ecc_encode(pm_new[addr]));
      env.prog_recv(rsp);
      case (pm_predict[addr])
        PREDICT_OLD: ok = bedrock_tb_loader_model::agrees(rsp, expect_old);
        PREDICT_NEW: ok = bedrock_tb_loader_model::agrees(rsp, expect_new);
        default:
        ok = bedrock_tb_loader_model::agrees(rsp, expect_old) ||
            bedrock_tb_loader_model::agrees(rsp, expect_new);
      endcase
      env.check(ok, $sformatf(
                "prog READ of %03h after RESET (%s): %s, expected %s",
                addr,
                pm_predict[addr].name(),
                bedrock_tb_loader_model::text(
                    rsp
                ),
                pm_predict[addr] == PREDICT_NEW ? bedrock_tb_loader_model::text(
                    expect_new.rsp
                ) : bedrock_tb_loader_model::text(
                    expect_old.rsp
                )
                ));
      words_read_back++;
    end
  endtask

  // -----------------------------------------------------------------------------------------
  // RESET and the checks after it
  // -----------------------------------------------------------------------------------------
  task automatic pulse_reset();
    int unsigned width_ps;
    width_ps = ($urandom_range(3) == 0) ? $urandom_range(env.u_xtal_gen.period_ps / 2, 100) :
        $urandom_range(40_000, 100);
    reset_time = $realtime;
    reset_edge = env.xtal_edges;
    core_running = !env.loader_model.held;
    quiet = 1;
    pulsing = 1;
    fork
      env.reset_pulse(width_ps);
      begin
        // Assertion is asynchronous: outputs at reset values at once
        #(50);
        env.check(!env.port_evt_valid && !env.cfg_rsp_valid, "stream valid during RESET");
        env.check(env.pins_idle() && env.cfg_seen() === CONFIG_DEFAULT,
                  "pins or configuration not at reset values");
      end
    join
    pulsing = 0;
    env.u_cfg_src.flush();
    env.u_prog_src.flush();
    env.u_port_in_src.flush();
    // The xtal domain leaves reset after the others; no request can take effect before the
    // first boundary after that (the timing generator's strobe in S29, read for timing only)
    do begin
      @(negedge env.xtal_clk);
      env.check(env.cfg_seen() === CONFIG_DEFAULT, $sformatf(
                "configuration %04h after RESET", env.cfg_seen()));
    end while (env.boundary_strobe !== 1'b1);
  endtask

  // Before RESET: each stream's responses a whole, in-order prefix of the expected ones. After
  // it: exactly one response per request accepted after it, none for a request before it.
  task automatic check_responses();
    rsp_beat_t rsp;
    realtime rsp_time;
    bedrock_tb_loader_model fresh = new();
    cfg_beat_t cfg_after[$];
    prog_beat_t prog_after[$];
    rsp_expect_t expected;
    bit written;
    int unsigned index;
    foreach (env.u_cfg_src.accepted_q[i]) begin
      if (i >= cfg_before && env.u_cfg_src.accept_time_q[i] >= reset_time)
        cfg_after.push_back(env.u_cfg_src.accepted_q[i]);
    end
    foreach (env.u_prog_src.accepted_q[i]) begin
      if (i >= prog_before && env.u_prog_src.accept_time_q[i] >= reset_time)
        prog_after.push_back(env.u_prog_src.accepted_q[i]);
    end
    index = 0;
    while (env.cfg_rsp_q.size() > 0 && env.cfg_rsp_time_q[0] < reset_time) begin
      env.cfg_recv(rsp);
      env.check(index < cfg_expected_q.size() && bedrock_tb_loader_model::agrees(
                rsp, cfg_expected_q[index]), $sformatf(
                "cfg response %0d before RESET: %s, expected %s",
                index,
                bedrock_tb_loader_model::text(
                    rsp
                ),
                index < cfg_expected_q.size() ? bedrock_tb_loader_model::text(
                    cfg_expected_q[index].rsp
                ) : "none"
                ));
      index++;
      responses_before++;
    end
    responses_lost += int'(env.u_cfg_src.accepted - cfg_before) - cfg_after.size() - index;
    index = 0;
    while (env.prog_rsp_q.size() > 0 && env.prog_rsp_time_q[0] < reset_time) begin
      env.prog_recv(rsp);
      env.check(index < prog_expected_q.size() && bedrock_tb_loader_model::agrees(
                rsp, prog_expected_q[index]), $sformatf(
                "prog response %0d before RESET: %s, expected %s",
                index,
                bedrock_tb_loader_model::text(
                    rsp
                ),
                index < prog_expected_q.size() ? bedrock_tb_loader_model::text(
                    prog_expected_q[index].rsp
                ) : "none"
                ));
      if (rsp.status == ST_OK && index < prog_expected_q.size() &&
          env.u_prog_src.accepted_q[prog_before+index].op == PROG_WRITE)
        pm_confirmed[rsp.addr] = 1;
      if (rsp.status == ST_OK && env.u_prog_src.accepted_q[prog_before+index].op == PROG_READ &&
          rsp.ecc != 2'd3)
        reads_by_status[rsp.ecc]++;
      index++;
      responses_before++;
    end
    responses_lost += int'(env.u_prog_src.accepted - prog_before) - prog_after.size() - index;
    // After RESET
    env.check(env.cfg_rsp_q.size() == cfg_after.size(), $sformatf(
              "%0d cfg responses after RESET for %0d requests made after it",
              env.cfg_rsp_q.size(),
              cfg_after.size()
              ));
    env.check(env.prog_rsp_q.size() == prog_after.size(), $sformatf(
              "%0d prog responses after RESET for %0d requests made after it",
              env.prog_rsp_q.size(),
              prog_after.size()
              ));
    for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
      fresh.set_stored(addr, env.pm_peek_word(addr));
    // A fresh model takes the requests made after RESET: no round has both streams busy, so
    // their order does not matter
    foreach (cfg_after[i]) begin
      expected = fresh.cfg_expect(cfg_after[i]);
      env.cfg_recv(rsp);
      env.check(bedrock_tb_loader_model::agrees(rsp, expected), $sformatf(
                "cfg response %s after RESET, expected %s",
                bedrock_tb_loader_model::text(
                    rsp
                ),
                bedrock_tb_loader_model::text(
                    expected.rsp
                )
                ));
    end
    foreach (prog_after[i]) begin
      expected = fresh.prog_expect(prog_after[i], written);
      // Written after RESET: its word is checked as new below
      if (written) begin
        pm_new[prog_after[i].addr] = prog_after[i].data;
        pm_sent[prog_after[i].addr] = 1;
        pm_confirmed[prog_after[i].addr] = 1;
        if (pm_predict[prog_after[i].addr] != PREDICT_ANY)
          pm_predict[prog_after[i].addr] = PREDICT_NEW;
      end
      env.prog_recv(rsp);
      env.check(bedrock_tb_loader_model::agrees(rsp, expected), $sformatf(
                "prog response %s after RESET, expected %s",
                bedrock_tb_loader_model::text(
                    rsp
                ),
                bedrock_tb_loader_model::text(
                    expected.rsp
                )
                ));
    end
    env.loader_model = fresh;
  endtask

  task automatic check_after_reset();
    rsp_beat_t                 rsp;
    bit                        run_after_reset;
    bit                        cfg_after_reset;
    logic      [PM_WORD_W-1:0] word;
    bit                        is_old;
    bit                        is_new;
    // A mismatch of the aimed-at writes against the model, held until the RESET was checked
    env.check(track_error == "", track_error);
    tracking = 0;
    // Let what the sources still held go through, then the responses settle
    while (env.u_cfg_src.pending_q.size() > 0 || env.u_prog_src.pending_q.size() > 0)
      @(posedge env.sys_clk);
    repeat (300) @(posedge env.xtal_clk);
    // The streams are not ready during RESET, so a beat still presented then is taken after it:
    // a RUN among those starts the core and a WRITE sets the configuration
    run_after_reset = 0;
    cfg_after_reset = 0;
    foreach (env.u_cfg_src.accepted_q[i]) begin
      if (i >= cfg_before && env.u_cfg_src.accept_time_q[i] >= reset_time) begin
        cfg_after_reset = 1;
        if (env.u_cfg_src.accepted_q[i].command == CMD_RUN) run_after_reset = 1;
      end
    end
    if (!run_after_reset) env.check(env.pins_idle(), "pins after RESET");
    if (!cfg_after_reset) env.check(env.cfg_seen() === CONFIG_DEFAULT, "configuration after RESET");
    check_responses();
    env.cfg_request(make_cfg(CMD_READ), rsp);
    if (!cfg_after_reset)
      env.check(rsp.held && rsp.cfg == CONFIG_DEFAULT, "configuration after RESET");
    // The words RESET was aimed at, read back through the loader
    if (cut_writes.size() > 0) begin
      env.check(!run_after_reset, "a RUN after RESET: the aimed-at words cannot be read back");
      read_back_cut_words();
    end
    // Program memory, timing-free through the memory model: old or new, check bits included,
    // and for the aimed-at words the one the stage RESET hit predicts
    for (int unsigned addr = 0; addr < PROG_WORDS; addr++) begin
      word   = env.pm_peek_word(addr);
      is_old = (word === pm_old[addr]);
      is_new = pm_sent[addr] && word === bedrock_tb_loader_model::ecc_encode(pm_new[addr]);
      env.check((is_old && !pm_confirmed[addr]) || is_new, $sformatf(
                "word %03h is %04h: old %04h, new %02h, sent %0d, confirmed %0d",
                addr,
                word,
                pm_old[addr],
                pm_new[addr],
                pm_sent[addr],
                pm_confirmed[addr]
                ));
      if (pm_predict[addr] != PREDICT_ANY) begin
        env.check(
            (pm_predict[addr] != PREDICT_OLD || is_old) &&
                      (pm_predict[addr] != PREDICT_NEW || is_new),
            $sformatf(
            "word %03h is %04h after RESET, predicted %s: old %04h, new %04h",
            addr,
            word,
            pm_predict[addr].name(),
            pm_old[addr],
            bedrock_tb_loader_model::ecc_encode(
                pm_new[addr]
            )
            ));
        if (is_old && is_new) words_same++;
        else if (pm_predict[addr] == PREDICT_EITHER && is_new) racing_new++;
        else if (pm_predict[addr] == PREDICT_EITHER) racing_old++;
        else if (is_new) words_new++;
        else words_old++;
        pm_predict[addr] = PREDICT_ANY;
      end
      pm_old[addr] = word;
      pm_sent[addr] = 0;
      pm_confirmed[addr] = 0;
    end
    cut_writes.delete();
  endtask

  // RESET a random time after now: within max_clocks xtal_clk, at a random phase
  task automatic reset_within(int unsigned max_clocks);
    #($urandom_range(max_clocks, 5) * env.u_xtal_gen.period_ps);
    #($urandom_range(env.u_xtal_gen.period_ps));
    pulse_reset();
  endtask

  // RESET between edge target + offset - 1 and target + offset, at a random phase
  task automatic reset_at_edge(longint unsigned target, int offset);
    longint unsigned edge_index = env.xtal_edges;
    realtime edge_time = env.xtal_edge_time;
    // Signed throughout: an unsigned factor would make a negative offset a huge one
    longint clocks = longint'(target) + longint'(offset) - longint'(edge_index) - 64'sd1;
    real period = real'(env.u_xtal_gen.period_ps);
    #(edge_time + real'(clocks) * period + real'($urandom_range(
        env.u_xtal_gen.period_ps - 20,
        20
    )) - $realtime);
    pulse_reset();
  endtask

  // -----------------------------------------------------------------------------------------
  // Data RAM writes of the running firmware, from the reference model: for every machine cycle
  // (0 = the first after RUN) that is the last of a writing step, its bytes and the RAM before.
  // A byte decoded at S23 (CALL and entry: one of their two) is at the RAM's inputs in S25, one
  // decoded at S24 in S26; each is stored at the edge that ends that state (section 13).
  // -----------------------------------------------------------------------------------------
  class ram_write_step;
    string text;
    int unsigned count;  // 1, or 2 for CALL and interrupt entry
    int unsigned addr[2];
    logic [DATA_W-1:0] data[2];
    logic [DATA_W-1:0] ram_before[RAM_WORDS];
    bit known_before[RAM_WORDS];
  endclass

  ram_write_step ram_schedule[int unsigned];
  bit ram_schedule_built = 0;

  // The bytes a step writes follow from its opcode (sections 7 and 8) and the state before it;
  // their values are the model's after it
  function automatic void build_ram_schedule();
    bedrock_tb_image image = new();
    bedrock_ref_pkg::bedrock_ref_model model = new();
    bedrock_ref_pkg::ref_cycle_in_t inputs = '0;  // T0 high; the firmware reads no input
    bedrock_ref_pkg::bedrock_ref_step step;
    ram_write_step item;
    logic [DATA_W-1:0] ram_before[RAM_WORDS];
    bit known_before[RAM_WORDS];
    logic [SP_W-1:0] sp_before;
    int unsigned cycle = 0;
    image.load_hex(RAM_LOOP_HEX);
    foreach (model.rom[i]) model.rom[i] = image.word[i];
    while (cycle < SCHEDULE_CYCLES) begin
      ram_before = model.ram;
      known_before = model.ram_known;
      sp_before = model.sp;
      step = model.step(inputs, inputs);
      env.check(model.errors == 0 && !step.illegal, $sformatf(
                "%s at %03h: %s", RAM_LOOP_HEX, step.pc, model.error_text));
      item = new();
      item.text = $sformatf("%s at %03h", step.text, step.pc);
      item.count = 0;
      if (step.is_entry || step.opcode[4:0] == 5'b10100) begin
        item.count   = 2;
        item.addr[0] = STACK_BASE + 2 * int'(sp_before);
        item.addr[1] = STACK_BASE + 2 * int'(sp_before) + 1;
      end else begin
        casez (step.opcode)
          // MOV Rr,A; MOV Rr,#data; XCH A,Rr; INC Rr; DJNZ Rr,addr
          8'b1010_1???, 8'b1011_1???, 8'b0010_1???, 8'b0001_1???, 8'b1110_1???: begin
            item.count   = 1;
            item.addr[0] = int'(step.opcode[2:0]);
          end
          // MOV @Ri,A; MOV @Ri,#data; XCH A,@Ri; XCHD A,@Ri; INC @Ri
          8'b1010_000?, 8'b1011_000?, 8'b0010_000?, 8'b0011_000?, 8'b0001_000?: begin
            item.count   = 1;
            item.addr[0] = int'(ram_before[step.opcode[0]][RAM_ADDR_W-1:0]);
          end
          default: ;
        endcase
      end
      cycle += step.cycles;
      if (item.count > 0) begin
        for (int index = 0; index < item.count; index++)
        item.data[index] = model.ram[item.addr[index]];
        item.ram_before = ram_before;
        item.known_before = known_before;
        ram_schedule[cycle-1] = item;
      end
    end
    ram_schedule_built = 1;
  endfunction

  // The run in real time: machine cycle 0 begins at the first ALE after RUN, so the state after
  // edge x is (x - run_first_edge) mod 30; followed from there until the RESET
  bit ram_run_armed = 0;
  bit ram_run_active = 0;
  longint unsigned run_first_edge = 0;
  longint unsigned model_edges = 0;  // rising edges, numbered as the env numbers them
  logic ale_before = 1'b0;
  int unsigned pair_first = 0;  // which byte of a two-byte step the RAM's inputs showed in S25
  longint unsigned ram_inputs_checked = 0;

  always @(posedge env.reset) begin
    ram_run_armed  = 0;
    ram_run_active = 0;
  end

  // Set in each edge's own time step, for the watcher to sample at a RESET rise between edges
  always @(posedge env.xtal_clk) begin
    longint unsigned elapsed;
    int unsigned cycle;
    int unsigned state;
    bit two_bytes;
    model_edges++;
    ram_decoding  = 1'b0;
    ram_requested = 1'b0;
    if (ram_run_active && model_edges >= run_first_edge) begin
      elapsed = model_edges - run_first_edge;
      cycle   = int'(elapsed / MC_STATES);
      state   = int'(elapsed % MC_STATES);
      if (ram_schedule.exists(cycle)) begin
        two_bytes = (ram_schedule[cycle].count == 2);
        ram_decoding = (state == 24) || (two_bytes && state == 23);
        ram_requested = (state == 25) || (two_bytes && state == 24);
      end
    end
  end

  // Mid-clock, the RAM's inputs against the schedule: each byte in the state that section 13
  // gives, and no other write
  function automatic void check_ram_inputs();
    longint unsigned elapsed = env.xtal_edges - run_first_edge;
    int unsigned cycle = int'(elapsed / MC_STATES);
    int unsigned state = int'(elapsed % MC_STATES);
    logic we = env.`BEDROCK_TB_DATARAM.we_i;
    logic [RAM_ADDR_W-1:0] addr = env.`BEDROCK_TB_DATARAM.waddr_i;
    logic [DATA_W-1:0] data = env.`BEDROCK_TB_DATARAM.wdata_i;
    ram_write_step step;
    int index = -1;
    if (env.reset !== 1'b0) return;
    env.check(cycle < SCHEDULE_CYCLES, $sformatf("%s ran past its schedule", RAM_LOOP_HEX));
    ram_inputs_checked++;
    if (ram_schedule.exists(cycle)) begin
      step = ram_schedule[cycle];
      if (step.count == 1 && state == 26) index = 0;
      if (step.count == 2 && state == 25) begin
        pair_first = (we === 1'b1 && addr == RAM_ADDR_W'(step.addr[1]) && data === step.data[1]);
        index = int'(pair_first);
      end
      if (step.count == 2 && state == 26) index = 1 - int'(pair_first);
    end
    if (index < 0) begin
      env.check(we === 1'b0, $sformatf(
                "data RAM write %02h to %02h in S%0d of machine cycle %0d after RUN, none expected",
                data,
                addr,
                state,
                cycle
                ));
    end else begin
      env.check(we === 1'b1 && addr == RAM_ADDR_W'(step.addr[index]) && data === step.data[index],
                $sformatf(
                "S%0d of machine cycle %0d after RUN (%s): RAM inputs %s, expected %02h to %02h",
                state,
                cycle,
                step.text,
                $sformatf(
                    "we %b %02h to %02h", we, data, addr
                ),
                step.data[index],
                step.addr[index]
                ));
    end
  endfunction

  always @(negedge env.xtal_clk) begin
    if (ram_run_armed && env.ale === 1'b1 && ale_before !== 1'b1) begin
      run_first_edge = env.xtal_edges;
      ram_run_armed  = 0;
      ram_run_active = 1;
    end
    ale_before = env.ale;
    if (ram_run_active) check_ram_inputs();
  end

  int unsigned ram_cut_rounds = 0;
  int unsigned ram_cut_state[CUT_STATES];  // RESETs aimed at S22..S26
  int unsigned ram_cut_stack = 0;  // of them in a CALL's or an entry's last cycle
  int unsigned ram_cut_near_edge = 0;  // at most EDGE_MARGIN_PS before the next edge
  int unsigned ram_bytes_stored = 0;  // the step's bytes after RESET: new value
  int unsigned ram_bytes_kept = 0;  // old value
  int unsigned ram_bytes_same = 0;  // new value equal to the old: either

  // After the RESET, the array against the model: bytes the step does not write as before it;
  // a byte decoded at S23 stored if RESET came after the edge ending S24 (in S25 or S26), one
  // decoded at S24 if after the edge ending S25 (in S26), each whole. Which of a CALL's or an
  // entry's bytes is decoded first the specification leaves open: in S25 either one is stored.
  function automatic void check_ram_outcome(ram_write_step step, int unsigned state);
    logic [DATA_W-1:0] now[RAM_WORDS];
    bit is_new[2];
    bit is_old[2];
    bit ok;
    bit written;
    int unsigned addr;
    foreach (now[i]) now[i] = env.`BEDROCK_TB_DATARAM.mem_q[i];
    for (int unsigned byte_addr = 0; byte_addr < RAM_WORDS; byte_addr++) begin
      written = 0;
      for (int index = 0; index < step.count; index++)
      if (step.addr[index] == byte_addr) written = 1;
      if (step.known_before[byte_addr] && !written)
        env.check(now[byte_addr] === step.ram_before[byte_addr], $sformatf(
                  "RESET in S%0d of %s: data RAM byte %02h is %02h, %02h before the step",
                  state,
                  step.text,
                  byte_addr,
                  now[byte_addr],
                  step.ram_before[byte_addr]
                  ));
    end
    for (int index = 0; index < step.count; index++) begin
      addr = step.addr[index];
      is_new[index] = (now[addr] === step.data[index]);
      is_old[index] = (now[addr] === step.ram_before[addr]);
      env.check(is_new[index] || is_old[index], $sformatf(
                "RESET in S%0d of %s: data RAM byte %02h is %02h, neither old %02h nor new %02h",
                state,
                step.text,
                addr,
                now[addr],
                step.ram_before[addr],
                step.data[index]
                ));
      if (is_new[index] && is_old[index]) ram_bytes_same++;
      else if (is_new[index]) ram_bytes_stored++;
      else ram_bytes_kept++;
    end
    if (step.count == 1) ok = (state >= 26) ? is_new[0] : is_old[0];
    else if (state <= 24) ok = is_old[0] && is_old[1];
    else if (state == 25) ok = (is_new[0] && is_old[1]) || (is_old[0] && is_new[1]);
    else ok = is_new[0] && is_new[1];
    env.check(ok, $sformatf(
              "RESET in S%0d of %s: bytes %s",
              state,
              step.text,
              step.count == 1 ? $sformatf(
                  "%02h=%02h (old %02h, new %02h)",
                  step.addr[0],
                  now[step.addr[0]],
                  step.ram_before[step.addr[0]],
                  step.data[0]
              ) : $sformatf(
                  "%02h=%02h %02h=%02h (old %02h %02h, new %02h %02h)",
                  step.addr[0],
                  now[step.addr[0]],
                  step.addr[1],
                  now[step.addr[1]],
                  step.ram_before[step.addr[0]],
                  step.ram_before[step.addr[1]],
                  step.data[0],
                  step.data[1]
              )
              ));
  endfunction

  // RESET in S22..S26 of the last cycle of a writing step of the running firmware, the states in
  // turn, a CALL or an entry in every other five rounds; the phase in turn a few ps before the
  // next edge, mid-clock, or a few ps after the edge, its offset random
  task automatic reset_in_ram_write();
    int unsigned state = CUT_STATE_FIRST + ram_cut_rounds % CUT_STATES;
    bit two_bytes = ((ram_cut_rounds / CUT_STATES) % 2 == 0);
    int unsigned phase = ram_cut_rounds % 3;
    int unsigned period = env.u_xtal_gen.period_ps;
    int unsigned candidates[$];
    int unsigned clocks = 0;
    int unsigned cycle;
    int unsigned offset_ps;
    longint unsigned target_edge;
    bit known;
    ram_write_step step;
    ram_cut_rounds++;
    while (!ram_run_active && clocks < RUN_WAIT_CLOCKS) begin
      @(negedge env.xtal_clk);
      clocks++;
    end
    env.check(ram_run_active, $sformatf("no machine cycle %0d clocks after RUN", clocks));
    // A step of the kind whose window is a few clocks ahead and whose bytes the model knows
    foreach (ram_schedule[c]) begin
      known = 1;
      for (int index = 0; index < ram_schedule[c].count; index++)
      if (!ram_schedule[c].known_before[ram_schedule[c].addr[index]]) known = 0;
      if (known && (ram_schedule[c].count == 2) == two_bytes && c + 2 < SCHEDULE_CYCLES &&
          run_first_edge + longint'(c) * MC_STATES + CUT_STATE_FIRST > env.xtal_edges + 3)
        candidates.push_back(c);
    end
    env.check(candidates.size() > 0, "no data RAM write ahead to aim RESET at");
    cycle = candidates[$urandom_range(candidates.size()-1)];
    step = ram_schedule[cycle];
    target_edge = run_first_edge + longint'(cycle) * MC_STATES + state;
    case (phase)
      0: offset_ps = period - $urandom_range(EDGE_MARGIN_PS, 1);
      1: offset_ps = $urandom_range(period - EDGE_MARGIN_PS - 1, EDGE_MARGIN_PS + 1);
      default: offset_ps = $urandom_range(EDGE_MARGIN_PS, 1);
    endcase
    while (env.xtal_edges + 2 < target_edge) @(negedge env.xtal_clk);
    #(env.xtal_edge_time + real'(target_edge - env.xtal_edges) * real'(period) + real'(offset_ps) -
      $realtime);
    env.check(env.xtal_edges == target_edge && ram_run_active, $sformatf(
              "RESET aimed after edge %0d, at edge %0d", target_edge, env.xtal_edges));
    if ($test$plusargs("debug"))
      $display(
          "%0t RESET in S%0d of %s, %0d ps after the edge", $realtime, state, step.text, offset_ps
      );
    ram_cut_state[state-CUT_STATE_FIRST]++;
    if (two_bytes) ram_cut_stack++;
    if (phase == 0) ram_cut_near_edge++;
    pulse_reset();
    check_ram_outcome(step, state);
  endtask

  task automatic round(scenario_e scenario);
    bedrock_tb_image image;
    cfg_beat_t beat;
    scenario_count[scenario]++;
    if ($test$plusargs("debug")) $display("%0t round %s", $realtime, scenario.name());
    env.u_cfg_src.gap_pct  = $urandom_range(60);
    env.u_prog_src.gap_pct = $urandom_range(60);
    case (scenario)
      MID_INSTRUCTION: begin
        quiet = 0;
        env.load_hex("evt_burst.hex");
        for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
        pm_old[addr] = env.pm_peek_word(addr);
        start_round();
        reset_within(3000);
      end
      MID_LOAD: begin
        int unsigned order[PROG_WORDS];
        env.hold();
        start_round();
        // Distinct addresses, so that each word has one old and one new value
        foreach (order[i]) order[i] = i;
        order.shuffle();
        for (int unsigned index = 0; index < 300; index++)
        post_prog('{op: PROG_WRITE, addr: PC_W'(order[index]), data: 8'($urandom)});
        reset_within(1500);
      end
      LOAD_WRITE_CUT: begin
        // prog WRITEs to distinct addresses, often back to back: RESET with one in its stage
        // (the stages in turn, then the phase), the one before or after it in the other
        int unsigned order[PROG_WORDS];
        int unsigned words = $urandom_range(40, 1);
        prog_beat_t write_beat;
        env.hold();
        start_round();
        foreach (order[i]) order[i] = i;
        order.shuffle();
        start_cut(1, 0);
        for (int unsigned index = 0; index < words; index++) begin
          write_beat = '{op: PROG_WRITE, addr: PC_W'(order[index]), data: 8'($urandom)};
          add_cut_write(order[index], bedrock_tb_loader_model::ecc_encode(write_beat.data));
          post_prog(write_beat);
        end
        reset_in_write(OWNER_LOADER, stage_e'(cut_rounds[OWNER_LOADER] % 2),
                       phase_e'((cut_rounds[OWNER_LOADER] / 2) % 3));
        cut_rounds[OWNER_LOADER]++;
      end
      SCRUB_WRITE_CUT: begin
        // Single-bit errors in words of the running loop: the first fetch of each is corrected
        // and written back; RESET with one of those write-backs in its stage (the stages in
        // turn, then the phase). A damaged word is its old value, its corrected one its new.
        int unsigned order[LOOP_LAST-LOOP_FIRST+1];
        int unsigned words = $urandom_range(4, 1);
        logic [PM_WORD_W-1:0] damaged;
        quiet = 0;
        env.load_hex("evt_burst.hex", 0);
        foreach (order[i]) order[i] = LOOP_FIRST + i;
        order.shuffle();
        for (int unsigned index = 0; index < words; index++) begin
          damaged = env.pm_peek_word(order[index]) ^
              (PM_WORD_W'(1) << $urandom_range(PM_WORD_W - 1));
          env.pm_poke_word(order[index], damaged);
          pm_new[order[index]]  = env.pm_expect[order[index]];
          pm_sent[order[index]] = 1;
        end
        for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
        pm_old[addr] = env.pm_peek_word(addr);
        start_round();
        start_cut(0, 1);
        for (int unsigned index = 0; index < words; index++)
        add_cut_write(order[index], bedrock_tb_loader_model::ecc_encode(pm_new[order[index]]));
        env.run();
        reset_in_write(OWNER_SCRUB, stage_e'(cut_rounds[OWNER_SCRUB] % 2),
                       phase_e'((cut_rounds[OWNER_SCRUB] / 2) % 3));
        cut_rounds[OWNER_SCRUB]++;
      end
      RAM_WRITE_CUT: begin
        quiet = 0;
        if (!ram_schedule_built) build_ram_schedule();
        env.load_hex(RAM_LOOP_HEX, 0);
        for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
        pm_old[addr] = env.pm_peek_word(addr);
        ram_run_armed = 1;
        env.run();
        start_round();
        reset_in_ram_write();
      end
      MID_READBACK: begin
        int unsigned first = $urandom_range(PROG_WORDS - 1);
        env.hold();
        start_round();
        env.u_prog_src.gap_pct = $urandom_range(1) ? 0 : 30;
        for (int unsigned index = 0; index < 400; index++)
        post_prog('{op: PROG_READ, addr: PC_W'(first + index), data: 8'($urandom)});
        reset_within(1200);
      end
      MID_CONFIG: begin
        start_round();
        for (int unsigned index = 0; index < 40; index++) begin
          config_t cfg = legal_config();
          case ($urandom_range(
              6
          ))
            0: beat = make_cfg(CMD_READ);
            1: beat = make_cfg(CMD_HOLD);
            2:
            beat = make_cfg(CMD_WRITE, 12'h001 << $urandom_range(11), cfg.t1_filt, cfg.p0_pullup);
            3: beat = make_cfg(CMD_WRITE, '0, 8'($urandom_range(255, 16)), cfg.p0_pullup);
            default: beat = make_cfg(CMD_WRITE, '0, cfg.t1_filt, cfg.p0_pullup);
          endcase
          post_cfg(beat);
        end
        reset_within(1200);
      end
      MID_BURST: begin
        // CFG_DEPTH + 2 or more WRITEs back to back, coalesced at a boundary: RESET up to three
        // clocks either side of the first boundary they can reach
        longint unsigned target;
        config_t cfg;
        start_round();
        env.u_cfg_src.gap_pct = 0;
        repeat (CFG_DEPTH + 2 + $urandom_range(
            3
        )) begin
          cfg = legal_config();
          post_cfg(make_cfg(CMD_WRITE, '0, cfg.t1_filt, cfg.p0_pullup));
        end
        watch_cfg   = cfg;
        commit_edge = 0;
        env.u_cfg_src.wait_accepted(cfg_before + 1);
        target = env.boundary_at_or_after(env.xtal_edges + SYNC_STAGES + 5);
        reset_at_edge(target, $urandom_range(6) - 3);
        if (cfg_before_reset != cfg_round_start) burst_committed++;
        else burst_cut++;
        watch_cfg = CONFIG_DEFAULT;
      end
      default: begin
        // The WRITE commits at the first boundary once it has crossed (a few clocks after
        // acceptance): RESET in the clock before or in the clock after that boundary
        longint unsigned accept_edge;
        longint unsigned target;
        bit after;
        config_t cfg = legal_config();
        start_round();
        beat = make_cfg(CMD_WRITE, '0, cfg.t1_filt, cfg.p0_pullup);
        post_cfg(beat);
        watch_cfg = cfg;
        commit_edge = 0;
        env.u_cfg_src.gap_pct = 0;
        env.u_cfg_src.wait_accepted(cfg_before + 1);
        accept_edge = env.xtal_edges;
        target = env.boundary_at_or_after(accept_edge + SYNC_STAGES + 5);
        after = $urandom_range(1);
        reset_at_edge(target, after ? 1 : 0);
        if ($test$plusargs("debug"))
          $display(
              "race: accepted at edge %0d, target %0d, after %0d, RESET at edge %0d, change at %0d",
              accept_edge,
              target,
              after,
              reset_edge,
              commit_edge
          );
        if (after && commit_edge == target) race_after++;
        if (!after && commit_edge == 0) race_before++;
        watch_cfg = CONFIG_DEFAULT;
      end
    endcase
    check_after_reset();
  endtask

  initial begin
    env.watchdog_edges = 5_000_000;
    env.credit_check   = 1;
    env.u_xtal_gen.set_period($urandom_range(4500, 2800));
    env.u_sys_gen.set_period($urandom_range(
                             3 * env.u_xtal_gen.period_ps, env.u_xtal_gen.period_ps / 3));
    env.u_conv_gen.set_period($urandom_range(
                              2 * env.u_xtal_gen.period_ps, env.u_xtal_gen.period_ps / 3));
    $display("clocks: xtal %0d ps, sys %0d ps", env.u_xtal_gen.period_ps, env.u_sys_gen.period_ps);
    env.wait_ready();
    // Random stored words (the memory model starts with one value in every word), so that
    // READs meet clean, corrected and uncorrectable words
    for (int unsigned addr = 0; addr < PROG_WORDS; addr++)
    env.pm_poke_word(addr, PM_WORD_W'($urandom));
    for (int unsigned addr = 0; addr < PROG_WORDS; addr++) begin
      pm_old[addr] = env.pm_peek_word(addr);
      pm_sent[addr] = 0;
      pm_confirmed[addr] = 0;
    end
    for (int unsigned index = 0; index < ROUNDS; index++) begin
      round(scenario_e'(index % SCENARIOS));
      env.wait_ready();
    end
    $display(
        "rounds: %0d mid-instruction, %0d mid-load, %0d mid-config, %0d commit races, %s %0d, %s %0d",
        scenario_count[MID_INSTRUCTION], scenario_count[MID_LOAD], scenario_count[MID_CONFIG],
        scenario_count[COMMIT_RACE], "mid-readback", scenario_count[MID_READBACK], "mid-burst",
        scenario_count[MID_BURST]);
    $display("rounds: %0d RESET in a prog WRITE's memory write, %0d in a scrub's, %0d %s",
             scenario_count[LOAD_WRITE_CUT], scenario_count[SCRUB_WRITE_CUT],
             scenario_count[RAM_WRITE_CUT], "in a firmware data RAM write");
    $display("commit races: %0d RESET one clock after the commit, %0d one clock before a %s",
             race_after, race_before, "boundary with no commit");
    $display("bursts: %0d with a WRITE in effect before RESET, %0d cut before any",
             burst_committed, burst_cut);
    $display("responses: %0d delivered before RESET, %0d requests before RESET never answered",
             responses_before, responses_lost);
    $display("READs answered before RESET: %0d clean, %0d corrected, %0d uncorrectable",
             reads_by_status[0], reads_by_status[1], reads_by_status[2]);
    $display("memory port at RESET: %0d checked, %0d %s; %s", u_pm_watch.windows,
             u_pm_watch.coincident, "in an edge's time step",
             $sformatf("%0d loader writes, %0d scrub writes on the macro's port (%0d %s); %s",
                       u_pm_watch.cut_loader_writes, u_pm_watch.cut_scrub_writes,
                       u_pm_watch.cut_near_edge_writes, "just before the macro's edge",
                       $sformatf(
                           "%0d loader, %0d scrub write requests a stage earlier (%0d %s, %s",
                           u_pm_watch.cut_loader_requests, u_pm_watch.cut_scrub_requests,
                           u_pm_watch.cut_near_edge_requests,
                           "just before the port register's edge",
                           $sformatf("%0d of them taken); %0d %s; %0d reads, %0d idle",
                                     u_pm_watch.near_requests_kept, u_pm_watch.cut_both,
                                     "with both", u_pm_watch.cut_reads, u_pm_watch.cut_idle))));
    $display("memory port after RESET: %0d edges with the enables low as required",
             u_pm_watch.held_edges);
    for (int owner = 0; owner < OWNERS; owner++)
    $display(
        "RESET aimed at %s writes (after the edge, mid-clock, before the edge): %s",
        owner_text[owner],
        $sformatf(
            "in the request stage %0d %0d %0d, in the port register %0d %0d %0d",
            aimed[owner][STAGE_REQUEST][PHASE_AFTER_EDGE],
            aimed[owner][STAGE_REQUEST][PHASE_MID],
            aimed[owner][STAGE_REQUEST][PHASE_BEFORE_EDGE],
            aimed[owner][STAGE_PORT][PHASE_AFTER_EDGE],
            aimed[owner][STAGE_PORT][PHASE_MID],
            aimed[owner][STAGE_PORT][PHASE_BEFORE_EDGE]
        )
    );
    $display("their words: %0d new and %0d old as predicted, %0d racing the edge (%0d %s), %s",
             words_new, words_old, racing_new + racing_old, racing_new, "taken",
             $sformatf("%0d old and new the same; %0d read back through the loader; %s",
                       words_same, words_read_back,
                       $sformatf("%0d requests and %0d port writes followed as modelled",
                                 tracked_requests, tracked_ports)));
    env.check(race_after > 0 && race_before > 0, "a commit race was never hit");
    env.check(burst_committed > 0 && burst_cut > 0, "RESET never fell on both sides of a burst");
    env.check(u_pm_watch.windows + u_pm_watch.coincident == env.u_reset_drv.pulses, $sformatf(
              "%0d RESET pulses, %0d memory port windows",
              env.u_reset_drv.pulses,
              u_pm_watch.windows + u_pm_watch.coincident
              ));
    env.check(
        u_pm_watch.cut_loader_writes > 0 && u_pm_watch.cut_scrub_writes > 0 &&
                  u_pm_watch.cut_loader_requests > 0 && u_pm_watch.cut_scrub_requests > 0 &&
                  u_pm_watch.cut_near_edge_writes > 0 && u_pm_watch.cut_near_edge_requests > 0,
        {
        "RESET never came with a loader or a scrub write on the memory's port or with its ",
        "request a stage earlier, or never just before the edge with one of them"
        });
    env.check(u_pm_watch.held_edges > 0, "the memory's enables were never checked after RESET");
    foreach (aimed[owner, stage, phase])
    env.check(aimed[owner][stage][phase] > 0, $sformatf(
              "RESET never aimed at a %s write in stage %s, %s",
              owner_text[owner],
              stage_text[stage],
              phase_text[phase]
              ));
    env.check(tracked_requests > 0 && tracked_ports > 0, "no aimed-at write was followed");
    env.check(words_new > 0 && words_old > 0 && racing_new + racing_old > 0,
              "aimed RESETs never left a word new, one old and one racing the edge");
    $display("data RAM at RESET: %0d checked (%0d %s, %0d %s, %0d %s; %0d %s, %0d %s, %0d %s; %s",
             u_ram_watch.windows, u_ram_watch.cut_at_inputs, "writes at its inputs",
             u_ram_watch.cut_stored_new, "stored new", u_ram_watch.cut_near_edge,
             "within 20 ps of the edge", u_ram_watch.cut_requested, "requests in the write stage",
             u_ram_watch.cut_decoding, "being decoded", u_ram_watch.cut_split,
             "one of each at once", $sformatf("%0d idle), %0d at an edge, not checked",
                                              u_ram_watch.cut_idle, u_ram_watch.coincident));
    $display("data RAM after RESET: %0d arrays compared, %0d clocks with the enable low as %s",
             u_ram_watch.guards, u_ram_watch.held_edges, "required");
    $display(
        "data RAM writes aimed at: S22..S26 %0d %0d %0d %0d %0d (%0d %s, %0d %s); %s",
        ram_cut_state[0], ram_cut_state[1], ram_cut_state[2], ram_cut_state[3], ram_cut_state[4],
        ram_cut_stack, "CALL or entry", ram_cut_near_edge, "just before an edge",
        $sformatf(
            "bytes %0d stored, %0d kept, %0d same value; %0d clocks of the inputs as modelled",
            ram_bytes_stored, ram_bytes_kept, ram_bytes_same, ram_inputs_checked));
    env.check(u_ram_watch.windows + u_ram_watch.coincident == env.u_reset_drv.pulses, $sformatf(
              "%0d RESET pulses, %0d data RAM windows",
              env.u_reset_drv.pulses,
              u_ram_watch.windows + u_ram_watch.coincident
              ));
    env.check(
        u_ram_watch.cut_at_inputs > 0 && u_ram_watch.cut_near_edge > 0 &&
                  u_ram_watch.cut_requested > 0 && u_ram_watch.cut_decoding > 0 &&
                  u_ram_watch.cut_split > 0,
        {
        "RESET never came with a data RAM write at the inputs (also just before the edge), ",
        "in the write stage, being decoded, or one byte at the inputs and one in the stage"
        });
    env.check(ram_bytes_stored > 0 && ram_bytes_kept > 0,
              "no data RAM byte in flight at RESET was both stored and kept");
    env.checks += u_pm_watch.checks;
    env.checks += u_ram_watch.checks;
    env.pass();
  end
endmodule
