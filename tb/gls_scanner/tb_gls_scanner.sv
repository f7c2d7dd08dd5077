// Gate-level test of a bedrock_scanner netlist (8 x 8) in Icarus Verilog with the ASAP7 cell
// models (zero delay, pads a quarter period): every input and flop at X, reset values at once,
// then a configuration over APB, the row drive of every scan, one contact closed and opened
// again: both events, the STATE bits and the interrupt (at the edge of its IRQ_STATUS bit)
// checked against the scanner's specification, at every clock edge.
`timescale 1ps / 1ps
module tb_gls_scanner;
  // The netlist's parameters, the defaults (specification section 2)
  localparam int unsigned ROWS = 8;
  localparam int unsigned COLS = 8;
  localparam int unsigned LINES = ROWS * COLS;
  localparam int unsigned SYNC_STAGES = 2;

  localparam int unsigned CLK_PERIOD_PS = 3333;  // 300 MHz
  localparam int unsigned PRE_RESET_CLKS = 8;  // clocks with every input and flop at X
  localparam int unsigned RESET_CLKS = 8;  // reset held; the inputs turn known halfway
  localparam int unsigned SETTLE_CLKS = 8;  // after the release: the reset synchronizer, margin
  // Clocks the outputs must stay known and at reset, longer than the state memory's clear
  localparam int unsigned KNOWN_CLKS = 2 * LINES;
  localparam int unsigned GAP_CLKS = 2;  // idle clocks after each transfer
  // The row pads' round trip to the columns, so that sense_i never changes at a clock edge
  localparam int unsigned PAD_DELAY_PS = CLK_PERIOD_PS / 4;
  // After reset_i rises: the reset acts at once, so the outputs are checked before any edge
  localparam int unsigned RESET_CHECK_PS = CLK_PERIOD_PS / 8;
  localparam longint unsigned WATCHDOG_CLKS = 3000;

  // Register offsets and fields (section 7)
  localparam logic [11:0] ADDR_CTRL = 12'h000;
  localparam logic [11:0] ADDR_STATUS = 12'h004;
  localparam logic [11:0] ADDR_IRQ_STATUS = 12'h008;
  localparam logic [11:0] ADDR_IRQ_EN = 12'h00C;
  localparam logic [11:0] ADDR_SCAN_PERIOD = 12'h010;
  localparam logic [11:0] ADDR_SETTLE = 12'h014;
  localparam logic [11:0] ADDR_DEBOUNCE = 12'h018;
  localparam logic [11:0] ADDR_SCAN_COUNT = 12'h01C;
  localparam logic [11:0] ADDR_EVT_DROPS = 12'h020;
  localparam logic [11:0] ADDR_STATE0 = 12'h060;
  localparam logic [11:0] ADDR_STATE1 = 12'h064;
  localparam logic [31:0] STATUS_RUNNING = 32'h1;
  localparam logic [31:0] IRQ_EVENT = 32'h1;
  localparam logic [31:0] IRQ_SCAN_DONE = 32'h4;

  // The configuration: the shortest settle, scans back to back (a period below T_busy), two
  // scans to take a level, an interrupt on every event
  localparam int unsigned SETTLE = COLS;
  localparam int unsigned DEBOUNCE = 2;
  localparam int unsigned T_BUSY = ROWS * SETTLE + SYNC_STAGES + COLS + 3;  // section 4
  localparam int unsigned T_P = T_BUSY;
  // The contact at row 2, column 5 (line 21)
  localparam int unsigned ROW = 2;
  localparam int unsigned COL = 5;
  localparam int unsigned LINE = ROW * COLS + COL;

  localparam int unsigned CONTROLS = 6;  // the first six outputs below
  localparam int unsigned OUTPUTS = 7;

  logic clk = 1'b0;
  logic reset_i = 1'bx;
  logic psel_i = 1'bx;
  logic penable_i = 1'bx;
  logic pwrite_i = 1'bx;
  logic [11:0] paddr_i = 'x;
  logic [31:0] pwdata_i = 'x;
  logic [3:0] pstrb_i = 'x;
  logic [2:0] pprot_i = 'x;
  logic evt_ready_i = 1'bx;
  wire [31:0] prdata_o;
  wire pready_o;
  wire pslverr_o;
  wire [ROWS-1:0] scan_o;
  wire [ROWS-1:0] scan_oe_o;
  wire [COLS-1:0] sense_i;
  wire evt_valid_o;
  wire [25:0] evt_data_o;
  wire irq_o;

  // Contact matrix: a closed contact pulls its column low while its row is driven low; the
  // columns idle high on their pull-ups. Unknown until the pads settle in reset.
  logic [LINES-1:0] closed = '0;
  bit pads_known = 1'b0;
  for (genvar c = 0; c < COLS; c++) begin : gen_cols
    wire [ROWS-1:0] rows_closed;
    for (genvar r = 0; r < ROWS; r++) begin : gen_rows
      assign rows_closed[r] = closed[r*COLS+c];
    end
    assign #(PAD_DELAY_PS) sense_i[c] = pads_known ? !(|(scan_oe_o & ~scan_o & rows_closed)) : 1'bx;
  end

  bedrock_scanner dut (
      .clk_i      (clk),
      .reset_i    (reset_i),
      .scan_o     (scan_o),
      .scan_oe_o  (scan_oe_o),
      .sense_i    (sense_i),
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
      .evt_valid_o(evt_valid_o),
      .evt_ready_i(evt_ready_i),
      .evt_data_o (evt_data_o),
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
  logic exp_evt_valid;
  logic [25:0] exp_evt_data;
  // irq_o is set at the edge at which its IRQ_STATUS or IRQ_EN bit changes: section 7 does
  // not name the edge; the supervisor's specification gives that rule for its irq_o
  logic exp_irq;
  // Scans: none before the first start edge A0, then one every T_P clocks
  bit scanning = 1'b0;
  longint unsigned first_start;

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

  // Row drive after edge e (section 4): row r from A + r x SETTLE to A + (r + 1) x SETTLE, then
  // none until the next start
  function automatic logic [ROWS-1:0] driven_row(input longint unsigned e);
    longint unsigned offset;
    if (!scanning || e < first_start) return '0;
    offset = (e - first_start) % T_P;
    if (offset >= ROWS * SETTLE) return '0;
    return ROWS'(1) << (offset / SETTLE);
  endfunction

  // Capture edge K_r of scan n (section 4)
  function automatic longint unsigned capture_edge(input longint unsigned n,
                                                   input int unsigned row);
    return first_start + n * T_P + (row + 1) * SETTLE;
  endfunction

  // The edge at which a level first sampled by scan n0 is offered to the FIFO (section 4)
  function automatic longint unsigned offer_edge(input longint unsigned n0);
    return capture_edge(n0, ROW) + (DEBOUNCE - 1) * T_P + SYNC_STAGES + 3 + COL;
  endfunction

  function automatic string output_name(input int unsigned index);
    case (index)
      0: return "pready_o";
      1: return "pslverr_o";
      2: return "evt_valid_o";
      3: return "irq_o";
      4: return "scan_oe_o";
      5: return "scan_o";
      default: return "prdata_o";
    endcase
  endfunction

  function automatic logic [31:0] output_value(input int unsigned index);
    case (index)
      0: return 32'(pready_o);
      1: return 32'(pslverr_o);
      2: return 32'(evt_valid_o);
      3: return 32'(irq_o);
      4: return 32'(scan_oe_o);
      5: return 32'(scan_o);
      default: return prdata_o;
    endcase
  endfunction

  // Every output compared with its expected value after the last edge; an expectation with
  // unknown bits is a bench error, since !== would let it match an unknown output
  task automatic compare_outputs();
    logic [ROWS-1:0] row;
    logic [ROWS-1:0] released;
    logic [31:0] want[OUTPUTS];
    logic [31:0] got;
    row = driven_row(edges);
    released = ~row;
    want[0] = 32'(exp_pready);
    want[1] = 32'(exp_pslverr);
    want[2] = 32'(exp_evt_valid);
    want[3] = 32'(exp_irq);
    want[4] = 32'(row);
    want[5] = 32'(released);
    want[6] = exp_prdata;
    for (int unsigned i = 0; i < OUTPUTS; i++) begin
      got = output_value(i);
      checks++;
      if (i == 6 && !prdata_given) begin
        if ($isunknown(got)) fail($sformatf("prdata_o = %h has unknown bits", got));
      end else if ($isunknown(want[i])) begin
        fail($sformatf("expected %0s = %h has unknown bits", output_name(i), want[i]));
      end else if (got !== want[i]) begin
        fail($sformatf("%0s = %h, expected %h", output_name(i), got, want[i]));
      end
    end
    // The beat is stable while it waits (section 6)
    if (exp_evt_valid === 1'b1) begin
      checks++;
      if ($isunknown(exp_evt_data))
        fail($sformatf("expected evt_data_o = %h has unknown bits", exp_evt_data));
      if (evt_data_o !== exp_evt_data)
        fail($sformatf("evt_data_o = %h, expected %h", evt_data_o, exp_evt_data));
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

  // Runs to the edge before `edge`, so that expectations set next apply from `edge`
  task automatic run_to(input longint unsigned edge_number);
    if (edges >= edge_number) fail($sformatf("edge %0d already passed", edge_number));
    while (edges + 1 < edge_number) tick();
  endtask

  // ---------------------------------------------------------------------------------------
  // APB4 transfers (section 7, APB timing as in the supervisor): pready_o, pslverr_o and
  // prdata_o registered at the setup edge, a write applied at the access edge
  // ---------------------------------------------------------------------------------------
  `include "gls_common/gls_apb_tasks.svh"

  // SCAN_COUNT as it stands before the setup edge of a read started now: the scans started
  // at edges up to the one before it (section 5)
  function automatic logic [31:0] scans_before(input longint unsigned setup_edge);
    if (!scanning || setup_edge <= first_start) return 32'h0;
    return 32'((setup_edge - 1 - first_start) / T_P + 1);
  endfunction

  // ---------------------------------------------------------------------------------------
  // Reset from X
  // ---------------------------------------------------------------------------------------
  // Reset values (sections 3, 5, 7): rows released, FIFO empty, no interrupt, APB outputs 0
  task automatic expect_reset_state();
    exp_prdata = '0;
    prdata_given = 1'b1;
    exp_pready = 1'b0;
    exp_pslverr = 1'b0;
    exp_evt_valid = 1'b0;
    exp_evt_data = '0;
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
    evt_ready_i = 1'b0;
    pads_known  = 1'b1;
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
    string note;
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
    note = $isunknown(evt_data_o) ? "has unknown bits" : "known";
    $display("evt_data_o (no reset value specified, not valid) after reset: %0s", note);
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed scenario
  // ---------------------------------------------------------------------------------------
  // Waits for the beat due at `offer`, checks it there and takes it
  task automatic expect_beat(input longint unsigned offer, input logic level,
                             input longint unsigned stamp);
    run_to(offer);
    exp_evt_valid = 1'b1;
    exp_evt_data = {1'b0, level, 8'(LINE), 16'(stamp)};
    // IRQ_STATUS.EVENT sets at the edge the beat is written, irq_o with it (IRQ_EN.EVENT 1)
    exp_irq = 1'b1;
    idle(4);
  endtask

  task automatic take_beat();
    evt_ready_i   = 1'b1;
    exp_evt_valid = 1'b0;
    tick();
    evt_ready_i = 1'b0;
    idle(2);
  endtask

  task automatic run_directed();
    longint unsigned offer;
    longint unsigned first_open_scan;
    phase = "reset values";
    apb_read(ADDR_STATUS, 32'h0);
    apb_read(ADDR_STATE0, 32'hFFFF_FFFF);
    apb_read(ADDR_STATE1, 32'hFFFF_FFFF);
    apb_read(ADDR_SCAN_PERIOD, 32'h0001_0000);
    apb_read(ADDR_SETTLE, 32'h0000_0040);
    apb_read(ADDR_DEBOUNCE, 32'h0000_0004);

    phase = "configuration";
    apb_write(ADDR_SETTLE, 32'(COLS - 1), 1'b1);
    apb_write(ADDR_SETTLE, 32'(SETTLE), 1'b0);
    apb_write(ADDR_SCAN_PERIOD, 32'h0, 1'b0);
    apb_write(ADDR_DEBOUNCE, 32'(DEBOUNCE), 1'b0);
    apb_write(ADDR_IRQ_EN, IRQ_EVENT, 1'b0);
    // The contact closes before the first scan, so that scan samples it first
    closed[LINE] = 1'b1;
    // Commit while idle, long after the memory clear: the first scan starts at the edge after
    // the access edge (section 5)
    phase = "commit";
    apb_setup(1'b1, ADDR_CTRL, 32'h1, 1'b0, '0);
    first_start = edges + 2;
    scanning = 1'b1;
    apb_access();
    apb_read(ADDR_STATUS, STATUS_RUNNING | 32'h8);  // RUNNING, SCANNING

    // Closed: taken at the DEBOUNCE-th scan that samples it, scan 1
    phase = "contact closed";
    offer = offer_edge(0);
    expect_beat(offer, 1'b0, DEBOUNCE - 1);
    apb_read(ADDR_STATE0, ~(32'h1 << LINE));
    apb_read(ADDR_IRQ_STATUS, IRQ_EVENT | IRQ_SCAN_DONE);
    apb_setup(1'b0, ADDR_SCAN_COUNT, '0, 1'b0, scans_before(edges + 1));
    apb_access();
    take_beat();
    // The write of 1 clears EVENT at the access edge, irq_o with it
    apb_setup(1'b1, ADDR_IRQ_STATUS, IRQ_EVENT, 1'b0, '0);
    exp_irq = 1'b0;
    apb_access();
    $display("closed contact line %0d: event at edge %0d, %0d clocks after the first scan start",
             LINE, offer, offer - first_start);

    // Opened now: the first capture of its row after this point samples it (section 4)
    phase = "contact opened";
    closed[LINE] = 1'b0;
    first_open_scan = 0;
    while (capture_edge(first_open_scan, ROW) <= edges) first_open_scan++;
    offer = offer_edge(first_open_scan);
    expect_beat(offer, 1'b1, first_open_scan + DEBOUNCE - 1);
    take_beat();
    apb_read(ADDR_STATE0, 32'hFFFF_FFFF);
    apb_read(ADDR_EVT_DROPS, 32'h0);
    $display("opened contact: first sampled by scan %0d, event at edge %0d with stamp %0d",
             first_open_scan, offer, first_open_scan + DEBOUNCE - 1);
    $display("directed: %0d scans of %0d clocks, row drive checked at every edge", scans_before(
             edges + 1), T_P);
  endtask

  initial begin
    reset_from_x();
    check_known();
    run_directed();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end
endmodule
