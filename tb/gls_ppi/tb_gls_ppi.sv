// Gate-level test of a bedrock_ppi netlist in Icarus Verilog with the ASAP7 cell models (zero
// delay): every input and flop at X, reset, every output known with its reset value, then mode
// 0 reads, a refused write, a mode 1 strobed input on port A and its status and data read back
// over APB, checked edge by edge against the parallel interface's specification.
`timescale 1ps / 1ps
module tb_gls_ppi;
  localparam int unsigned SYNC_STAGES = 2;  // the netlist's default (specification section 2)

  localparam int unsigned CLK_PERIOD_PS = 3333;  // 300 MHz (section 2)
  localparam int unsigned PRE_RESET_CLKS = 8;  // clocks with every input and flop at X
  localparam int unsigned RESET_CLKS = 8;  // reset held; the inputs turn known halfway
  localparam int unsigned SETTLE_CLKS = 8;  // after the release: the reset synchronizer, margin
  localparam int unsigned KNOWN_CLKS = 64;  // clocks the outputs must stay known and at reset
  localparam int unsigned STB_LOW_CLKS = 4;  // at least 2 (section 7)
  localparam int unsigned GAP_CLKS = 4;  // idle clocks between steps
  localparam longint unsigned WATCHDOG_CLKS = 1000;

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

  // Levels the peripheral gives the pins it does not leave to the block
  localparam logic [7:0] EXT_A = 8'h66;
  localparam logic [7:0] EXT_B = 8'h3C;
  localparam logic [7:0] EXT_C = 8'h35;  // STBA (PC4) idles high
  localparam logic [7:0] BYTE_IN = 8'hC3;  // strobed into port A
  localparam logic [7:0] BYTE_B = 8'h5A;  // written to port B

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

  // Pads: the block's drive wins where it is enabled, the peripheral's level shows otherwise
  for (genvar b = 0; b < 8; b++) begin : gen_pads
    assign pa_i[b] = pa_oe_o[b] ? pa_o[b] : ext_a[b];
    assign pb_i[b] = pb_oe_o[b] ? pb_o[b] : ext_b[b];
    assign pc_i[b] = pc_oe_o[b] ? pc_o[b] : ext_c[b];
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

  // One clock: to the next falling edge, where every output shows the last rising edge's
  // result and every input driven stands for the next one; then all outputs compared
  task automatic tick();
    logic [31:0] got;
    logic [31:0] want;
    @(negedge clk);
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      got  = output_value(i);
      want = expected_value(i);
      if (i == OUTPUTS - 1 && !prdata_given) begin
        checks++;
        if ($isunknown(got)) fail($sformatf("prdata_o = %h has unknown bits", got));
      end else begin
        checks++;
        if (got !== want) fail($sformatf("%0s = %h, expected %h", output_name(i), got, want));
      end
    end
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
  task automatic apb_setup(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                           input bit refused, input logic [31:0] rdata);
    psel_i = 1'b1;
    penable_i = 1'b0;
    pwrite_i = write;
    paddr_i = addr;
    pwdata_i = write ? wdata : '0;
    pstrb_i = write ? 4'hF : 4'h0;
    exp_pready = 1'b1;
    exp_pslverr = refused;
    // Read data, or 0 on a refusal; a write's accepted access phase leaves it unspecified
    prdata_given = !write || refused;
    exp_prdata = (write || refused) ? '0 : rdata;
    tick();
    penable_i = 1'b1;
    exp_pready = 1'b0;
    exp_pslverr = 1'b0;
    exp_prdata = '0;
    prdata_given = 1'b1;
  endtask

  task automatic apb_access();
    tick();
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    idle(GAP_CLKS);
  endtask

  task automatic apb_read(input logic [11:0] addr, input logic [31:0] rdata);
    apb_setup(1'b0, addr, '0, 1'b0, rdata);
    apb_access();
  endtask

  // ---------------------------------------------------------------------------------------
  // Reset from X
  // ---------------------------------------------------------------------------------------
  task automatic reset_from_x();
    int unsigned unknown;
    logic [31:0] value;
    repeat (PRE_RESET_CLKS) @(negedge clk);
    unknown = 0;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      value = output_value(i);
      unknown += $isunknown(value);
    end
    $display("before reset: %0d of %0d outputs unknown", unknown, OUTPUTS);
    #(CLK_PERIOD_PS / 4);
    reset_i = 1'b1;
    repeat (RESET_CLKS / 2) @(negedge clk);
    psel_i = 1'b0;
    penable_i = 1'b0;
    pwrite_i = 1'b0;
    paddr_i = '0;
    pwdata_i = '0;
    pstrb_i = '0;
    pprot_i = '0;
    ext_a = EXT_A;
    ext_b = EXT_B;
    ext_c = EXT_C;
    expect_reset_state();
    repeat (RESET_CLKS / 2 - 1) @(negedge clk);
    phase = "in reset";
    tick();
    #(CLK_PERIOD_PS / 4);
    reset_i = 1'b0;
    phase   = "after reset";
    idle(SETTLE_CLKS);
  endtask

  task automatic check_known();
    logic [31:0] value;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      value = output_value(i);
      checks++;
      if ($isunknown(value)) fail({output_name(i), " unknown after reset"});
    end
    idle(KNOWN_CLKS);
    $display("control outputs known after reset, each at its reset value over %0d clocks:",
             KNOWN_CLKS);
    for (int unsigned i = 0; i < CONTROLS; i++)
      $display("  %-9s = %0h", output_name(i), output_value(i));
    $display("data outputs known at their reset values: pa_o, pb_o, prdata_o");
    $display("outputs known after reset: %0d of %0d control outputs, %0d of %0d outputs", CONTROLS,
             CONTROLS, OUTPUTS, OUTPUTS);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed scenario
  // ---------------------------------------------------------------------------------------
  task automatic run_directed();
    // Mode 0, every port an input (CONTROL 9BH): pins as seen, writes to port A refused
    phase = "reset mode reads";
    apb_read(ADDR_CONTROL, 32'(CONTROL_RESET));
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
      // data held 2 T after the fall (section 7), then the peripheral moves on
      if (k == 2) ext_a = EXT_A;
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
    $display("directed: reads in mode 0, a refused write, mode set %h, PORT_B %h, PC7 and",
             MODE_A1_IN_B0_OUT, BYTE_B);
    $display("  INTE A_IN set, %h strobed into port A, status and byte read back", BYTE_IN);
  endtask

  initial begin
    reset_from_x();
    check_known();
    run_directed();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
