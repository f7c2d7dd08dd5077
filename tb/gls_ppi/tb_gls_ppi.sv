// Gate-level test of a bedrock_ppi netlist in Icarus Verilog with the ASAP7 cell models (zero
// delay, pad loopbacks a quarter period): every input and flop at X, reset values at once, then
// mode 0 reads, a refused write, a mode 1 strobed input on port A, a mode 1 output on port B,
// status and data read back, checked edge by edge against the specification.
`timescale 1ps / 1ps
module tb_gls_ppi;
  localparam int unsigned SYNC_STAGES = 2;  // the netlist's default (specification section 2)

  localparam int unsigned CLK_PERIOD_PS = 3333;  // 300 MHz (section 2)
  localparam int unsigned PRE_RESET_CLKS = 8;  // clocks with every input and flop at X
  localparam int unsigned RESET_CLKS = 8;  // reset held; the inputs turn known halfway
  localparam int unsigned SETTLE_CLKS = 8;  // after the release: the reset synchronizer, margin
  localparam int unsigned KNOWN_CLKS = 64;  // clocks the outputs must stay known and at reset
  localparam int unsigned STB_LOW_CLKS = 4;  // at least 2 (section 7)
  localparam int unsigned ACK_LOW_CLKS = 4;  // at least 2 (section 7)
  localparam int unsigned DATA_HOLD_CLKS = 2;  // port A held 2 T after STB's fall (section 7)
  // The mode 0 read of port A below holds the pins DATA_HOLD_CLKS from its sample edge
  if (SYNC_STAGES < DATA_HOLD_CLKS) $fatal(1, "SYNC_STAGES below DATA_HOLD_CLKS");
  localparam int unsigned GAP_CLKS = 4;  // idle clocks between steps
  localparam longint unsigned WATCHDOG_CLKS = 1000;
  // The block's own pad drive back at its inputs, so that no input changes at a clock edge
  localparam int unsigned PAD_DELAY_PS = CLK_PERIOD_PS / 4;
  // After reset_i rises: the reset acts at once, so the outputs are checked before any edge
  localparam int unsigned RESET_CHECK_PS = CLK_PERIOD_PS / 8;

  // Register offsets (section 4)
  localparam logic [11:0] ADDR_PORT_A = 12'h000;
  localparam logic [11:0] ADDR_PORT_B = 12'h004;
  localparam logic [11:0] ADDR_PORT_C = 12'h008;
  localparam logic [11:0] ADDR_CONTROL = 12'h00C;
  localparam logic [11:0] ADDR_STATUS = 12'h010;
  localparam logic [7:0] CONTROL_RESET = 8'h9B;
  // Mode set: group A mode 1 with port A input, PC7..PC4 free outputs; group B mode 0 with port
  // B output, PC3..PC0 free inputs (section 5): 1 01 1 0 0 0 1
  localparam logic [7:0] MODE_A1_IN_B0_OUT = 8'hB1;
  // Port C bit set/reset words: 0 xxx bit value (section 5)
  localparam logic [7:0] BSR_SET_PC7 = {4'b0000, 3'd7, 1'b1};
  localparam logic [7:0] BSR_SET_INTE_A_IN = {4'b0000, 3'd4, 1'b1};  // PC4, STBA's position
  // Port C roles in that mode (section 6): PC7, PC6 free outputs, PC5 IBFA, PC4 STBA, PC3 INTRA,
  // PC2..PC0 free inputs; the outputs and handshake outputs are driven
  localparam logic [7:0] PC_DRIVEN_A1_IN = 8'b1110_1000;
  localparam int unsigned PC_INTRA = 3;
  localparam int unsigned PC_STBA = 4;
  localparam int unsigned PC_IBFA = 5;
  localparam int unsigned PC_FREE_HIGH = 7;
  // Then group A mode 0 with port A input, PC7..PC4 free outputs; group B mode 1 with port B
  // output; PC3 a free input (section 5): 1 00 1 0 1 0 1
  localparam logic [7:0] MODE_A0_IN_B1_OUT = 8'h95;
  localparam logic [7:0] BSR_SET_INTE_B = {4'b0000, 3'd2, 1'b1};  // PC2, ACKB's position
  // Port C roles (section 6): PC7..PC4 free outputs, PC3 free input, PC2 ACKB, PC1 OBFB_N,
  // PC0 INTRB
  localparam logic [7:0] PC_DRIVEN_B1_OUT = 8'b1111_0011;
  localparam int unsigned PC_INTRB = 0;
  localparam int unsigned PC_OBFB_N = 1;
  localparam int unsigned PC_ACKB = 2;
  localparam int unsigned PC_FREE_IN = 3;

  // Levels the peripheral gives the pins it does not leave to the block
  localparam logic [7:0] EXT_A = 8'h66;
  localparam logic [7:0] EXT_B = 8'h3C;
  localparam logic [7:0] EXT_C = 8'h35;  // STBA (PC4) and ACKB (PC2) idle high
  localparam logic [7:0] BYTE_IN = 8'hC3;  // strobed into port A
  localparam logic [7:0] BYTE_B = 8'h5A;  // written to port B
  localparam logic [7:0] BYTE_B_OUT = 8'hA6;  // written to port B in mode 1 output

  localparam int unsigned CONTROLS = 7;  // the first seven outputs below
  localparam int unsigned OUTPUTS = 10;

  logic clk = 1'b0;
  logic reset_i = 1'bx;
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
  wire [7:0] pa_o;
  wire [7:0] pa_oe_o;
  wire [7:0] pa_i;
  wire [7:0] pb_o;
  wire [7:0] pb_oe_o;
  wire [7:0] pb_i;
  wire [7:0] pc_o;
  wire [7:0] pc_oe_o;
  wire [7:0] pc_i;
  wire irq_o;
  logic [7:0] ext_a = 'x;
  logic [7:0] ext_b = 'x;
  logic [7:0] ext_c = 'x;
  // The block's outputs as its pads show them, PAD_DELAY_PS after each edge
  wire [7:0] pa_o_pad;
  wire [7:0] pa_oe_pad;
  wire [7:0] pb_o_pad;
  wire [7:0] pb_oe_pad;
  wire [7:0] pc_o_pad;
  wire [7:0] pc_oe_pad;

  // Pads: the block's drive wins where it is enabled, the peripheral's level shows otherwise
  assign #(PAD_DELAY_PS) pa_o_pad  = pa_o;
  assign #(PAD_DELAY_PS) pa_oe_pad = pa_oe_o;
  assign #(PAD_DELAY_PS) pb_o_pad  = pb_o;
  assign #(PAD_DELAY_PS) pb_oe_pad = pb_oe_o;
  assign #(PAD_DELAY_PS) pc_o_pad  = pc_o;
  assign #(PAD_DELAY_PS) pc_oe_pad = pc_oe_o;
  for (genvar b = 0; b < 8; b++) begin : gen_pads
    assign pa_i[b] = pa_oe_pad[b] ? pa_o_pad[b] : ext_a[b];
    assign pb_i[b] = pb_oe_pad[b] ? pb_o_pad[b] : ext_b[b];
    assign pc_i[b] = pc_oe_pad[b] ? pc_o_pad[b] : ext_c[b];
  end

  bedrock_ppi dut (
      .clk_i    (clk),
      .reset_i  (reset_i),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .pa_o     (pa_o),
      .pa_oe_o  (pa_oe_o),
      .pa_i     (pa_i),
      .pb_o     (pb_o),
      .pb_oe_o  (pb_oe_o),
      .pb_i     (pb_i),
      .pc_o     (pc_o),
      .pc_oe_o  (pc_oe_o),
      .pc_i     (pc_i),
      .irq_o    (irq_o)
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
  logic exp_irq;
  logic [7:0] exp_pa;
  logic [7:0] exp_pa_oe;
  logic [7:0] exp_pb;
  logic [7:0] exp_pb_oe;
  logic [7:0] exp_pc;
  logic [7:0] exp_pc_oe;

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
      2: return "irq_o";
      3: return "pa_oe_o";
      4: return "pb_oe_o";
      5: return "pc_oe_o";
      6: return "pc_o";
      7: return "pa_o";
      8: return "pb_o";
      default: return "prdata_o";
    endcase
  endfunction

  function automatic logic [31:0] output_value(input int unsigned index);
    case (index)
      0: return 32'(pready_o);
      1: return 32'(pslverr_o);
      2: return 32'(irq_o);
      3: return 32'(pa_oe_o);
      4: return 32'(pb_oe_o);
      5: return 32'(pc_oe_o);
      6: return 32'(pc_o);
      7: return 32'(pa_o);
      8: return 32'(pb_o);
      default: return prdata_o;
    endcase
  endfunction

  function automatic logic [31:0] expected_value(input int unsigned index);
    case (index)
      0: return 32'(exp_pready);
      1: return 32'(exp_pslverr);
      2: return 32'(exp_irq);
      3: return 32'(exp_pa_oe);
      4: return 32'(exp_pb_oe);
      5: return 32'(exp_pc_oe);
      6: return 32'(exp_pc);
      7: return 32'(exp_pa);
      8: return 32'(exp_pb);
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

  // One clock: to the next falling edge, where every output shows the last rising edge's
  // result and every input driven stands for the next one; then all outputs compared
  task automatic tick();
    @(negedge clk);
    compare_outputs();
  endtask

  task automatic idle(input int unsigned clocks);
    repeat (clocks) tick();
  endtask

  // Reset state (section 2)
  task automatic expect_reset_state();
    exp_prdata = '0;
    prdata_given = 1'b1;
    exp_pready = 1'b0;
    exp_pslverr = 1'b0;
    exp_irq = 1'b0;
    exp_pa = '0;
    exp_pa_oe = '0;
    exp_pb = '0;
    exp_pb_oe = '0;
    exp_pc = '0;
    exp_pc_oe = '0;
  endtask

  // ---------------------------------------------------------------------------------------
  // APB4 transfers (section 4, APB timing). apb_setup drives the setup phase and runs its
  // setup edge, at which pready_o, pslverr_o and prdata_o are registered and a read has its
  // side effect (expectations for that edge are set before the call); apb_access runs the
  // access edge, at which a write is applied (expectations set between the two calls).
  // ---------------------------------------------------------------------------------------
  `include "gls_common/gls_apb_tasks.svh"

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
    // The controls and the pins of ports B and C turn known halfway; the other APB inputs stay
    // unknown between transfers, port A's pins outside the windows the spec samples them in
    apb_bus_idle();
    ext_b = EXT_B;
    ext_c = EXT_C;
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
      $display("  %-9s = %0h", output_name(i), output_value(i));
    $display("data outputs known at their reset values: pa_o, pb_o, prdata_o");
    $display("outputs known after reset: %0d of %0d control outputs, %0d of %0d outputs",
             known_controls, CONTROLS, known, OUTPUTS);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed scenario
  // ---------------------------------------------------------------------------------------
  // Mode 1 strobed output on port B (sections 5, 8, 10, 11): INTE B set raises INTRB at once
  // (buffer empty, ACKB high); the write's access edge puts the byte on pb_o, OBFB_N low and
  // INTRB low; ACKB's fall, taken by its first flop at P_F, acts at P_F + S (OBFB_N high,
  // INTRB still low while ACKB is seen low); its rise acts at P_R + S (INTRB and irq_o high)
  task automatic run_mode1_output_b();
    longint unsigned write_edge;  // the PORT_B write's access edge
    longint unsigned ack_fall;  // P_F
    longint unsigned ack_rise;  // P_R
    longint unsigned next;
    phase = "mode set 95H";
    apb_setup(1'b1, ADDR_CONTROL, 32'(MODE_A0_IN_B1_OUT), 1'b0, '0);
    // Every latch and flag cleared; OBFB_N high (buffer empty), INTRB 0 (INTE B 0)
    exp_pa = '0;
    exp_pa_oe = '0;
    exp_pb = '0;
    exp_pb_oe = 8'hFF;
    exp_pc = 8'h00;
    exp_pc[PC_OBFB_N] = 1'b1;
    exp_pc_oe = PC_DRIVEN_B1_OUT;
    exp_irq = 1'b0;
    apb_access();
    phase = "bit set INTE B";
    apb_setup(1'b1, ADDR_CONTROL, 32'(BSR_SET_INTE_B), 1'b0, '0);
    exp_pc[PC_INTRB] = 1'b1;
    exp_irq = 1'b1;
    apb_access();
    phase = "PORT_B write, mode 1";
    apb_setup(1'b1, ADDR_PORT_B, 32'(BYTE_B_OUT), 1'b0, '0);
    write_edge = edges + 1;
    exp_pb = BYTE_B_OUT;
    exp_pc[PC_OBFB_N] = 1'b0;
    exp_pc[PC_INTRB] = 1'b0;
    exp_irq = 1'b0;
    apb_access();
    phase = "ACKB acknowledge";
    ext_c[PC_ACKB] = 1'b0;
    ack_fall = edges + 1;
    ack_rise = ack_fall + ACK_LOW_CLKS;
    while (edges < ack_rise + SYNC_STAGES + 2) begin
      next = edges + 1;
      if (next == ack_fall + SYNC_STAGES) exp_pc[PC_OBFB_N] = 1'b1;
      if (next == ack_rise) ext_c[PC_ACKB] = 1'b1;
      if (next == ack_rise + SYNC_STAGES) begin
        exp_pc[PC_INTRB] = 1'b1;
        exp_irq = 1'b1;
      end
      tick();
    end
    // Port B reads its output latch; port C {PC7..PC4 latches, PC3 pin, INTE B, OBFB_N,
    // INTRB} (section 6)
    phase = "mode 1 output reads";
    apb_read(ADDR_PORT_B, 32'(BYTE_B_OUT));
    apb_read(ADDR_PORT_C, {24'h0, 4'h0, EXT_C[PC_FREE_IN], 1'b1, 1'b1, 1'b1});
    apb_read(ADDR_CONTROL, 32'(MODE_A0_IN_B1_OUT));
    $display("mode 1 output: PORT_B written at edge %0d, ACKB taken low at %0d, high at %0d",
             write_edge, ack_fall + SYNC_STAGES, ack_rise + SYNC_STAGES);
  endtask

  task automatic run_directed();
    // Mode 0, every port an input (CONTROL 9BH): pins as seen, writes to port A refused
    phase = "reset mode reads";
    apb_read(ADDR_CONTROL, 32'(CONTROL_RESET));
    // Port A's pins are unknown but where the spec samples them: a mode 0 read at setup edge s
    // returns them as their first flops took them at s - S (section 7), here the next edge;
    // held 2 T like strobed data
    ext_a = EXT_A;
    idle(DATA_HOLD_CLKS);
    ext_a = 'x;
    idle(SYNC_STAGES - DATA_HOLD_CLKS);
    apb_read(ADDR_PORT_A, 32'(EXT_A));
    apb_read(ADDR_PORT_B, 32'(EXT_B));
    apb_read(ADDR_PORT_C, 32'(EXT_C));
    phase = "refused PORT_A write";
    apb_setup(1'b1, ADDR_PORT_A, 32'h0000_00FF, 1'b1, '0);
    apb_access();

    // Mode set: the pads and port C roles of the new mode from its access edge
    phase = "mode set B1H";
    apb_setup(1'b1, ADDR_CONTROL, 32'(MODE_A1_IN_B0_OUT), 1'b0, '0);
    exp_pb_oe = 8'hFF;
    exp_pc_oe = PC_DRIVEN_A1_IN;
    apb_access();
    phase = "PORT_B write";
    apb_setup(1'b1, ADDR_PORT_B, 32'(BYTE_B), 1'b0, '0);
    exp_pb = BYTE_B;
    apb_access();
    phase = "bit set PC7";
    apb_setup(1'b1, ADDR_CONTROL, 32'(BSR_SET_PC7), 1'b0, '0);
    exp_pc[PC_FREE_HIGH] = 1'b1;
    apb_access();
    phase = "bit set INTE A_IN";
    apb_setup(1'b1, ADDR_CONTROL, 32'(BSR_SET_INTE_A_IN), 1'b0, '0);
    apb_access();

    // Strobed input (sections 7, 8, 10): STBA falls before edge P, is taken at P + S (IBFA
    // high, the byte latched as the pins stood at P); its rise is taken S edges after its
    // first flop took it (INTRA and irq_o high: INTE A_IN set, byte waiting)
    phase = "STBA strobe";
    ext_a = BYTE_IN;
    ext_c[PC_STBA] = 1'b0;
    for (int unsigned k = 0; k < STB_LOW_CLKS + SYNC_STAGES + 2; k++) begin
      if (k == SYNC_STAGES) exp_pc[PC_IBFA] = 1'b1;
      if (k == STB_LOW_CLKS) ext_c[PC_STBA] = 1'b1;
      if (k == STB_LOW_CLKS + SYNC_STAGES) begin
        exp_pc[PC_INTRA] = 1'b1;
        exp_irq = 1'b1;
      end
      // data from STB's fall (setup 0) until 2 T after it (section 7), unknown after
      if (k == DATA_HOLD_CLKS) ext_a = 'x;
      tick();
    end

    // Port C status in mode 1 input: {PC7 latch, PC6 latch, IBFA, INTE A_IN, INTRA, PC2..PC0
    // pins} (section 6); then the byte, whose read clears IBFA and so INTRA at its setup edge
    phase = "status and data reads";
    apb_read(ADDR_PORT_C, {24'h0, 1'b1, 1'b0, 1'b1, 1'b1, 1'b1, EXT_C[2:0]});
    exp_pc[PC_IBFA] = 1'b0;
    exp_pc[PC_INTRA] = 1'b0;
    exp_irq = 1'b0;
    apb_read(ADDR_PORT_A, 32'(BYTE_IN));
    apb_read(ADDR_PORT_B, 32'(BYTE_B));
    apb_read(ADDR_STATUS, 32'h0);
    apb_read(ADDR_CONTROL, 32'(MODE_A1_IN_B0_OUT));
    run_mode1_output_b();
    $display("directed: reads in mode 0, a refused write, mode set %h, PORT_B %h, PC7 and",
             MODE_A1_IN_B0_OUT, BYTE_B);
    $display("  INTE A_IN set, %h strobed into port A, status and byte read back; mode set %h,",
             BYTE_IN, MODE_A0_IN_B1_OUT);
    $display("  INTE B set, %h written to port B in mode 1 and acknowledged", BYTE_B_OUT);
  endtask

  initial begin
    reset_from_x();
    check_known();
    run_directed();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
