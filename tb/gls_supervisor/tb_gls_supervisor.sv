// Gate-level test of a bedrock_supervisor netlist in Icarus Verilog with the ASAP7 cell models
// (zero delay): every input and flop at X, reset values at once, then configuration over APB,
// ALE at a good period, ALE stopped: the stall's reset request, cause and interrupt checked
// edge by edge against the supervisor's specification.
`timescale 1ps / 1ps
module tb_gls_supervisor;
  localparam int unsigned SYNC_STAGES = 2;  // the netlist's default (specification section 2)

  localparam int unsigned CLK_PERIOD_PS = 3333;  // 300 MHz reference clock
  localparam int unsigned PRE_RESET_CLKS = 8;  // clocks with every input and flop at X
  localparam int unsigned RESET_CLKS = 8;  // reset held; the inputs turn known halfway
  localparam int unsigned SETTLE_CLKS = 8;  // after the release: the reset synchronizer, margin
  localparam int unsigned KNOWN_CLKS = 64;  // clocks the outputs must stay known and at reset
  localparam int unsigned GAP_CLKS = 2;  // idle clocks after each transfer
  // After reset_i rises: the reset acts at once, so the outputs are checked before any edge
  localparam int unsigned RESET_CHECK_PS = CLK_PERIOD_PS / 8;
  localparam longint unsigned WATCHDOG_CLKS = 2000;

  // ALE as the MCU makes it at f_xtal = f_clk: high 6 of every 30 periods (section 4)
  localparam int unsigned ALE_PERIOD_CLKS = 30;
  localparam int unsigned ALE_HIGH_CLKS = 6;
  localparam int unsigned ALE_PULSES = 8;

  // Register offsets and fields (section 7)
  localparam logic [11:0] ADDR_CTRL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_CAUSE = 12'h008;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h00C;
  localparam logic [11:0] ADDR_FAULT_COUNT = 12'h010;
  localparam logic [11:0] ADDR_LAST_PERIOD = 12'h014;
  localparam logic [11:0] ADDR_CLK_WINDOW = 12'h020;
  localparam logic [11:0] ADDR_CLK_FAULTS = 12'h024;
  localparam logic [11:0] ADDR_STALL = 12'h028;
  localparam logic [11:0] ADDR_PULSE_LEN = 12'h034;
  localparam logic [31:0] CTRL_ENABLE = 32'h1;
  localparam logic [31:0] CTRL_CLK_EN = 32'h2;
  localparam logic [31:0] CTRL_STALL_EN = 32'h4;
  localparam logic [31:0] STATE_WAIT_ALE = 32'd1;
  localparam logic [31:0] STATE_ARMED = 32'd2;
  localparam logic [31:0] STATUS_CFG_PENDING = 32'h4;
  localparam logic [31:0] CAUSE_STALL = 32'h2;
  localparam logic [31:0] PERIOD_VALID = 32'h1_0000;

  // The configuration: the window of the example of section 6, a stall after 64 clocks, the
  // shortest reset request, an interrupt on a stall
  localparam int unsigned CLK_MIN = 28;
  localparam int unsigned CLK_MAX = 32;
  localparam int unsigned CLK_FAULTS = 4;
  localparam int unsigned STALL = 64;
  localparam int unsigned PULSE_LEN = 8;
  localparam int unsigned PULSE_LEN_TOO_SHORT = 7;  // below the legal 8..65535

  localparam int unsigned CONTROLS = 4;  // the first four outputs below
  localparam int unsigned OUTPUTS = 5;

  logic clk = 1'b0;
  logic reset_i = 1'bx;
  logic ale_i = 1'bx;
  logic kick_i = 1'bx;
  logic psel_i = 1'bx;
  logic penable_i = 1'bx;
  logic pwrite_i = 1'bx;
  logic [11:0] paddr_i = 'x;
  logic [31:0] pwdata_i = 'x;
  logic [3:0] pstrb_i = 'x;
  logic [2:0] pprot_i = 'x;
  wire [31:0] prdata_o;
  wire pready_o;
  wire pslverr_o;
  wire reset_req_o;
  wire irq_o;

  bedrock_supervisor dut (
      .clk_i      (clk),
      .reset_i    (reset_i),
      .ale_i      (ale_i),
      .kick_i     (kick_i),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .reset_req_o(reset_req_o),
      .irq_o      (irq_o)
  );

  longint unsigned checks = 0;
  longint unsigned edges = 0;  // rising clk_i edges so far
  string phase = "reset";

  // Expected outputs after the last edge, from the specification; prdata_o is checked where
  // the specification gives it (reads, refusals, outside an access phase)
  logic [31:0] exp_prdata;
  bit prdata_given;
  logic exp_pready;
  logic exp_pslverr;
  logic exp_reset_req;
  logic exp_irq;

  // ALE source, driven from tick(): ALE_PULSES whole pulses, each rise driven in the period
  // before its capture edge C
  bit ale_run = 1'b0;
  int unsigned ale_rises = 0;
  int unsigned ale_clock = 0;
  longint unsigned ale_capture[ALE_PULSES];

  task automatic fail(input string reason);
    $display("TEST FAILED at edge %0d (%0s): %0s", edges, phase, reason);
    $fatal(1, "%0s", reason);
  endtask

  initial begin
    #(CLK_PERIOD_PS / 3);
    forever begin
      clk = 1'b1;
      #(CLK_PERIOD_PS / 2);
      clk = 1'b0;
      #(CLK_PERIOD_PS - CLK_PERIOD_PS / 2);
    end
  end

  always @(posedge clk) begin
    edges++;
    if (edges > WATCHDOG_CLKS) fail($sformatf("watchdog: %0d clk_i edges", edges));
  end

  function automatic string output_name(input int unsigned index);
    case (index)
      0: return "pready_o";
      1: return "pslverr_o";
      2: return "reset_req_o";
      3: return "irq_o";
      default: return "prdata_o";
    endcase
  endfunction

  function automatic logic [31:0] output_value(input int unsigned index);
    case (index)
      0: return 32'(pready_o);
      1: return 32'(pslverr_o);
      2: return 32'(reset_req_o);
      3: return 32'(irq_o);
      default: return prdata_o;
    endcase
  endfunction

  function automatic logic [31:0] expected_value(input int unsigned index);
    case (index)
      0: return 32'(exp_pready);
      1: return 32'(exp_pslverr);
      2: return 32'(exp_reset_req);
      3: return 32'(exp_irq);
      default: return exp_prdata;
    endcase
  endfunction

  // Every output compared with its expected value after the last edge; an expectation with
  // unknown bits is a bench error, since !== would let it match an unknown output
  task automatic compare_outputs();
    logic [31:0] got;
    logic [31:0] want;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      got  = output_value(i);
      want = expected_value(i);
      checks++;
      if (i == OUTPUTS - 1 && !prdata_given) begin
        if ($isunknown(got)) fail($sformatf("prdata_o = %h has unknown bits", got));
      end else if ($isunknown(want)) begin
        fail($sformatf("expected %0s = %h has unknown bits", output_name(i), want));
      end else if (got !== want) begin
        fail($sformatf("%0s = %h, expected %h", output_name(i), got, want));
      end
    end
  endtask

  // ALE for the next edge, from the same thread as every other input
  task automatic drive_ale();
    if (ale_run && (ale_rises < ALE_PULSES || ale_clock != 0)) begin
      if (ale_clock == 0) begin
        ale_i = 1'b1;
        ale_capture[ale_rises] = edges + 1;
        ale_rises++;
      end else if (ale_clock == ALE_HIGH_CLKS) begin
        ale_i = 1'b0;
      end
      ale_clock = (ale_clock + 1) % ALE_PERIOD_CLKS;
    end
  endtask

  // One clock: to the next falling edge, where every output shows the last rising edge's
  // result and every input driven stands for the next one; then all outputs compared and ALE
  // driven for the next edge
  task automatic tick();
    @(negedge clk);
    compare_outputs();
    drive_ale();
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) tick();
  endtask

  // ---------------------------------------------------------------------------------------
  // APB4 transfers (section 7, APB timing): pready_o, pslverr_o and prdata_o registered at the
  // setup edge, a write applied at the access edge; expectations for the access edge are set
  // between apb_setup and apb_access
  // ---------------------------------------------------------------------------------------
  `include "gls_common/gls_apb_tasks.svh"

  // ---------------------------------------------------------------------------------------
  // Reset from X
  // ---------------------------------------------------------------------------------------
  // Reset values (sections 3, 7): no request, no interrupt, APB outputs 0
  task automatic expect_reset_state();
    exp_prdata = '0;
    prdata_given = 1'b1;
    exp_pready = 1'b0;
    exp_pslverr = 1'b0;
    exp_reset_req = 1'b0;
    exp_irq = 1'b0;
  endtask

  `include "gls_common/gls_x_start_tasks.svh"

  task automatic reset_from_x();
    longint unsigned edges_at_reset;
    repeat (PRE_RESET_CLKS) @(negedge clk);
    check_unknown_before_reset();
    expect_reset_state();
    // Off the clock edges: the reset acts at once (section 3), checked before the next edge
    #(CLK_PERIOD_PS / 4);
    reset_i = 1'b1;
    edges_at_reset = edges;
    #(RESET_CHECK_PS);
    phase = "reset asserted";
    if (edges != edges_at_reset) fail("a clock edge passed before the check of reset at once");
    compare_outputs();
    $display("reset at once: every output at its reset value %0d ps after reset_i rose, before %0s",
             RESET_CHECK_PS, "any clock edge");
    repeat (RESET_CLKS / 2) @(negedge clk);
    // The controls turn known halfway; the other APB inputs stay unknown between transfers
    apb_bus_idle();
    ale_i  = 1'b0;
    kick_i = 1'b0;
    repeat (RESET_CLKS / 2 - 1) @(negedge clk);
    phase = "in reset";
    tick();
    #(CLK_PERIOD_PS / 4);
    reset_i = 1'b0;
    phase   = "after reset";
    idle(SETTLE_CLKS);
  endtask

  task automatic check_known();
    int unsigned known_controls;
    int unsigned known;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      checks++;
      if ($isunknown(output_value(i))) fail({output_name(i), " unknown after reset"});
    end
    idle(KNOWN_CLKS);
    known_controls = known_outputs(CONTROLS);
    known = known_outputs(OUTPUTS);
    $display("control outputs known after reset, each at its reset value over %0d clocks:",
             KNOWN_CLKS);
    for (int unsigned i = 0; i < CONTROLS; i++)
      $display("  %-11s = %0h", output_name(i), output_value(i));
    $display("data outputs known at their reset values: prdata_o");
    $display("outputs known after reset: %0d of %0d control outputs, %0d of %0d outputs",
             known_controls, CONTROLS, known, OUTPUTS);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed scenario
  // ---------------------------------------------------------------------------------------
  task automatic run_directed();
    longint unsigned decision;
    phase = "reset values";
    apb_read(ADDR_CTRL, 32'h0);
    apb_read(ADDR_STATUS, 32'h0);
    apb_read(ADDR_CLK_WINDOW, 32'hFFFF_0000);
    apb_read(ADDR_STALL, 32'h0000_FFFF);
    apb_read(ADDR_PULSE_LEN, 32'h0000_0100);
    apb_read(ADDR_LAST_PERIOD, 32'h0);

    phase = "configuration";
    apb_write(ADDR_CLK_WINDOW, {16'(CLK_MAX), 16'(CLK_MIN)}, 1'b0);
    apb_write(ADDR_CLK_FAULTS, 32'(CLK_FAULTS), 1'b0);
    apb_write(ADDR_STALL, 32'(STALL), 1'b0);
    apb_write(ADDR_PULSE_LEN, 32'(PULSE_LEN_TOO_SHORT), 1'b1);
    apb_write(ADDR_PULSE_LEN, 32'(PULSE_LEN), 1'b0);
    apb_write(ADDR_IRQ_EN, CAUSE_STALL, 1'b0);
    apb_read(ADDR_STATUS, STATUS_CFG_PENDING);
    apb_read(ADDR_PULSE_LEN, 32'(PULSE_LEN));
    phase = "commit";
    apb_write(ADDR_CTRL, CTRL_ENABLE | CTRL_CLK_EN | CTRL_STALL_EN, 1'b0);
    apb_read(ADDR_STATUS, STATE_WAIT_ALE);
    apb_read(ADDR_CTRL, CTRL_ENABLE | CTRL_CLK_EN | CTRL_STALL_EN);

    // ALE at 30 clocks, inside the window: armed at the first take, every period measured
    phase   = "ALE running";
    ale_run = 1'b1;
    while (ale_rises < 3) tick();
    apb_read(ADDR_STATUS, STATE_ARMED);
    apb_read(ADDR_LAST_PERIOD, PERIOD_VALID | 32'(ALE_PERIOD_CLKS));

    // ALE stops after its last rise: the stall is decided at C + S + STALL + 1 of that rise's
    // capture edge C (section 6); the request lasts PULSE_LEN clocks, the cause and the
    // interrupt stay
    phase = "ALE stopped";
    while (ale_rises < ALE_PULSES) tick();
    decision = ale_capture[ALE_PULSES-1] + SYNC_STAGES + STALL + 1;
    while (edges < decision + PULSE_LEN + 4) begin
      if (edges + 1 == decision) begin
        exp_reset_req = 1'b1;
        exp_irq = 1'b1;
      end
      if (edges + 1 == decision + PULSE_LEN) exp_reset_req = 1'b0;
      tick();
    end
    phase = "after the request";
    apb_read(ADDR_CAUSE, CAUSE_STALL);
    apb_read(ADDR_FAULT_COUNT, 32'd1);
    apb_read(ADDR_STATUS, STATE_WAIT_ALE);
    apb_read(ADDR_LAST_PERIOD, PERIOD_VALID | 32'(ALE_PERIOD_CLKS));
    // Writing 1 clears the cause at the access edge, and the interrupt with it
    phase = "cause cleared";
    apb_setup(1'b1, ADDR_CAUSE, CAUSE_STALL, 1'b0, '0);
    exp_irq = 1'b0;
    apb_access();
    apb_read(ADDR_CAUSE, 32'h0);
    $display("directed: reset values read, configuration committed, %0d ALE periods of %0d,",
             ALE_PULSES - 1, ALE_PERIOD_CLKS);
    $display("  stall decided at edge %0d (last ALE capture %0d), request %0d clocks, cause",
             decision, ale_capture[ALE_PULSES-1], PULSE_LEN);
    $display("  and interrupt cleared");
  endtask

  initial begin
    reset_from_x();
    check_known();
    run_directed();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
