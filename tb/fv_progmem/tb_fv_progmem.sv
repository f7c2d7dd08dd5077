// Simulation of the bedrock_progmem properties: the concurrent form of the formal harness's
// properties on the port and the macro's pins, driven by random requests, runs of requests to a
// few hot words, RESET pulses over one to three edges that assert at any time inside a clock
// period, and RESET pulses that no edge sees.
module tb_fv_progmem;
  timeunit 1ps; timeprecision 1ps;
  import bedrock_pkg::*;

  // xtal_clk at 300 MHz; requests change at the falling edge
  localparam int unsigned HALF_PS = 1667;
  localparam int unsigned PERIOD_PS = 2 * HALF_PS;
  localparam int unsigned RunClocks = 200_000;
  localparam int unsigned WatchdogClocks = 300_000;

  logic                 clk;
  logic                 rst_n;
  logic                 en;
  logic                 we;
  logic [     PC_W-1:0] addr;
  logic [PM_WORD_W-1:0] wdata;
  logic [PM_WORD_W-1:0] rdata;

  bedrock_progmem u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // The macro's pins, as the specification names them, through the wrapper's macro instance
  fv_progmem_sva u_sva (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata),
      .ce_in  (u_dut.u_macro.ce_in),
      .we_in  (u_dut.u_macro.we_in),
      .addr_in(u_dut.u_macro.addr_in),
      .wd_in  (u_dut.u_macro.wd_in)
  );

  int seed;
  int unsigned clocks;
  int unsigned reset_edges;
  int unsigned delay_ps;
  int unsigned pulses = 0;
  logic [PC_W-1:0] hot_addr[4];

  initial begin : clock_gen
    clk = 1'b0;
    forever #(HALF_PS) clk = ~clk;
  end

  initial begin : watchdog
    repeat (WatchdogClocks) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d clocks", WatchdogClocks);
  end

  // A new request every clock; one in three goes to a hot word, so that a read right after a
  // write of the same word, and reads of words written long before, are frequent
  task automatic drive_request();
    en = ($urandom_range(0, 3) != 0);
    we = ($urandom_range(0, 1) != 0);
    if ($urandom_range(0, 63) == 0) hot_addr[$urandom_range(0, 3)] = PC_W'($urandom);
    addr  = ($urandom_range(0, 2) == 0) ? hot_addr[$urandom_range(0, 3)] : PC_W'($urandom);
    wdata = PM_WORD_W'($urandom);
  endtask

  initial begin : stimulus
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int h = 0; h < 4; h++) hot_addr[h] = PC_W'($urandom);
    rst_n = 1'b0;
    drive_request();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (clocks = 0; clocks < RunClocks; clocks++) begin
      @(negedge clk);
      drive_request();
      case ($urandom_range(
          0, 47
      ))
        0, 1: begin
          // RESET asserts at any time inside a clock period, before or after the coming rising
          // edge but never on it, and releases at a falling edge after one to three rising edges
          delay_ps = $urandom_range(1, PERIOD_PS - 2);
          #(delay_ps + int'(delay_ps >= HALF_PS));
          rst_n = 1'b0;
          reset_edges = $urandom_range(1, 3);
          repeat (reset_edges) begin
            @(negedge clk);
            drive_request();
          end
          rst_n = 1'b1;
        end
        2: begin
          // A pulse inside one half of the clock: no edge sees it
          delay_ps = $urandom_range(1, HALF_PS - 2);
          if ($urandom_range(0, 1) == 0) begin
            #(delay_ps);
            rst_n = 1'b0;
            #($urandom_range(1, HALF_PS - 1 - delay_ps));
          end else begin
            #(HALF_PS + delay_ps);
            rst_n = 1'b0;
            #($urandom_range(1, HALF_PS - 1 - delay_ps));
          end
          rst_n  = 1'b1;
          pulses = pulses + 1;
        end
        default: ;
      endcase
    end
    @(negedge clk);
    en = 1'b0;
    repeat (3) @(negedge clk);
    if (u_sva.reads_checked == 0 || u_sva.dropped_at_request == 0 || u_sva.kept_past_reset == 0 ||
        u_sva.read_after_write == 0 || pulses == 0) begin
      $fatal(
          1,
          "stimulus missed a case: reads %0d, dropped %0d, kept %0d, after write %0d, pulses %0d",
          u_sva.reads_checked, u_sva.dropped_at_request, u_sva.kept_past_reset,
          u_sva.read_after_write, pulses);
    end
    $display("reads checked %0d, read after write %0d", u_sva.reads_checked,
             u_sva.read_after_write);
    $display(
        "requests dropped at their edge %0d, performed past RESET %0d, pulses between edges %0d",
        u_sva.dropped_at_request, u_sva.kept_past_reset, pulses);
    $display("TEST PASSED checks=%0d", u_sva.checks);
    $finish;
  end

endmodule
