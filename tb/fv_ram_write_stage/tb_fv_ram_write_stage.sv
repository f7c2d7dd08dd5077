// Simulation of the bedrock_ram_write_stage properties: the concurrent form of the formal
// harness's properties bound to the write stage (ADDR_W 6, DATA_W 8), driven by random
// requests, runs of requests to one address, and RESET pulses of one to three clocks that
// assert at a random time inside a clock period.
module tb_fv_ram_write_stage;

  localparam int unsigned AddrW = 6;
  localparam int unsigned DataW = 8;
  localparam int unsigned RunClocks = 200_000;
  localparam int unsigned WatchdogClocks = 300_000;

  logic             clk;
  logic             rst_n;
  logic             we;
  logic [AddrW-1:0] waddr;
  logic [DataW-1:0] wdata;
  logic             ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [DataW-1:0] ram_wdata;

  bedrock_ram_write_stage #(
      .ADDR_W(AddrW),
      .DATA_W(DataW)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .we_o   (ram_we),
      .waddr_o(ram_waddr),
      .wdata_o(ram_wdata)
  );

  bind bedrock_ram_write_stage fv_ram_write_stage_sva #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_sva (.*);

  int seed;
  int unsigned clocks;
  int unsigned reset_clocks;
  int unsigned assert_delay;  // from the falling edge to RESET; the rising edge is at 5
  logic [AddrW-1:0] hot_addr;  // the address of a run of writes to one word

  initial begin : clock_gen
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin : watchdog
    repeat (WatchdogClocks) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d clocks", WatchdogClocks);
  end

  // A new request every clock, at the falling edge; one in three writes goes to the hot
  // address, so that back-to-back writes to one word are frequent
  task automatic drive_request();
    we = ($urandom_range(0, 2) != 0);
    if ($urandom_range(0, 15) == 0) hot_addr = AddrW'($urandom);
    waddr = ($urandom_range(0, 2) == 0) ? hot_addr : AddrW'($urandom);
    wdata = DataW'($urandom);
  endtask

  initial begin : stimulus
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    hot_addr = '0;
    rst_n = 1'b0;
    drive_request();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (clocks = 0; clocks < RunClocks; clocks++) begin
      @(negedge clk);
      drive_request();
      if ($urandom_range(0, 23) == 0) begin
        // RESET asserts at any time inside a clock period, before or after the coming rising
        // edge but never on it (where the stage may take either value, and the properties'
        // history with it), and releases at a falling edge after one to three rising edges
        assert_delay = $urandom_range(1, 8);
        #(assert_delay + int'(assert_delay >= 5));
        rst_n = 1'b0;
        reset_clocks = $urandom_range(1, 3);
        repeat (reset_clocks) begin
          @(negedge clk);
          drive_request();
        end
        rst_n = 1'b1;
      end
    end
    if (u_dut.u_sva.stored == 0 || u_dut.u_sva.dropped_at_commit == 0 ||
        u_dut.u_sva.dropped_at_request == 0 || u_dut.u_sva.same_word_back_to_back == 0) begin
      $fatal(1, "stimulus missed a case: stored %0d, dropped %0d and %0d, back to back %0d",
             u_dut.u_sva.stored, u_dut.u_sva.dropped_at_commit, u_dut.u_sva.dropped_at_request,
             u_dut.u_sva.same_word_back_to_back);
    end
    $display("writes stored %0d, dropped at commit %0d, dropped at request %0d, back to back %0d",
             u_dut.u_sva.stored, u_dut.u_sva.dropped_at_commit, u_dut.u_sva.dropped_at_request,
             u_dut.u_sva.same_word_back_to_back);
    $display("TEST PASSED checks=%0d", u_dut.u_sva.checks);
    $finish;
  end

endmodule
