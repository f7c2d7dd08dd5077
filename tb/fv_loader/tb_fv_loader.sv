// Simulation of the bedrock_loader control properties: the concurrent form of the formal
// harness's properties bound to the loader, driven by random cfg and prog streams within the
// response credits, a response FIFO with random drain and long stalls, a core model that holds
// and releases at boundaries (sometimes a cycle late), memory errors, a program memory with
// injected bit errors, and resets in operation.
module tb_fv_loader;
  import bedrock_pkg::*;

  localparam int unsigned T1FiltMax = 15;
  localparam int unsigned RspDepth = 16;
  localparam int unsigned McClks = 30;
  localparam int unsigned RunClocks = 400_000;
  localparam int unsigned WatchdogClocks = 500_000;

  logic clk;
  logic rst_n;
  logic boundary;
  logic cfg_valid;
  logic cfg_ready;
  cfg_beat_t cfg_beat;
  logic prog_valid;
  logic prog_ready;
  prog_beat_t prog_beat;
  logic rsp_valid;
  logic rsp_ready;
  rsp_beat_t rsp;
  logic pm_en;
  logic pm_we;
  logic [PC_W-1:0] pm_addr;
  logic [PM_WORD_W-1:0] pm_wdata;
  logic [PM_WORD_W-1:0] pm_rdata;
  logic hold_req;
  logic held;
  logic mem_error;
  config_t cfg;

  bedrock_loader #(
      .T1_FILT_MAX(T1FiltMax),
      .RSP_DEPTH  (RspDepth)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .boundary_i  (boundary),
      .cfg_valid_i (cfg_valid),
      .cfg_ready_o (cfg_ready),
      .cfg_i       (cfg_beat),
      .prog_valid_i(prog_valid),
      .prog_ready_o(prog_ready),
      .prog_i      (prog_beat),
      .rsp_valid_o (rsp_valid),
      .rsp_ready_i (rsp_ready),
      .rsp_o       (rsp),
      .pm_en_o     (pm_en),
      .pm_we_o     (pm_we),
      .pm_addr_o   (pm_addr),
      .pm_wdata_o  (pm_wdata),
      .pm_rdata_i  (pm_rdata),
      .hold_req_o  (hold_req),
      .held_i      (held),
      .mem_error_i (mem_error),
      .cfg_o       (cfg)
  );

  bind bedrock_loader fv_loader_sva #(
      .T1_FILT_MAX(T1_FILT_MAX),
      .RSP_DEPTH  (RSP_DEPTH)
  ) u_sva (.*);

  int seed;
  int unsigned credits;  // requests in flight allowed, at most RspDepth
  int unsigned clocks;
  int unsigned mc;
  int unsigned rsp_fill;
  int unsigned stall_clocks;
  int unsigned open_requests;
  bit late;
  bit err_hold;
  int unsigned cfg_pct;
  int unsigned prog_pct;
  int unsigned errors_injected = 0;
  logic [PM_WORD_W-1:0] memory[PROG_WORDS];

  initial begin : clock_gen
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin : watchdog
    repeat (WatchdogClocks) @(posedge clk);
    $fatal(1, "watchdog: no finish within %0d clocks", WatchdogClocks);
  end

  function automatic cfg_beat_t random_cfg();
    cfg_beat_t   beat;
    int unsigned pick;
    beat.cfg.p0_pullup = 8'($urandom);
    beat.cfg.t1_filt = ($urandom_range(0, 3) == 0) ? 8'($urandom) :
        8'($urandom_range(0, T1FiltMax));
    beat.reserved = ($urandom_range(0, 9) == 0) ? 12'($urandom) : '0;
    pick = $urandom_range(0, 99);
    if (pick < 45) beat.command = CMD_WRITE;
    else if (pick < 60) beat.command = CMD_READ;
    else if (pick < 75) beat.command = CMD_HOLD;
    else if (pick < 90) beat.command = CMD_RUN;
    else beat.command = 4'($urandom_range(0, 15));
    return beat;
  endfunction

  assign boundary  = (mc == McClks - 1);
  assign rsp_ready = (rsp_fill < RspDepth);

  // Program memory (bedrock_progmem): a port register, then the macro, which stores a write
  // and reads a word one clock after the port register took the request, the word on
  // pm_rdata until the next edge (random in other clocks); now and then a stored word gets
  // one or two bits flipped, so that reads return corrected and uncorrectable words
  logic port_en_q;
  logic port_we_q;
  logic [PC_W-1:0] port_addr_q;
  logic [PM_WORD_W-1:0] port_wdata_q;
  always_ff @(posedge clk) begin
    port_en_q    <= pm_en && rst_n;
    port_we_q    <= pm_we && rst_n;
    port_addr_q  <= pm_addr;
    port_wdata_q <= pm_wdata;
    if (port_en_q && port_we_q) memory[port_addr_q] <= port_wdata_q;
    pm_rdata <= (port_en_q && !port_we_q) ? memory[port_addr_q] : PM_WORD_W'($urandom);
    if ($urandom_range(0, 499) == 0) begin
      int unsigned addr = $urandom_range(0, 63);
      int unsigned bit_index = $urandom_range(0, PM_WORD_W - 1);
      memory[addr][bit_index] <= ~memory[addr][bit_index];
      errors_injected++;
    end
  end

  // Stream sources hold a beat until popped and offer a new one only with a credit free: the
  // requests open in the loader, the responses in the FIFO and the beats offered hold one each
  always_ff @(posedge clk or negedge rst_n) begin
    int unsigned in_use;
    int unsigned pops;
    int unsigned push;
    int unsigned drain;
    bit offer;
    if (!rst_n) begin
      mc <= 0;
      cfg_valid <= 1'b0;
      cfg_beat <= '0;
      prog_valid <= 1'b0;
      prog_beat <= '0;
      rsp_fill <= 0;
      stall_clocks <= 0;
      open_requests <= 0;
      held <= 1'b1;
      late <= 1'b0;
      err_hold <= 1'b0;
      mem_error <= 1'b0;
    end else begin
      mc <= (mc == McClks - 1) ? 0 : mc + 1;
      pops  = int'(cfg_valid && cfg_ready) + int'(prog_valid && prog_ready);
      push  = int'(rsp_valid && rsp_ready);
      // The fabric drains the response FIFO, with long stalls now and then
      drain = int'((rsp_fill != 0) && (stall_clocks == 0) && ($urandom_range(0, 2) != 0));
      if (stall_clocks != 0) stall_clocks <= stall_clocks - 1;
      else if ($urandom_range(0, 1999) == 0) stall_clocks <= $urandom_range(50, 1000);
      rsp_fill <= rsp_fill + push - drain;
      open_requests <= open_requests + pops - push;
      // Credits in use after this edge: open requests, responses in the FIFO, beats offered
      in_use = open_requests + rsp_fill + pops - drain;
      if (cfg_valid && !cfg_ready) in_use++;
      if (prog_valid && !prog_ready) in_use++;
      if (!cfg_valid || cfg_ready) begin
        offer = (in_use < credits) && ($urandom_range(0, 99) < cfg_pct);
        cfg_valid <= offer;
        cfg_beat  <= random_cfg();
        if (offer) in_use++;
      end
      if (!prog_valid || prog_ready) begin
        prog_valid <= (in_use < credits) && ($urandom_range(0, 99) < prog_pct);
        prog_beat <= '{
            op: ($urandom_range(0, 2) == 0) ? PROG_READ : PROG_WRITE,
            addr: 11'($urandom_range(0, 63)),
            data: 8'($urandom)
        };
      end
      // The core: held state registered one clock before the boundary, from the hold request
      // (or a memory error), sometimes a machine cycle late
      if (mc == McClks - 2) begin
        if (!held && (err_hold || (hold_req && (late || $urandom_range(0, 2) != 0)))) begin
          held <= 1'b1;
          late <= 1'b0;
          err_hold <= 1'b0;
        end else if (held && !hold_req && (late || $urandom_range(0, 2) != 0)) begin
          held <= 1'b0;
          late <= 1'b0;
        end else begin
          late <= (held != hold_req);
        end
      end
      // An uncorrectable fetch while running, in S10 of a cycle, now and then
      mem_error <= !held && !err_hold && (mc == 10) && ($urandom_range(0, 59) == 0);
      if (mem_error) err_hold <= 1'b1;
    end
  end

  initial begin : stimulus
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("credits=%d", credits)) credits = RspDepth;
    if (credits > RspDepth) credits = RspDepth;
    void'($urandom(seed));
    foreach (memory[i]) memory[i] = PM_WORD_W'($urandom);
    cfg_pct = 30;
    prog_pct = 50;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (clocks = 0; clocks < RunClocks; clocks++) begin
      @(negedge clk);
      // Traffic mix changes now and then; RESET in operation, asserted while the clock is low
      // (Verilator 5.052 does not end an assertion attempt for a reset asserted while the
      // clock is high, so the RTL's own |=> checks would fire)
      if (clocks % 5000 == 0) begin
        cfg_pct  = $urandom_range(5, 100);
        prog_pct = $urandom_range(0, 100);
      end
      if ($urandom_range(0, 39_999) == 0) begin
        #($urandom_range(1, 4));
        if ($test$plusargs("debug")) $display("%0t RESET", $realtime);
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end
    $display("answered: %0d tracked, %0d OK WRITEs, %0d prog READs, %0d NOT_HELD, %0d RUNs, %s %0d",
             u_dut.u_sva.tracked, u_dut.u_sva.ok_writes_answered, u_dut.u_sva.reads_answered,
             u_dut.u_sva.not_held_answered, u_dut.u_sva.runs_answered, "refusals",
             u_dut.u_sva.refusals_answered);
    $display("%0d memory writes, %0d responses with the memory-error flag, %0d %s, %0d bit flips",
             u_dut.u_sva.prog_writes, u_dut.u_sva.error_responses, u_dut.u_sva.coalesced,
             "boundaries with two WRITEs or more staged", errors_injected);
    $display("READ completion: %0d due at P + 4, %0d clocks before it, %0d %s, %0d at P + 6",
             u_dut.u_sva.reads_done_due, u_dut.u_sva.reads_done_early_checked,
             u_dut.u_sva.reads_answer_due, "due with none ahead", u_dut.u_sva.reads_answered_at_p6);
    if (u_dut.u_sva.ok_writes_answered == 0 || u_dut.u_sva.prog_writes == 0 ||
        u_dut.u_sva.reads_answered == 0 || u_dut.u_sva.not_held_answered == 0 ||
        u_dut.u_sva.runs_answered == 0 || u_dut.u_sva.refusals_answered == 0 ||
        u_dut.u_sva.error_responses == 0 || (credits > 1 && u_dut.u_sva.coalesced == 0) ||
        u_dut.u_sva.reads_done_due == 0 || u_dut.u_sva.reads_done_early_checked == 0 ||
        u_dut.u_sva.reads_answer_due == 0 || u_dut.u_sva.reads_answered_at_p6 == 0) begin
      $display("TEST FAILED stimulus missed a case");
      $fatal(1, "stimulus missed a case");
    end
    $display("TEST PASSED checks=%0d", u_dut.u_sva.checks);
    $finish;
  end

endmodule
