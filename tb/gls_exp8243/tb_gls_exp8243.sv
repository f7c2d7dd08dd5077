// Gate-level test of a bedrock_exp8243 netlist in Icarus Verilog with the ASAP7 cell models
// (zero delay, pad loopbacks a quarter period): every input and flop at X, reset values at once,
// then write, OR, AND, read and a short PROG pulse on the pins, the bus unknown outside its
// capture windows, checked edge by edge against the specification (sections 6, 7 and 9).
`timescale 1ps / 1ps
module tb_gls_exp8243;
  // Defaults of the netlist's parameters (specification section 3)
  localparam int unsigned SYNC_STAGES = 2;
  localparam int unsigned PROG_MIN_LOW = 8;
  localparam int unsigned READ_DELAY = 15;

  localparam int unsigned CLK_PERIOD_PS = 3333;  // 300 MHz (section 2)
  localparam int unsigned PRE_RESET_CLKS = 8;  // clocks with every input and flop at X
  localparam int unsigned RESET_CLKS = 8;  // reset held; the inputs turn known halfway
  // After the release: SYNC_STAGES edges in the reset synchronizer, with a margin
  localparam int unsigned SETTLE_CLKS = 8;
  localparam int unsigned KNOWN_CLKS = 64;  // clocks the outputs must stay known and at reset
  localparam longint unsigned WATCHDOG_CLKS = 2000;
  // The expander's own pad drive back at its inputs, so that no input changes at a clock edge
  localparam int unsigned PAD_DELAY_PS = CLK_PERIOD_PS / 4;
  // After reset_i rises: the reset acts at once, so the outputs are checked before any edge
  localparam int unsigned RESET_CHECK_PS = CLK_PERIOD_PS / 8;

  // The MCU's expander sequence (section 5) at f_clk = f_xtal, so one X is one clk_i period
  localparam int unsigned CMD_SETUP_CLKS = 5;  // CS low 5 X before PROG falls
  localparam int unsigned PROG_LOW_CLKS = 31;  // PROG low 31 X
  localparam int unsigned BUS_HOLD_CLKS = 9;  // CS held 9 X after the rise
  // The MCU's bus is known only in the capture windows of section 6's setup/hold rule: from
  // one period before PROG's fall (command) or rise (write data) until 2 T after it
  localparam int unsigned BUS_SETUP_CLKS = 1;
  localparam int unsigned BUS_WINDOW_CLKS = 2;
  localparam int unsigned PULSE_GAP_CLKS = 29;  // PROG high at least 29 X between pulses
  // A PROG low below (PROG_MIN_LOW - 2) periods is always ignored and recorded (section 9)
  localparam int unsigned SHORT_LOW_CLKS = 4;
  localparam int unsigned CLEAR_CLKS = 4;  // short_prog_clear_i high

  localparam logic [1:0] CODE_READ = 2'd0;
  localparam logic [1:0] CODE_WRITE = 2'd1;
  localparam logic [1:0] CODE_OR = 2'd2;
  localparam logic [1:0] CODE_AND = 2'd3;
  localparam logic [1:0] PORT_P4 = 2'd0;
  localparam logic [1:0] PORT_P5 = 2'd1;
  localparam logic [1:0] PORT_P6 = 2'd2;

  localparam int unsigned CONTROLS = 6;  // the first six outputs below: drive enables, status
  localparam int unsigned OUTPUTS = 11;

  logic clk = 1'b0;
  logic reset_i = 1'bx;
  logic prog_i = 1'bx;
  logic cs_ni = 1'bx;
  logic short_prog_clear_i = 1'bx;
  logic [3:0] mcu_bus = 4'hx;  // what the MCU shows on P23:P20, unknown outside the windows
  logic [3:0] ext_q[4];  // levels a peripheral gives each port's pins while the port is released
  wire [3:0] bus_i;
  wire [3:0] bus_o;
  wire bus_oe_o;
  wire [3:0] port_o[4];
  wire [3:0] port_oe_o[4];
  wire [3:0] port_i[4];
  wire short_prog_o;
  // The expander's outputs as its pads show them, PAD_DELAY_PS after each edge
  wire [3:0] bus_o_pad;
  wire bus_oe_pad;
  wire [3:0] port_o_pad[4];
  wire [3:0] port_oe_pad[4];

  // Pads: the expander's drive wins where it is enabled, the other side shows otherwise
  assign #(PAD_DELAY_PS) bus_o_pad = bus_o;
  assign #(PAD_DELAY_PS) bus_oe_pad = bus_oe_o;
  assign bus_i = bus_oe_pad ? bus_o_pad : mcu_bus;
  for (genvar p = 0; p < 4; p++) begin : gen_pads
    assign #(PAD_DELAY_PS) port_o_pad[p]  = port_o[p];
    assign #(PAD_DELAY_PS) port_oe_pad[p] = port_oe_o[p];
    for (genvar b = 0; b < 4; b++) begin : gen_bits
      assign port_i[p][b] = port_oe_pad[p][b] ? port_o_pad[p][b] : ext_q[p][b];
    end
  end

  bedrock_exp8243 dut (
      .clk_i             (clk),
      .reset_i           (reset_i),
      .prog_i            (prog_i),
      .cs_ni             (cs_ni),
      .bus_i             (bus_i),
      .bus_o             (bus_o),
      .bus_oe_o          (bus_oe_o),
      .p4_o              (port_o[0]),
      .p4_oe_o           (port_oe_o[0]),
      .p4_i              (port_i[0]),
      .p5_o              (port_o[1]),
      .p5_oe_o           (port_oe_o[1]),
      .p5_i              (port_i[1]),
      .p6_o              (port_o[2]),
      .p6_oe_o           (port_oe_o[2]),
      .p6_i              (port_i[2]),
      .p7_o              (port_o[3]),
      .p7_oe_o           (port_oe_o[3]),
      .p7_i              (port_i[3]),
      .short_prog_o      (short_prog_o),
      .short_prog_clear_i(short_prog_clear_i)
  );

  longint unsigned checks = 0;
  longint unsigned edges = 0;  // rising clk_i edges so far
  string phase = "reset";

  // Expected outputs after the last edge, from the specification
  logic [3:0] exp_latch[4];
  logic [3:0] exp_oe[4];
  logic [3:0] exp_bus;
  logic exp_bus_oe;
  logic exp_short;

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

  // The outputs by name and value; the first CONTROLS are the control outputs
  function automatic string output_name(input int unsigned index);
    case (index)
      0: return "bus_oe_o";
      1: return "p4_oe_o";
      2: return "p5_oe_o";
      3: return "p6_oe_o";
      4: return "p7_oe_o";
      5: return "short_prog_o";
      6: return "bus_o";
      7: return "p4_o";
      8: return "p5_o";
      9: return "p6_o";
      default: return "p7_o";
    endcase
  endfunction

  function automatic logic [3:0] output_value(input int unsigned index);
    case (index)
      0: return 4'(bus_oe_o);
      1: return port_oe_o[0];
      2: return port_oe_o[1];
      3: return port_oe_o[2];
      4: return port_oe_o[3];
      5: return 4'(short_prog_o);
      6: return bus_o;
      7: return port_o[0];
      8: return port_o[1];
      9: return port_o[2];
      default: return port_o[3];
    endcase
  endfunction

  function automatic logic [3:0] expected_value(input int unsigned index);
    case (index)
      0: return 4'(exp_bus_oe);
      1: return exp_oe[0];
      2: return exp_oe[1];
      3: return exp_oe[2];
      4: return exp_oe[3];
      5: return 4'(exp_short);
      6: return exp_bus;
      7: return exp_latch[0];
      8: return exp_latch[1];
      9: return exp_latch[2];
      default: return exp_latch[3];
    endcase
  endfunction

  // Every output compared with its expected value after the last edge; an expectation with
  // unknown bits is a bench error, since !== would let it match an unknown output
  task automatic compare_outputs();
    logic [3:0] got;
    logic [3:0] want;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      got  = output_value(i);
      want = expected_value(i);
      checks++;
      if ($isunknown(want))
        fail($sformatf("expected %0s = %b has unknown bits", output_name(i), want));
      if (got !== want) fail($sformatf("%0s = %b, expected %b", output_name(i), got, want));
    end
  endtask

  // One clock: to the next falling edge, where every output shows the last rising edge's
  // result and every input driven stands for the next one; then all outputs compared
  task automatic tick();
    @(negedge clk);
    compare_outputs();
  endtask

  // Reset state (section 2): latches 0000, ports inputs, bus released, status 0
  task automatic expect_reset_state();
    foreach (exp_latch[p]) begin
      exp_latch[p] = 4'h0;
      exp_oe[p] = 4'h0;
    end
    exp_bus = 4'h0;
    exp_bus_oe = 1'b0;
    exp_short = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset from X
  // ---------------------------------------------------------------------------------------
  `include "gls_common/gls_x_start_tasks.svh"

  task automatic reset_from_x();
    longint unsigned edges_at_reset;
    repeat (PRE_RESET_CLKS) @(negedge clk);
    check_unknown_before_reset();
    expect_reset_state();
    // Off the clock edges: the reset acts at once (section 2), checked before the next edge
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
    // The pins take their idle levels while reset holds: PROG and CS high; the bus stays
    // unknown outside the windows
    prog_i = 1'b1;
    cs_ni = 1'b1;
    short_prog_clear_i = 1'b0;
    ext_q[0] = 4'hA;
    ext_q[1] = 4'h5;
    ext_q[2] = 4'h9;
    ext_q[3] = 4'h3;
    repeat (RESET_CLKS / 2 - 1) @(negedge clk);
    phase = "in reset";
    tick();
    #(CLK_PERIOD_PS / 4);
    reset_i = 1'b0;
    phase   = "after reset";
    repeat (SETTLE_CLKS) tick();
  endtask

  task automatic check_known();
    int unsigned known_controls;
    int unsigned known;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      checks++;
      if ($isunknown(output_value(i))) fail({output_name(i), " unknown after reset"});
    end
    repeat (KNOWN_CLKS) tick();
    known_controls = known_outputs(CONTROLS);
    known = known_outputs(OUTPUTS);
    $display("control outputs known after reset, each at its reset value over %0d clocks:",
             KNOWN_CLKS);
    for (int unsigned i = 0; i < CONTROLS; i++)
      $display("  %-12s = %0h", output_name(i), output_value(i));
    $display("data outputs known at their reset values: bus_o, p4_o .. p7_o");
    $display("outputs known after reset: %0d of %0d control outputs, %0d of %0d outputs",
             known_controls, CONTROLS, known, OUTPUTS);
  endtask

  // ---------------------------------------------------------------------------------------
  // One expander instruction as the MCU runs it (section 5), with its effects edge by edge
  // (sections 6, 7 and 9). The fall is driven before edge S_F and the rise before edge S_R,
  // with nothing metastable: F = S_F + SYNC_STAGES - 1, R likewise, n = R - F = low_clks.
  // ---------------------------------------------------------------------------------------
  task automatic instruction(input logic [1:0] code, input logic [1:0] port, input logic [3:0] data,
                             input int unsigned low_clks);
    longint unsigned fall;
    longint unsigned rise_sync;  // S_R
    longint unsigned rise;
    longint unsigned next;
    bit accepted;
    accepted = low_clks >= PROG_MIN_LOW;
    // A read returns the pins as the released port shows them only with D - W >= N + 1
    // (section 7); the expectation below relies on it
    if (code == CODE_READ && READ_DELAY < PROG_MIN_LOW + SYNC_STAGES + 1)
      fail("READ_DELAY - PROG_MIN_LOW < SYNC_STAGES + 1: read data not the released pins");
    cs_ni = 1'b0;
    repeat (CMD_SETUP_CLKS - BUS_SETUP_CLKS) tick();
    mcu_bus = {code, port};
    repeat (BUS_SETUP_CLKS) tick();
    prog_i = 1'b0;
    fall = edges + 1 + SYNC_STAGES - 1;
    rise = 0;
    rise_sync = 0;
    for (int unsigned k = 0; rise == 0 || edges < rise + 1 + BUS_HOLD_CLKS; k++) begin
      next = edges + 1;
      // k periods after PROG's fall: the command's window closes; a write's data window opens
      // before the rise and closes after it (a read's bus is the expander's, or unknown)
      if (k == BUS_WINDOW_CLKS) mcu_bus = 'x;
      if (code != CODE_READ && k + BUS_SETUP_CLKS == low_clks) mcu_bus = data;
      if (k == low_clks) begin
        prog_i = 1'b1;
        rise_sync = next;
        rise = next + SYNC_STAGES - 1;
      end
      if (k == low_clks + BUS_WINDOW_CLKS) mcu_bus = 'x;
      // F + W: a read's port becomes an input
      if (accepted && code == CODE_READ && next == fall + PROG_MIN_LOW) exp_oe[port] = 4'h0;
      // F + D, if synchronized PROG is still 0 before it (n >= D, R >= F + D): the read
      // drives the port's pins as they stand with the port released (since F + W <= F + D)
      if (code == CODE_READ && next == fall + READ_DELAY && (rise == 0 || rise >= next)) begin
        exp_bus_oe = 1'b1;
        exp_bus = ext_q[port];
      end
      // R + 1: the bus released; the update of a write, OR or AND, or a short pulse recorded
      if (rise != 0 && next == rise + 1) begin
        exp_bus_oe = 1'b0;
        exp_bus = 4'h0;
        if (!accepted) begin
          exp_short = 1'b1;
        end else if (code != CODE_READ) begin
          // data as the bus stood at S_R, inside the MCU's data phase
          case (code)
            CODE_WRITE: exp_latch[port] = data;
            CODE_OR: exp_latch[port] = exp_latch[port] | data;
            default: exp_latch[port] = exp_latch[port] & data;
          endcase
          exp_oe[port] = 4'hF;
        end
      end
      tick();
    end
    cs_ni = 1'b1;
    repeat (PULSE_GAP_CLKS - 1 - BUS_HOLD_CLKS) tick();
  endtask

  // P6 written; P4 written, ORed (7H) and ANDed (4H); P6 read back from its pins; a short pulse
  // to P5 and its clear
  task automatic run_directed();
    phase = "MOVD P6,A 6H";
    instruction(CODE_WRITE, PORT_P6, 4'h6, PROG_LOW_CLKS);
    phase = "MOVD P4,A 3H";
    instruction(CODE_WRITE, PORT_P4, 4'h3, PROG_LOW_CLKS);
    phase = "ORLD P4,A 5H";
    instruction(CODE_OR, PORT_P4, 4'h5, PROG_LOW_CLKS);
    phase = "ANLD P4,A CH";
    instruction(CODE_AND, PORT_P4, 4'hC, PROG_LOW_CLKS);
    phase = "MOVD A,P6";
    instruction(CODE_READ, PORT_P6, 4'h0, PROG_LOW_CLKS);
    phase = "short MOVD P5,A";
    instruction(CODE_WRITE, PORT_P5, 4'hE, SHORT_LOW_CLKS);
    // The clear passes its synchronizer: taken by the first flop at the next edge c, the
    // synchronized clear is 1 before edge c + SYNC_STAGES, which clears the bit
    phase = "short_prog_clear_i";
    short_prog_clear_i = 1'b1;
    for (int unsigned k = 0; k < CLEAR_CLKS + SYNC_STAGES + 2; k++) begin
      if (k == SYNC_STAGES) exp_short = 1'b0;
      if (k == CLEAR_CLKS) short_prog_clear_i = 1'b0;
      tick();
    end
    if (exp_latch[PORT_P4] !== 4'h4 || exp_latch[PORT_P6] !== 4'h6 || exp_oe[PORT_P6] !== 4'h0)
      fail("scenario bookkeeping: P4 must end at 4H, P6 at 6H released");
    $display("directed: MOVD P6,A; MOVD P4,A; ORLD P4,A; ANLD P4,A; MOVD A,P6 (pins 9H);");
    $display("  short pulse, clear");
    $display("final ports: P4 %h oe %h, P5 %h oe %h, P6 %h oe %h, P7 %h oe %h", port_o[0],
             port_oe_o[0], port_o[1], port_oe_o[1], port_o[2], port_oe_o[2], port_o[3],
             port_oe_o[3]);
  endtask

  initial begin
    reset_from_x();
    check_known();
    run_directed();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
