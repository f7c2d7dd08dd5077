// Unit test of bedrock_ram_write_stage against the spec's edge table, at 6 x 8 into bedrock_dataram
// and at 3 x 13 and 1 x 1 into a bench flop array: RESET at any moment (in an edge's time step, a
// few ps either side, anywhere), requests changing at any moment and on consecutive clocks.
module tb_ram_write_stage;
  timeunit 1ps; timeprecision 1ps;

  // xtal_clk at 300 MHz
  localparam int unsigned HALF_PS = 1667;
  localparam int unsigned PERIOD_PS = 2 * HALF_PS;

  logic clk = 1'b0;
  longint unsigned rise_time = 0;
  int seed;
  int cycles;

  initial begin
    #2;
    forever begin
      #(HALF_PS);
      rise_time = $time;
      clk = 1'b1;
      #(HALF_PS);
      clk = 1'b0;
    end
  end

  ram_write_stage_env #(
      .ADDR_W(6),
      .DATA_W(8),
      .USE_DATARAM(1'b1),
      .PERIOD_PS(PERIOD_PS),
      .NAME("6x8")
  ) env_6x8 (
      .clk_i(clk),
      .rise_time_i(rise_time)
  );

  ram_write_stage_env #(
      .ADDR_W(3),
      .DATA_W(13),
      .PERIOD_PS(PERIOD_PS),
      .NAME("3x13")
  ) env_3x13 (
      .clk_i(clk),
      .rise_time_i(rise_time)
  );

  ram_write_stage_env #(
      .ADDR_W(1),
      .DATA_W(1),
      .PERIOD_PS(PERIOD_PS),
      .NAME("1x1")
  ) env_1x1 (
      .clk_i(clk),
      .rise_time_i(rise_time)
  );

  initial begin
    int checks;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 60000;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    $display("seed %0d, %0d cycles", seed, cycles);
    checks = env_6x8.summary();
    checks += env_3x13.summary();
    checks += env_1x1.summary();
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
