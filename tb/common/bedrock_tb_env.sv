// Top-level test harness: bedrock_mcu with its three clocks, RESET, stream BFMs and protocol
// checkers on all five streams, analog converter model, T0/T1 sources, machine-cycle tracking
// from ALE, pad checks, a cycle watchdog and the cfg/prog/event helper tasks tests call.
`include "bedrock_assert.svh"
`include "common/bedrock_tb_paths.svh"
module bedrock_tb_env #(
    parameter int unsigned EVT_DEPTH = 16,
    parameter int unsigned T1_FILT_MAX = 15,
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned PORT_IN_DEPTH = 4,
    parameter int unsigned CFG_DEPTH = 4,
    parameter int unsigned PROG_DEPTH = 8,
    parameter int unsigned RSP_DEPTH = 16,
    parameter int unsigned SAR_SAMPLE_CYCLES = 4,
    parameter int unsigned SAR_STEP_CYCLES = 4
);
  import bedrock_pkg::*;
  import bedrock_tb_pkg::*;

  localparam int unsigned XTAL_PS = 3333;  // 300 MHz
  localparam int unsigned CONV_PS = 3333;  // 300 MHz
  localparam int unsigned SYS_PS = 2000;  // 500 MHz

  // -----------------------------------------------------------------------------------------
  // Clocks, RESET and pins
  // -----------------------------------------------------------------------------------------
  logic xtal_clk;
  logic conv_clk;
  logic sys_clk;
  logic reset;

  bedrock_tb_clk_gen #(.PERIOD_PS(XTAL_PS)) u_xtal_gen (.clk_o(xtal_clk));
  bedrock_tb_clk_gen #(.PERIOD_PS(CONV_PS)) u_conv_gen (.clk_o(conv_clk));
  bedrock_tb_clk_gen #(.PERIOD_PS(SYS_PS)) u_sys_gen (.clk_o(sys_clk));
  bedrock_tb_reset_drv u_reset_drv (.reset_o(reset));

  logic                       port_evt_valid;
  logic                       port_evt_ready;
  evt_beat_t                  port_evt_data;
  logic                       port_in_valid;
  logic                       port_in_ready;
  port_in_beat_t              port_in_data;
  logic                       cfg_valid;
  logic                       cfg_ready;
  cfg_beat_t                  cfg_data;
  logic                       cfg_rsp_valid;
  logic                       cfg_rsp_ready;
  rsp_beat_t                  cfg_rsp_data;
  logic                       prog_valid;
  logic                       prog_ready;
  prog_beat_t                 prog_data;
  logic                       ale;
  logic                       prog_strobe;
  logic                       t0;
  logic                       t1;
  logic          [DATA_W-1:0] p0;
  logic          [DATA_W-1:0] p0_oe;
  logic          [DATA_W-1:0] p0_pullup;
  logic          [DATA_W-1:0] p1;
  logic          [DATA_W-1:0] p1_oe;
  logic          [DATA_W-1:0] p2;
  logic          [DATA_W-1:0] p2_oe;
  logic          [       3:0] exp_data = 4'h0;
  logic                       adc_channel;
  logic                       adc_sample;
  logic          [DATA_W-1:0] adc_trial;
  logic                       adc_comp;

  // -----------------------------------------------------------------------------------------
  // Stream BFMs and protocol checkers
  // -----------------------------------------------------------------------------------------
  bedrock_tb_stream_sink #(
      .BEAT_T(evt_beat_t)
  ) u_evt_sink (
      .clk_i  (sys_clk),
      .valid_i(port_evt_valid),
      .ready_o(port_evt_ready),
      .data_i (port_evt_data)
  );
  bedrock_tb_stream_src #(
      .BEAT_T(port_in_beat_t)
  ) u_port_in_src (
      .clk_i  (sys_clk),
      .valid_o(port_in_valid),
      .ready_i(port_in_ready),
      .data_o (port_in_data)
  );
  bedrock_tb_stream_src #(
      .BEAT_T(cfg_beat_t)
  ) u_cfg_src (
      .clk_i  (sys_clk),
      .valid_o(cfg_valid),
      .ready_i(cfg_ready),
      .data_o (cfg_data)
  );
  bedrock_tb_stream_sink #(
      .BEAT_T(rsp_beat_t)
  ) u_rsp_sink (
      .clk_i  (sys_clk),
      .valid_i(cfg_rsp_valid),
      .ready_o(cfg_rsp_ready),
      .data_i (cfg_rsp_data)
  );
  bedrock_tb_stream_src #(
      .BEAT_T(prog_beat_t)
  ) u_prog_src (
      .clk_i  (sys_clk),
      .valid_o(prog_valid),
      .ready_i(prog_ready),
      .data_o (prog_data)
  );

  bedrock_tb_stream_checker #(
      .WIDTH($bits(evt_beat_t))
  ) u_evt_chk (
      .clk_i  (sys_clk),
      .reset_i(reset),
      .valid_i(port_evt_valid),
      .ready_i(port_evt_ready),
      .data_i (port_evt_data)
  );
  bedrock_tb_stream_checker #(
      .WIDTH($bits(port_in_beat_t))
  ) u_port_in_chk (
      .clk_i  (sys_clk),
      .reset_i(reset),
      .valid_i(port_in_valid),
      .ready_i(port_in_ready),
      .data_i (port_in_data)
  );
  bedrock_tb_stream_checker #(
      .WIDTH($bits(cfg_beat_t))
  ) u_cfg_chk (
      .clk_i  (sys_clk),
      .reset_i(reset),
      .valid_i(cfg_valid),
      .ready_i(cfg_ready),
      .data_i (cfg_data)
  );
  bedrock_tb_stream_checker #(
      .WIDTH($bits(rsp_beat_t))
  ) u_rsp_chk (
      .clk_i  (sys_clk),
      .reset_i(reset),
      .valid_i(cfg_rsp_valid),
      .ready_i(cfg_rsp_ready),
      .data_i (cfg_rsp_data)
  );
  bedrock_tb_stream_checker #(
      .WIDTH($bits(prog_beat_t))
  ) u_prog_chk (
      .clk_i  (sys_clk),
      .reset_i(reset),
      .valid_i(prog_valid),
      .ready_i(prog_ready),
      .data_i (prog_data)
  );

  bedrock_tb_adc_model u_adc (
      .channel_i(adc_channel),
      .sample_i (adc_sample),
      .trial_i  (adc_trial),
      .comp_o   (adc_comp)
  );
  bedrock_tb_t0_src u_t0 (.t0_o(t0));
  bedrock_tb_t1_sine u_t1 (.t1_o(t1));

  // -----------------------------------------------------------------------------------------
  // Design under test
  // -----------------------------------------------------------------------------------------
  bedrock_mcu #(
      .EVT_DEPTH        (EVT_DEPTH),
      .T1_FILT_MAX      (T1_FILT_MAX),
      .SYNC_STAGES      (SYNC_STAGES),
      .PORT_IN_DEPTH    (PORT_IN_DEPTH),
      .CFG_DEPTH        (CFG_DEPTH),
      .PROG_DEPTH       (PROG_DEPTH),
      .RSP_DEPTH        (RSP_DEPTH),
      .SAR_SAMPLE_CYCLES(SAR_SAMPLE_CYCLES),
      .SAR_STEP_CYCLES  (SAR_STEP_CYCLES)
  ) u_dut (
      .xtal_clk_i      (xtal_clk),
      .conv_clk_i      (conv_clk),
      .sys_clk_i       (sys_clk),
      .reset_i         (reset),
      .port_evt_valid_o(port_evt_valid),
      .port_evt_ready_i(port_evt_ready),
      .port_evt_data_o (port_evt_data),
      .port_in_valid_i (port_in_valid),
      .port_in_ready_o (port_in_ready),
      .port_in_data_i  (port_in_data),
      .cfg_valid_i     (cfg_valid),
      .cfg_ready_o     (cfg_ready),
      .cfg_data_i      (cfg_data),
      .cfg_rsp_valid_o (cfg_rsp_valid),
      .cfg_rsp_ready_i (cfg_rsp_ready),
      .cfg_rsp_data_o  (cfg_rsp_data),
      .prog_valid_i    (prog_valid),
      .prog_ready_o    (prog_ready),
      .prog_data_i     (prog_data),
      .ale_o           (ale),
      .prog_o          (prog_strobe),
      .t0_i            (t0),
      .t1_i            (t1),
      .p0_o            (p0),
      .p0_oe_o         (p0_oe),
      .p0_pullup_o     (p0_pullup),
      .p1_o            (p1),
      .p1_oe_o         (p1_oe),
      .p2_o            (p2),
      .p2_oe_o         (p2_oe),
      .exp_data_i      (exp_data),
      .adc_channel_o   (adc_channel),
      .adc_sample_o    (adc_sample),
      .adc_trial_o     (adc_trial),
      .adc_comp_i      (adc_comp)
  );

  // -----------------------------------------------------------------------------------------
  // Checks, pass line and watchdog
  // -----------------------------------------------------------------------------------------
  longint unsigned checks = 0;
  longint unsigned watchdog_edges = 2_000_000;  // xtal_clk edges before a hung run is stopped

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "CHECK FAILED at %0t ps: %s", $realtime, what);
  endfunction

  task automatic pass();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  endtask

  // -----------------------------------------------------------------------------------------
  // Machine-cycle tracking. Edges of xtal_clk are numbered; the boundary grid (every 30th
  // edge) is locked from the timing generator's boundary strobe (timing only) and from every
  // rising ALE, which must fall on it; ALE is high for six states of each running cycle.
  // -----------------------------------------------------------------------------------------
  longint unsigned xtal_edges = 0;
  realtime xtal_edge_time = 0;
  // Falling edges the machine-cycle tracker and the pad check ran at, from the first rising
  // edge on. Each rising edge after the first follows exactly one falling edge, so a falling
  // edge dropped by the simulator fails at the next rising edge instead of skipping that
  // edge's checks in silence (Verilator 5 has been seen to drop one for such a process when a
  // timed process resumes from a delay at the edge and then waits on xtal_clk).
  longint unsigned tracker_falls = 0;
  longint unsigned pad_check_falls = 0;
  bit phase_locked = 0;
  longint unsigned boundary_ref = 0;  // an edge that ended S29
  longint unsigned run_cycles = 0;  // ALE rises since the last RESET
  longint unsigned cycle_boundary = 0;  // the edge that began the running cycle
  realtime cycle_time = 0;
  event cycle_start;  // triggered in S0 (half an xtal_clk after the edge) of a running cycle
  logic ale_q = 1'b0;
  int unsigned ale_high = 0;
  logic boundary_strobe;

`ifndef BEDROCK_TB_NO_PEEK
  assign boundary_strobe = `BEDROCK_TB_TIMING_GEN.boundary_o;
`else
  assign boundary_strobe = 1'b0;
`endif

  // State S0..S29 that starts after edge edge_index (S0: the edge was a boundary)
  function automatic int unsigned state_after(longint unsigned edge_index);
    return int'((edge_index % MC_STATES + MC_STATES - boundary_ref % MC_STATES) % MC_STATES);
  endfunction

  function automatic bit is_boundary(longint unsigned edge_index);
    return phase_locked && state_after(edge_index) == 0;
  endfunction

  // The first boundary edge at or after edge_index
  function automatic longint unsigned boundary_at_or_after(longint unsigned edge_index);
    int unsigned state = state_after(edge_index);
    return (state == 0) ? edge_index : edge_index + MC_STATES - state;
  endfunction

  always @(posedge xtal_clk) begin
    if (xtal_edges > 0 && (tracker_falls != xtal_edges || pad_check_falls != xtal_edges)) begin
      $fatal(1, "CHECK FAILED at %0t ps: %0d and %0d xtal_clk falling edges seen for %0d rising",
             $realtime, tracker_falls, pad_check_falls, xtal_edges);
    end
    xtal_edges++;
    xtal_edge_time = $realtime;
    if (xtal_edges > watchdog_edges) $fatal(1, "watchdog: %0d xtal_clk edges", watchdog_edges);
  end

  bit powered = 0;  // RESET has been asserted once: before that the pins mean nothing

  // A RESET pulse may be shorter than a clock: ALE cut short by it is no fault
  always @(posedge reset) begin
    powered = 1;
    phase_locked = 0;
    run_cycles = 0;
    ale_q = 1'b0;
    ale_high = 0;
  end

  always @(negedge xtal_clk) begin
    if (xtal_edges > 0) tracker_falls++;
    if (reset || !powered) begin
      ale_q = 1'b0;
    end else begin
      if (boundary_strobe === 1'b1) begin
        if (phase_locked) check(is_boundary(xtal_edges + 1), "boundary strobe off the grid");
        boundary_ref = xtal_edges + 1;
        phase_locked = 1;
      end
      if (ale === 1'b1 && ale_q !== 1'b1) begin
        if (phase_locked) check(is_boundary(xtal_edges), "ALE rose off the machine-cycle grid");
        else begin
          boundary_ref = xtal_edges;
          phase_locked = 1;
        end
        run_cycles++;
        cycle_boundary = xtal_edges;
        cycle_time = xtal_edge_time;
        ale_high = 1;
        ->cycle_start;
      end else if (ale === 1'b1) begin
        ale_high++;
      end else if (ale_q === 1'b1) begin
        checks++;
        if (ale_high != S_ALE_LAST + 1) check(0, $sformatf("ALE high for %0d xtal_clk", ale_high));
      end
      checks++;
      if ($isunknown(ale)) check(0, "ALE unknown");
      ale_q = ale;
    end
  end

  // -----------------------------------------------------------------------------------------
  // Pads: a 0 drives low, a 1 is released; P0 is open-drain. On P1 and P2 a bit that was driven
  // low and returns to 1 may drive 1 for the strong pull-up pulse, at most STRONG_PULLUP_CLKS
  // xtal_clk (P20-P23 follow the expander while one runs, so tests with expander instructions
  // clear pad_check_p2_low)
  // -----------------------------------------------------------------------------------------
  bit pad_check = 1;
  bit pad_check_p2_low = 1;
  int unsigned strong_clks[2][DATA_W];
  bit driven_low_q[2][DATA_W];
  longint unsigned strong_pulses = 0;

  function automatic bit quasi_pad_ok(int unsigned port, int unsigned bit_index, logic value,
                                      logic enable);
    if (value === 1'b0 && enable === 1'b1) begin
      strong_clks[port][bit_index]  = 0;
      driven_low_q[port][bit_index] = 1;
      return 1;
    end
    if (value === 1'b1 && enable === 1'b0) begin
      strong_clks[port][bit_index]  = 0;
      driven_low_q[port][bit_index] = 0;
      return 1;
    end
    if (value === 1'b1 && enable === 1'b1) begin
      if (strong_clks[port][bit_index] == 0) begin
        if (!driven_low_q[port][bit_index]) return 0;
        strong_pulses++;
      end
      strong_clks[port][bit_index]++;
      driven_low_q[port][bit_index] = 0;
      return strong_clks[port][bit_index] <= STRONG_PULLUP_CLKS;
    end
    return 0;
  endfunction

  always @(negedge xtal_clk) begin
    bit ok;
    if (xtal_edges > 0) pad_check_falls++;
    if (!reset && powered && pad_check) begin
      checks++;
      ok = (p0_oe === ~p0);
      for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
        if (!quasi_pad_ok(0, bit_index, p1[bit_index], p1_oe[bit_index])) ok = 0;
        if (bit_index >= 4 || pad_check_p2_low) begin
          if (!quasi_pad_ok(1, bit_index, p2[bit_index], p2_oe[bit_index])) ok = 0;
        end else begin
          strong_clks[1][bit_index]  = 0;
          driven_low_q[1][bit_index] = (p2[bit_index] === 1'b0);
        end
      end
      if (!ok) begin
        check(0, $sformatf(
              "pad drive enables %02h %02h %02h for ports %02h %02h %02h",
              p0_oe,
              p1_oe,
              p2_oe,
              p0,
              p1,
              p2
              ));
      end
    end else begin
      foreach (strong_clks[i, j]) begin
        strong_clks[i][j]  = 0;
        driven_low_q[i][j] = 0;
      end
    end
  end

  function automatic bit pins_idle();
    return p0 === 8'hFF && p1 === 8'hFF && p2 === 8'hFF && p0_oe === 8'h00 && p1_oe === 8'h00 &&
        p2_oe === 8'h00 && ale === 1'b0 && prog_strobe === 1'b1;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Responses: split by source, each checked for legal codes
  // -----------------------------------------------------------------------------------------
  bedrock_tb_loader_model loader_model = new(T1_FILT_MAX);
  rsp_beat_t cfg_rsp_q[$];
  rsp_beat_t prog_rsp_q[$];
  realtime cfg_rsp_time_q[$];
  realtime prog_rsp_time_q[$];
  longint unsigned cfg_rsp_count = 0;
  longint unsigned prog_rsp_count = 0;

  initial begin
    rsp_beat_t rsp;
    realtime   rsp_time;
    forever begin
      u_rsp_sink.get(rsp, rsp_time);
      check(rsp.status inside {ST_OK, ST_RESERVED, ST_RANGE, ST_COMMAND, ST_NOT_HELD}, $sformatf(
            "response status %0d undefined", rsp.status));
      // Read data and ECC status only in an OK prog response; ECC status 3 is never produced
      check(
          rsp.ecc != 2'd3 && ((rsp.source == SRC_PROG && rsp.status == ST_OK) ||
                                (rsp.rdata == '0 && rsp.ecc == ECC_CLEAN)),
          $sformatf("response read data %s", bedrock_tb_loader_model::text(rsp)));
      if (rsp.source == SRC_PROG) begin
        check(rsp.command == '0 && rsp.status inside {ST_OK, ST_NOT_HELD}, $sformatf(
              "prog response %s", rsp_text(rsp)));
        prog_rsp_q.push_back(rsp);
        prog_rsp_time_q.push_back(rsp_time);
        prog_rsp_count++;
      end else begin
        check(rsp.addr == '0 && rsp.status != ST_NOT_HELD, $sformatf(
              "cfg response %s", rsp_text(rsp)));
        cfg_rsp_q.push_back(rsp);
        cfg_rsp_time_q.push_back(rsp_time);
        cfg_rsp_count++;
      end
    end
  end

  task automatic cfg_send(cfg_beat_t beat);
    u_cfg_src.push(beat);
  endtask

  task automatic cfg_recv(output rsp_beat_t rsp);
    while (cfg_rsp_q.size() == 0) @(posedge sys_clk);
    rsp = cfg_rsp_q.pop_front();
    void'(cfg_rsp_time_q.pop_front());
  endtask

  task automatic prog_recv(output rsp_beat_t rsp);
    while (prog_rsp_q.size() == 0) @(posedge sys_clk);
    rsp = prog_rsp_q.pop_front();
    void'(prog_rsp_time_q.pop_front());
  endtask

  // One cfg request with its response checked against the loader model
  task automatic cfg_request(cfg_beat_t beat, output rsp_beat_t rsp);
    bedrock_tb_loader_model::rsp_expect_t expected;
    expected = loader_model.cfg_expect(beat);
    cfg_send(beat);
    cfg_recv(rsp);
    check(bedrock_tb_loader_model::agrees(rsp, expected), $sformatf(
          "cfg %08h: response %s, expected %s",
          beat,
          bedrock_tb_loader_model::text(
              rsp
          ),
          bedrock_tb_loader_model::text(
              expected.rsp
          )
          ));
  endtask

  task automatic cfg_command(logic [CMD_W-1:0] command);
    rsp_beat_t rsp;
    cfg_request(make_cfg(command), rsp);
  endtask

  task automatic cfg_write(logic [DATA_W-1:0] t1_filt, logic [DATA_W-1:0] p0_pullup);
    rsp_beat_t rsp;
    cfg_request(make_cfg(CMD_WRITE, '0, t1_filt, p0_pullup), rsp);
  endtask

  task automatic hold();
    cfg_command(CMD_HOLD);
  endtask

  task automatic run();
    cfg_command(CMD_RUN);
  endtask

  // -----------------------------------------------------------------------------------------
  // Program load. pm_expect mirrors what program memory must hold (X: never written).
  // -----------------------------------------------------------------------------------------
  logic [DATA_W-1:0] pm_expect[PROG_WORDS];

  initial foreach (pm_expect[i]) pm_expect[i] = 'x;

  // Sends prog beats (WRITE or READ), all pipelined, and checks every response in order
  // against the model
  task automatic prog_words(prog_beat_t beats[$]);
    bedrock_tb_loader_model::rsp_expect_t expected[$];
    rsp_beat_t rsp;
    bit written;
    foreach (beats[i]) begin
      expected.push_back(loader_model.prog_expect(beats[i], written));
      if (written) pm_expect[beats[i].addr] = beats[i].data;
      u_prog_src.push(beats[i]);
    end
    foreach (expected[i]) begin
      prog_recv(rsp);
      check(bedrock_tb_loader_model::agrees(rsp, expected[i]), $sformatf(
            "prog %0d %03h: response %s, expected %s",
            beats[i].op,
            beats[i].addr,
            bedrock_tb_loader_model::text(
                rsp
            ),
            bedrock_tb_loader_model::text(
                expected[i].rsp
            )
            ));
    end
  endtask

  // HOLD, every present word of the image, then RUN when run_after is set
  task automatic load_image(bedrock_tb_image image, bit run_after = 1);
    prog_beat_t beats[$];
    hold();
    foreach (image.present[i]) begin
      if (image.present[i])
        beats.push_back('{op: PROG_WRITE, addr: PC_W'(i), data: image.word[i]});
    end
    prog_words(beats);
    if (run_after) run();
  endtask

  task automatic load_hex(string name, bit run_after = 1);
    bedrock_tb_image image = new();
    image.load_hex(name);
    load_image(image, run_after);
  endtask

  // Timing-free read of a program memory word through the memory model
  function automatic logic [DATA_W-1:0] pm_peek(int unsigned addr);
`ifndef BEDROCK_TB_NO_PEEK
    return `BEDROCK_TB_PROGMEM_ARRAY[addr][DATA_W-1:0];
`else
    return 'x;
`endif
  endfunction

  // The whole stored word, check bits included
  function automatic logic [PM_WORD_W-1:0] pm_peek_word(int unsigned addr);
`ifndef BEDROCK_TB_NO_PEEK
    return `BEDROCK_TB_PROGMEM_ARRAY[addr][PM_WORD_W-1:0];
`else
    return 'x;
`endif
  endfunction

  // Error injection and test set-up: a stored word replaced, check bits included
  function automatic void pm_poke_word(int unsigned addr, logic [PM_WORD_W-1:0] word);
`ifndef BEDROCK_TB_NO_PEEK
    `BEDROCK_TB_PROGMEM_ARRAY[addr] = {
      {($bits(`BEDROCK_TB_PROGMEM_ARRAY[addr]) - PM_WORD_W) {1'b0}}, word
    };
`endif
  endfunction

  // The configuration in effect: the P0 pull-up pins and, timing only, the T1 filter length
  // the loader hands to the core
  function automatic config_t cfg_seen();
    config_t now;
    now.p0_pullup = p0_pullup;
`ifndef BEDROCK_TB_NO_PEEK
    now.t1_filt = `BEDROCK_TB_LOADER.cfg_o.t1_filt;
`else
    now.t1_filt = 'x;
`endif
    return now;
  endfunction

  // -----------------------------------------------------------------------------------------
  // Events
  // -----------------------------------------------------------------------------------------
  task automatic evt_get(output evt_beat_t beat, output realtime beat_time);
    u_evt_sink.get(beat, beat_time);
    check(beat.kind <= EVT_KIND_LAST, $sformatf("reserved event kind %s", evt_text(beat)));
  endtask

  // -----------------------------------------------------------------------------------------
  // Power-up: clock periods from +xtal_ps, +conv_ps, +sys_ps; RESET released at a random time
  // -----------------------------------------------------------------------------------------
  initial begin
    int unsigned period_ps;
    if ($value$plusargs("xtal_ps=%d", period_ps)) u_xtal_gen.set_period(period_ps);
    if ($value$plusargs("conv_ps=%d", period_ps)) u_conv_gen.set_period(period_ps);
    if ($value$plusargs("sys_ps=%d", period_ps)) u_sys_gen.set_period(period_ps);
    u_reset_drv.release_after($urandom_range(40_000, 10_000));
  end

  // -----------------------------------------------------------------------------------------
  // Response credits, when credit_check is set: the cfg and prog requests accepted and not yet
  // answered on cfg_rsp never exceed RSP_DEPTH, and the readies of an edge come from the count
  // after the edge before (no more acceptances than credits free then); the most seen is kept
  // -----------------------------------------------------------------------------------------
  bit credit_check = 0;
  int unsigned credits_used = 0;
  int unsigned credits_used_max = 0;

  // A RESET pulse between two sys_clk edges still clears the count (assertion is asynchronous)
  always @(posedge reset) credits_used = 0;

  always @(posedge sys_clk) begin
    int unsigned accepts;
    if (reset || !powered) begin
      credits_used = 0;
    end else begin
      accepts = int'(cfg_valid && cfg_ready) + int'(prog_valid && prog_ready);
      if (credit_check)
        check(
            credits_used + accepts <= RSP_DEPTH, $sformatf(
            "%0d requests accepted with %0d of %0d credits in use", accepts, credits_used, RSP_DEPTH
            ));
      credits_used += accepts;
      credits_used -= int'(cfg_rsp_valid && cfg_rsp_ready);
      if (credits_used > credits_used_max) credits_used_max = credits_used;
      if (credit_check)
        check(credits_used <= RSP_DEPTH, $sformatf(
              "%0d requests without a response, RSP_DEPTH %0d", credits_used, RSP_DEPTH));
    end
  end

  task automatic reset_pulse(int unsigned width_ps);
    u_reset_drv.pulse(width_ps);
    loader_model.reset();
  endtask

  // Waits for the RESET release and the domains' synchronizers, then for a checked READ
  task automatic wait_ready();
    rsp_beat_t rsp;
    while (!powered || reset) @(posedge sys_clk);
    repeat (2 * SYNC_STAGES + 4) @(posedge sys_clk);
    cfg_request(make_cfg(CMD_READ), rsp);
  endtask

  // Every accepted cfg and prog beat has had exactly one response (no RESET in between)
  task automatic check_responses_complete(int unsigned settle_ps = 200_000);
    #(settle_ps);
    check(u_cfg_src.accepted == cfg_rsp_count, $sformatf(
          "%0d cfg beats accepted, %0d responses", u_cfg_src.accepted, cfg_rsp_count));
    check(u_prog_src.accepted == prog_rsp_count, $sformatf(
          "%0d prog beats accepted, %0d responses", u_prog_src.accepted, prog_rsp_count));
  endtask
endmodule
