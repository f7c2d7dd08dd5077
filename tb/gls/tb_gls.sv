// Gate-level test of the routed bedrock_mcu netlist in Icarus Verilog, with the ASAP7 cell
// models and the program memory macro model. +check=xstart: every flop at X, RESET with the
// clocks running, then every control output known. +check=program: the program of the
// expectation file (+expect, from the reference model) loaded through prog while held after
// RESET, RUN, and every port_evt beat, settled pad state and cfg response checked.
`timescale 1ps / 1ps
module tb_gls;
  // 1: the netlist has the stream ports of the layout before program memory ECC: port_evt 22
  // bits (2-bit kind), prog 19 bits (no op bit), cfg_rsp 36 bits (no mem_error, rdata, ecc)
  parameter bit PRE_ECC_PORTS = 1'b0;

  localparam int unsigned EVT_W = PRE_ECC_PORTS ? 22 : 23;
  localparam int unsigned PROG_W = PRE_ECC_PORTS ? 19 : 20;
  localparam int unsigned RSP_W = PRE_ECC_PORTS ? 36 : 47;
  // cfg_rsp fields (specification, section 5): source, status, command and held from the top;
  // then mem_error (ECC layout only), cfg, addr and, in the ECC layout, rdata and ecc
  localparam int unsigned RSP_SOURCE = RSP_W - 1;
  localparam int unsigned RSP_STATUS_LSB = RSP_W - 4;
  localparam int unsigned RSP_CMD_LSB = RSP_W - 8;
  localparam int unsigned RSP_HELD = RSP_W - 9;
  localparam int unsigned RSP_CFG_LSB = PRE_ECC_PORTS ? 11 : 21;
  localparam int unsigned RSP_ADDR_LSB = PRE_ECC_PORTS ? 0 : 10;

  localparam logic [3:0] CMD_WRITE = 4'd1;
  localparam logic [3:0] CMD_RUN = 4'd4;
  localparam logic [7:0] PULLUP_MASK = 8'h5A;  // configured before RUN, checked at the end
  localparam logic [15:0] CFG_SET = {8'h00, PULLUP_MASK};  // {t1_filt, p0_pullup} after it

  localparam int unsigned XTAL_PERIOD_PS = 3333;  // 300 MHz
  localparam int unsigned CONV_PERIOD_PS = 3333;  // 300 MHz
  localparam int unsigned SYS_PERIOD_PS = 2000;  // 500 MHz
  localparam int unsigned MC_STATES = 30;  // xtal_clk per machine cycle
  localparam int unsigned PIN_SAMPLE_STATE = 15;  // pads sampled in S15: OUTL changes them at S24
  localparam int unsigned PRE_RESET_XTAL = 8;  // clocks with every flop at X before RESET
  localparam int unsigned RESET_XTAL = 6;
  // After the release: SYNC_STAGES edges in conv and sys, both flags through a synchronizer
  // into xtal, the xtal reset synchronizer (specification, section 2), with a wide margin
  localparam int unsigned SETTLE_XTAL = 60;
  localparam int unsigned KNOWN_XTAL = 3 * MC_STATES;  // clocks the outputs must stay known
  localparam int unsigned END_CYCLES = 40;  // machine cycles watched after the last beat
  localparam int unsigned MAX_WORDS = 2048;
  localparam int unsigned MAX_ITEMS = 4096;

  logic xtal_clk = 1'b0;
  logic conv_clk = 1'b0;
  logic sys_clk = 1'b0;
  logic reset_i = 1'b0;

  logic port_evt_valid_o;
  logic port_evt_ready_i = 1'b0;
  logic [EVT_W-1:0] port_evt_data_o;
  logic port_in_ready_o;
  logic cfg_valid_i = 1'b0;
  logic cfg_ready_o;
  logic [31:0] cfg_data_i = '0;
  logic cfg_rsp_valid_o;
  logic cfg_rsp_ready_i = 1'b0;
  logic [RSP_W-1:0] cfg_rsp_data_o;
  logic prog_valid_i = 1'b0;
  logic prog_ready_o;
  logic [PROG_W-1:0] prog_data_i = '0;
  logic ale_o;
  logic prog_o;
  logic [7:0] p0_o;
  logic [7:0] p0_oe_o;
  logic [7:0] p0_pullup_o;
  logic [7:0] p1_o;
  logic [7:0] p1_oe_o;
  logic [7:0] p2_o;
  logic [7:0] p2_oe_o;
  logic adc_channel_o;
  logic adc_sample_o;
  logic [7:0] adc_trial_o;

  bedrock_mcu dut (
      .xtal_clk_i      (xtal_clk),
      .conv_clk_i      (conv_clk),
      .sys_clk_i       (sys_clk),
      .reset_i         (reset_i),
      .port_evt_valid_o(port_evt_valid_o),
      .port_evt_ready_i(port_evt_ready_i),
      .port_evt_data_o (port_evt_data_o),
      .port_in_valid_i (1'b0),
      .port_in_ready_o (port_in_ready_o),
      .port_in_data_i  (24'hFFFFFF),
      .cfg_valid_i     (cfg_valid_i),
      .cfg_ready_o     (cfg_ready_o),
      .cfg_data_i      (cfg_data_i),
      .cfg_rsp_valid_o (cfg_rsp_valid_o),
      .cfg_rsp_ready_i (cfg_rsp_ready_i),
      .cfg_rsp_data_o  (cfg_rsp_data_o),
      .prog_valid_i    (prog_valid_i),
      .prog_ready_o    (prog_ready_o),
      .prog_data_i     (prog_data_i),
      .ale_o           (ale_o),
      .prog_o          (prog_o),
      .t0_i            (1'b1),
      .t1_i            (1'b1),
      .p0_o            (p0_o),
      .p0_oe_o         (p0_oe_o),
      .p0_pullup_o     (p0_pullup_o),
      .p1_o            (p1_o),
      .p1_oe_o         (p1_oe_o),
      .p2_o            (p2_o),
      .p2_oe_o         (p2_oe_o),
      .exp_data_i      (4'h0),
      .adc_channel_o   (adc_channel_o),
      .adc_sample_o    (adc_sample_o),
      .adc_trial_o     (adc_trial_o),
      .adc_comp_i      (1'b0)
  );

  int unsigned seed;
  int unsigned random_state;
  bit gaps;  // random valid gaps on cfg and prog, random ready gaps on port_evt and cfg_rsp
  longint unsigned checks = 0;
  longint unsigned xtal_count = 0;
  longint unsigned watchdog_xtal = 4000;
  bit active = 1'b0;  // streams and monitors run: after the reset release

  // Expected values of the program run
  logic [7:0] word_q[MAX_WORDS];
  int unsigned word_count = 0;
  logic [21:0] evt_expect[MAX_ITEMS];  // {kind[2:0], index, data}
  int unsigned evt_count = 0;
  logic [48:0] pins_expect[MAX_ITEMS];  // {p0, p0_oe, p1, p1_oe, p2, p2_oe, prog}
  int unsigned pins_count = 0;
  int unsigned run_cycles = 0;

  // Stream sources: the beats to send and how many have gone
  logic [31:0] cfg_beats[8];
  int unsigned cfg_queued = 0;
  int unsigned cfg_sent = 0;
  int unsigned prog_queued = 0;
  int unsigned prog_sent = 0;

  // Sinks and monitors
  logic [RSP_W-1:0] rsp_seen[MAX_ITEMS];
  int unsigned rsp_count = 0;
  int unsigned evt_seen = 0;
  int unsigned pins_seen = 0;
  logic [48:0] pins_last;
  longint unsigned ale_rises = 0;
  longint unsigned last_rise = 0;
  logic ale_prev = 1'b0;

  task automatic fail(input string reason);
    $display("TEST FAILED %s", reason);
    $fatal(1, "%s", reason);
  endtask

  function automatic logic [48:0] pads();
    return {p0_o, p0_oe_o, p1_o, p1_oe_o, p2_o, p2_oe_o, prog_o};
  endfunction

  function automatic string pads_text(input logic [48:0] value);
    return $sformatf(
        "P0=%h/oe %h P1=%h/oe %h P2=%h/oe %h PROG=%b",
        value[48:41],
        value[40:33],
        value[32:25],
        value[24:17],
        value[16:9],
        value[8:1],
        value[0]
    );
  endfunction

  // ---------------------------------------------------------------------------------------
  // Clocks: nominal periods, phases at random from the seed
  // ---------------------------------------------------------------------------------------
  initial begin
    int unsigned xtal_phase;
    int unsigned conv_phase;
    int unsigned sys_phase;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    gaps = !$test$plusargs("no_gaps");
    random_state = seed;
    void'($urandom(random_state));
    xtal_phase = $urandom_range(XTAL_PERIOD_PS - 1, 1);
    conv_phase = $urandom_range(CONV_PERIOD_PS - 1, 1);
    sys_phase  = $urandom_range(SYS_PERIOD_PS - 1, 1);
    $display("clocks: xtal %0d ps, conv %0d ps, sys %0d ps; phases %0d, %0d, %0d ps; seed %0d",
             XTAL_PERIOD_PS, CONV_PERIOD_PS, SYS_PERIOD_PS, xtal_phase, conv_phase, sys_phase,
             seed);
    fork
      begin
        #(xtal_phase);
        forever begin
          xtal_clk = 1'b1;
          #(XTAL_PERIOD_PS / 2);
          xtal_clk = 1'b0;
          #(XTAL_PERIOD_PS - XTAL_PERIOD_PS / 2);
        end
      end
      begin
        #(conv_phase);
        forever begin
          conv_clk = 1'b1;
          #(CONV_PERIOD_PS / 2);
          conv_clk = 1'b0;
          #(CONV_PERIOD_PS - CONV_PERIOD_PS / 2);
        end
      end
      begin
        #(sys_phase);
        forever begin
          sys_clk = 1'b1;
          #(SYS_PERIOD_PS / 2);
          sys_clk = 1'b0;
          #(SYS_PERIOD_PS - SYS_PERIOD_PS / 2);
        end
      end
    join_none
  end

  // Cycle watchdog
  always @(negedge xtal_clk) begin
    xtal_count++;
    if (xtal_count > watchdog_xtal)
      fail($sformatf(
           "watchdog: %0d xtal_clk; %0d of %0d beats, %0d responses",
           xtal_count,
           evt_seen,
           evt_count,
           rsp_count
           ));
  end

  // ---------------------------------------------------------------------------------------
  // Streams, all on the falling sys_clk edge: a flop output read there is the value the next
  // rising edge sees, and an input driven there is stable for it
  // ---------------------------------------------------------------------------------------
  // Sources: a beat once offered stays until taken; gaps only before a new beat. A beat
  // offered with ready high goes at the next rising edge and is replaced after it.
  bit cfg_taken = 1'b0;
  bit prog_taken = 1'b0;
  always @(negedge sys_clk) begin
    if (active) begin
      if (cfg_taken) begin
        cfg_sent++;
        cfg_valid_i = 1'b0;
      end
      if (!cfg_valid_i && cfg_sent < cfg_queued && (!gaps || $urandom_range(3, 0) != 0)) begin
        cfg_valid_i = 1'b1;
        cfg_data_i  = cfg_beats[cfg_sent];
      end
      cfg_taken = cfg_valid_i && cfg_ready_o === 1'b1;
      if (prog_taken) begin
        prog_sent++;
        prog_valid_i = 1'b0;
      end
      if (!prog_valid_i && prog_sent < prog_queued && (!gaps || $urandom_range(3, 0) != 0)) begin
        prog_valid_i = 1'b1;
        // WRITE (op 0) {address, word}; the op bit drops out of a 19-bit prog port
        prog_data_i  = PROG_W'({1'b0, 11'(prog_sent), word_q[prog_sent]});
      end
      prog_taken = prog_valid_i && prog_ready_o === 1'b1;
    end
  end

  // The beat is taken at the next rising edge when valid is high now with ready: the valid is
  // a flop output, the ready is set here
  always @(negedge sys_clk) begin
    if (active) begin
      cfg_rsp_ready_i  = !gaps || $urandom_range(3, 0) != 0;
      port_evt_ready_i = !gaps || $urandom_range(3, 0) != 0;
      if (cfg_rsp_valid_o !== 1'b0 && cfg_rsp_valid_o !== 1'b1) fail("cfg_rsp_valid_o unknown");
      if (port_evt_valid_o !== 1'b0 && port_evt_valid_o !== 1'b1) fail("port_evt_valid_o unknown");
      if (cfg_rsp_valid_o && cfg_rsp_ready_i) begin
        if (rsp_count == MAX_ITEMS) fail("too many responses");
        rsp_seen[rsp_count] = cfg_rsp_data_o;
        rsp_count++;
      end
      if (port_evt_valid_o && port_evt_ready_i) check_beat(port_evt_data_o);
    end
  end

  task automatic check_beat(input logic [EVT_W-1:0] beat);
    logic [21:0] fields;
    // overflow, kind, index, data (specification, section 5); the older layout's kind is 2 bits
    fields = {3'(beat[EVT_W-2:19]), beat[18:0]};
    checks++;
    if (evt_seen >= evt_count)
      fail($sformatf("port_evt beat %0d (%h) beyond the %0d expected", evt_seen + 1, beat, evt_count
           ));
    if ($isunknown(beat) || beat[EVT_W-1] !== 1'b0 || fields !== evt_expect[evt_seen])
      fail($sformatf(
           "port_evt beat %0d: overflow %b kind %0d index %h data %h, expected kind %0d index %h data %h",
           evt_seen + 1,
           beat[EVT_W-1],
           fields[21:19],
           fields[18:8],
           fields[7:0],
           evt_expect[evt_seen][21:19],
           evt_expect[evt_seen][18:8],
           evt_expect[evt_seen][7:0]
           ));
    evt_seen++;
  endtask

  // ---------------------------------------------------------------------------------------
  // Zero-delay guard at the program memory macro: its clock passes more buffers than the
  // flops' clocks, so the model must still see its inputs as they stood before the edge (a
  // flop output that got there first would be read as a hold violation that the routed
  // design does not have)
  // ---------------------------------------------------------------------------------------
  logic [51:0] macro_in_q;
  longint unsigned macro_edges = 0;
  wire [51:0] macro_in = {
    dut.\u_progmem.u_macro .ce_in,
    dut.\u_progmem.u_macro .we_in,
    dut.\u_progmem.u_macro .addr_in,
    dut.\u_progmem.u_macro .wd_in
  };
  always @(negedge xtal_clk) macro_in_q = macro_in;
  always @(posedge dut.\u_progmem.u_macro .clk) begin
    if (active) begin
      macro_edges++;
      if (macro_in !== macro_in_q)
        fail($sformatf(
             "program memory macro inputs changed before its clock edge: %h, %h at the falling edge",
             macro_in,
             macro_in_q
             ));
    end
  end

  // ---------------------------------------------------------------------------------------
  // Machine cycle monitor on the falling xtal_clk edge: ALE period, pads in S15
  // ---------------------------------------------------------------------------------------
  always @(negedge xtal_clk) begin
    logic [48:0] now;
    if (active) begin
      if (ale_o !== 1'b0 && ale_o !== 1'b1) fail("ale_o unknown");
      if (ale_o && !ale_prev) begin
        if (ale_rises > 0) begin
          checks++;
          if (xtal_count - last_rise != MC_STATES)
            fail($sformatf(
                 "ALE period %0d xtal_clk after machine cycle %0d, expected %0d",
                 xtal_count - last_rise,
                 ale_rises,
                 MC_STATES
                 ));
        end
        ale_rises++;
        last_rise = xtal_count;
      end
      ale_prev = ale_o;
      if (ale_rises > 0 && xtal_count - last_rise == PIN_SAMPLE_STATE) begin
        now = pads();
        if ($isunknown(now)) fail({"unknown pad in machine cycle: ", pads_text(now)});
        if (now !== pins_last) begin
          checks++;
          if (pins_seen >= pins_count)
            fail({"pad change beyond the expected ones: ", pads_text(now)});
          if (now !== pins_expect[pins_seen])
            fail($sformatf(
                 "pad state %0d in machine cycle %0d: %s, expected %s",
                 pins_seen,
                 ale_rises,
                 pads_text(
                     now
                 ),
                 pads_text(
                     pins_expect[pins_seen]
                 )
                 ));
          pins_last = now;
          pins_seen++;
        end
      end
    end
  end

  // The control outputs, by name
  localparam int unsigned CONTROLS = 17;
  localparam int unsigned STREAM_CONTROLS = 5;  // the first five: stream valid and ready
  logic [7:0] in_reset[STREAM_CONTROLS];  // their values late in RESET
  int unsigned unknown_in_reset;
  function automatic string control_name(input int unsigned index);
    case (index)
      0: return "port_evt_valid_o";
      1: return "port_in_ready_o";
      2: return "cfg_ready_o";
      3: return "cfg_rsp_valid_o";
      4: return "prog_ready_o";
      5: return "ale_o";
      6: return "prog_o";
      7: return "p0_oe_o";
      8: return "p1_oe_o";
      9: return "p2_oe_o";
      10: return "p0_o";
      11: return "p1_o";
      12: return "p2_o";
      13: return "p0_pullup_o";
      14: return "adc_channel_o";
      15: return "adc_sample_o";
      default: return "adc_trial_o";
    endcase
  endfunction

  function automatic logic [7:0] control_value(input int unsigned index);
    case (index)
      0: return 8'(port_evt_valid_o);
      1: return 8'(port_in_ready_o);
      2: return 8'(cfg_ready_o);
      3: return 8'(cfg_rsp_valid_o);
      4: return 8'(prog_ready_o);
      5: return 8'(ale_o);
      6: return 8'(prog_o);
      7: return p0_oe_o;
      8: return p1_oe_o;
      9: return p2_oe_o;
      10: return p0_o;
      11: return p1_o;
      12: return p2_o;
      13: return p0_pullup_o;
      14: return 8'(adc_channel_o);
      15: return 8'(adc_sample_o);
      default: return adc_trial_o;
    endcase
  endfunction

  // Value after RESET where the specification gives one (held core, empty FIFOs, free
  // credits, latches FFH, default pull-ups, converter idle); -1: only known
  function automatic int reset_value(input int unsigned index);
    case (index)
      0, 3, 5, 7, 8, 9, 14, 15: return 0;
      1, 2, 4, 6: return 1;
      10, 11, 12, 13: return 8'hFF;
      default: return -1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------
  // RESET from every flop at X, with the clocks running
  // ---------------------------------------------------------------------------------------
  // (A function result goes through a variable: Icarus 13 reports $isunknown of a function
  // call as 1)
  task automatic apply_reset(output int unsigned unknown_before);
    logic [7:0] value;
    reset_i = 1'b0;
    repeat (PRE_RESET_XTAL) @(negedge xtal_clk);
    unknown_before = 0;
    for (int unsigned i = 0; i < CONTROLS; i++) begin
      value = control_value(i);
      unknown_before += $isunknown(value);
    end
    #($urandom_range(XTAL_PERIOD_PS - 1, 0));
    reset_i = 1'b1;
    repeat (RESET_XTAL) @(negedge xtal_clk);
    for (int unsigned i = 0; i < STREAM_CONTROLS; i++) in_reset[i] = control_value(i);
    unknown_in_reset = 0;
    for (int unsigned i = 0; i < CONTROLS; i++) begin
      value = control_value(i);
      unknown_in_reset += $isunknown(value);
    end
    #($urandom_range(XTAL_PERIOD_PS - 1, 0));
    reset_i = 1'b0;
    repeat (SETTLE_XTAL) @(negedge xtal_clk);
  endtask

  task automatic check_xstart(input int unsigned unknown_before);
    bit unknown_seen[CONTROLS];
    int unsigned failures;
    logic [7:0] value;
    string data_note[2];
    // While in reset every stream ready and valid output is low
    for (int unsigned i = 0; i < STREAM_CONTROLS; i++) begin
      checks++;
      if (in_reset[i] !== 8'd0)
        fail($sformatf("%s = %h during RESET, expected 0", control_name(i), in_reset[i]));
    end
    foreach (unknown_seen[i]) unknown_seen[i] = 0;
    repeat (KNOWN_XTAL) begin
      @(negedge xtal_clk);
      foreach (unknown_seen[i]) begin
        value = control_value(i);
        if ($isunknown(value)) unknown_seen[i] = 1;
      end
    end
    $display("before RESET: %0d of %0d control outputs unknown", unknown_before, CONTROLS);
    $display("during RESET: %0d of %0d control outputs unknown, stream valid and ready low",
             unknown_in_reset, CONTROLS);
    failures = 0;
    foreach (unknown_seen[i]) begin
      checks++;
      if (unknown_seen[i]) failures++;
      $display("  %-17s = %0h%0s", control_name(i), control_value(i),
               unknown_seen[i] ? "  UNKNOWN" : "");
      if (reset_value(i) >= 0 && !unknown_seen[i]) begin
        checks++;
        if (control_value(i) !== 8'(reset_value(i))) begin
          failures++;
          $display("    expected %h after RESET", 8'(reset_value(i)));
        end
      end
    end
    data_note[0] = $isunknown(port_evt_data_o) ? "has unknown bits" : "known";
    data_note[1] = $isunknown(cfg_rsp_data_o) ? "has unknown bits" : "known";
    $display("data outputs after RESET: port_evt_data_o %0s, cfg_rsp_data_o %0s", data_note[0],
             data_note[1]);
    if (failures != 0)
      fail($sformatf("%0d control outputs unknown or off their reset value", failures));
    $display("control outputs: all %0d known over %0d xtal_clk from %0d xtal_clk after the release",
             CONTROLS, KNOWN_XTAL, SETTLE_XTAL);
  endtask

  // ---------------------------------------------------------------------------------------
  // Program run
  // ---------------------------------------------------------------------------------------
  task automatic read_expect(input string path);
    int fd;
    logic [8*8-1:0] tag;
    int unsigned f[7];
    fd = $fopen(path, "r");
    if (fd == 0) fail({"cannot open the expectation file ", path});
    while ($fscanf(
        fd, "%s", tag
    ) == 1) begin
      if (tag == "prog") begin
        if ($fscanf(fd, "%h %h", f[0], f[1]) != 2 || f[0] != word_count)
          fail({path, ": bad prog line"});
        word_q[word_count] = f[1][7:0];
        word_count++;
      end else if (tag == "evt") begin
        if ($fscanf(fd, "%h %h %h", f[0], f[1], f[2]) != 3) fail({path, ": bad evt line"});
        evt_expect[evt_count] = {f[0][2:0], f[1][10:0], f[2][7:0]};
        evt_count++;
      end else if (tag == "pins") begin
        if ($fscanf(fd, "%h %h %h %h %h %h %h", f[0], f[1], f[2], f[3], f[4], f[5], f[6]) != 7)
          fail({path, ": bad pins line"});
        pins_expect[pins_count] = {
          f[0][7:0], f[1][7:0], f[2][7:0], f[3][7:0], f[4][7:0], f[5][7:0], f[6][0]
        };
        pins_count++;
      end else if (tag == "cycles") begin
        if ($fscanf(fd, "%d", run_cycles) != 1) fail({path, ": bad cycles line"});
      end else fail($sformatf("%s: unknown line '%0s'", path, tag));
      if (word_count > MAX_WORDS || evt_count >= MAX_ITEMS || pins_count >= MAX_ITEMS)
        fail({path, ": too many lines"});
    end
    $fclose(fd);
    if (word_count == 0 || evt_count == 0 || pins_count == 0 || run_cycles == 0)
      fail({path, ": no program, event, pad state or cycle count"});
  endtask

  task automatic check_rsp(input int unsigned index, input bit source, input logic [3:0] command,
                           input bit held, input int unsigned addr);
    logic [RSP_W-1:0] rsp;
    rsp = rsp_seen[index];
    checks++;
    if ($isunknown(
            rsp
        ) || rsp[RSP_SOURCE] !== source || rsp[RSP_STATUS_LSB+:3] !== 3'd0 ||
            rsp[RSP_CMD_LSB+:4] !== command || rsp[RSP_HELD] !== held ||
            rsp[RSP_CFG_LSB+:16] !== CFG_SET || rsp[RSP_ADDR_LSB+:11] !== 11'(addr) ||
            (!PRE_ECC_PORTS && (rsp[RSP_HELD-1] !== 1'b0 || rsp[9:0] !== '0)))
      fail($sformatf(
           "response %0d = %h: expected source %0d, status OK, command %0d, held %0d, cfg %h, addr %h",
           index,
           rsp,
           source,
           command,
           held,
           CFG_SET,
           addr
           ));
  endtask

  task automatic run_program(input string path);
    longint unsigned load_start;
    longint unsigned run_start;
    read_expect(path);
    // Load at most a few xtal_clk per word, then the program with room to spare
    watchdog_xtal = xtal_count + 2000 + 20 * word_count + 2 * MC_STATES * (run_cycles + END_CYCLES);
    pins_last = pins_expect[0];
    checks++;
    if (pads() !== pins_expect[0])
      fail({"pads after RESET: ", pads_text(pads()), ", expected ", pads_text(pins_expect[0])});
    pins_seen = 1;
    active = 1'b1;
    // The core is held after RESET: the configuration, the load, then RUN
    cfg_beats[0] = {CMD_WRITE, 12'h000, 8'h00, PULLUP_MASK};
    cfg_queued = 1;
    wait (rsp_count == 1);
    check_rsp(0, 1'b0, CMD_WRITE, 1'b1, 0);
    load_start  = xtal_count;
    prog_queued = word_count;
    wait (rsp_count == 1 + word_count);
    for (int unsigned i = 0; i < word_count; i++) check_rsp(1 + i, 1'b1, 4'd0, 1'b1, i);
    $display("load: %0d words in %0d xtal_clk", word_count, xtal_count - load_start);
    cfg_beats[1] = {CMD_RUN, 28'h0};
    cfg_queued   = 2;
    wait (rsp_count == 2 + word_count);
    check_rsp(1 + word_count, 1'b0, CMD_RUN, 1'b0, 0);
    run_start = xtal_count;
    wait (evt_seen == evt_count);
    // The halt loop: no further beat and no further pad change
    wait (ale_rises >= run_cycles + END_CYCLES);
    checks++;
    if (pins_seen != pins_count)
      fail($sformatf("%0d of %0d expected pad states seen", pins_seen, pins_count));
    checks++;
    if (p0_pullup_o !== PULLUP_MASK)
      fail($sformatf("p0_pullup_o = %h, configured %h", p0_pullup_o, PULLUP_MASK));
    checks++;
    if (rsp_count != 2 + word_count)
      fail($sformatf("%0d responses, expected %0d", rsp_count, 2 + word_count));
    $display("run: %0d machine cycles watched (%0d to the halt loop), %0d xtal_clk", ale_rises,
             run_cycles, xtal_count - run_start);
    $display(
        "checked: %0d of %0d port_evt beats, %0d of %0d pad states, %0d responses, %0d ALE periods",
        evt_seen, evt_count, pins_seen, pins_count, rsp_count, ale_rises - 1);
    $display("program memory: inputs stable at all %0d clock edges of the macro", macro_edges);
  endtask

  initial begin
    string check;
    string path;
    int unsigned unknown_before;
    if (!$value$plusargs("check=%s", check)) check = "program";
    $display("netlist stream ports: port_evt %0d, prog %0d, cfg_rsp %0d bits%0s", EVT_W, PROG_W,
             RSP_W, PRE_ECC_PORTS ? " (layout before program memory ECC)" : "");
    apply_reset(unknown_before);
    if (check == "xstart") begin
      check_xstart(unknown_before);
    end else if (check == "program") begin
      if (!$value$plusargs("expect=%s", path)) fail("+expect=FILE is required");
      run_program(path);
    end else begin
      fail({"unknown +check=", check});
    end
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
