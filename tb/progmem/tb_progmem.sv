// Unit test of bedrock_progmem on the simulation model of its macro, against the specification's
// edge table: every word written and read back two edges after its request, random back-to-back
// traffic, requests with en_i low, RESET low at the port register's edge or only at the macro's
// edge, a clock stopped in RESET, RESET pulses between edges, and the contents kept through
// RESET.
module tb_progmem;
  timeunit 1ps; timeprecision 1ps;
  import bedrock_pkg::*;

  // xtal_clk at 300 MHz; inputs change 1 ps after a rising edge unless a case says otherwise
  localparam int unsigned HALF_PS = 1667;
  localparam int unsigned PERIOD_PS = 2 * HALF_PS;
  localparam int unsigned RANDOM_CLOCKS = 30000;

  typedef logic [PC_W-1:0] addr_t;
  typedef logic [PM_WORD_W-1:0] word_t;

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  logic  en = 1'b0;
  logic  we = 1'b0;
  addr_t addr = '0;
  word_t wdata = '0;
  word_t rdata;

  bedrock_progmem dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .en_i   (en),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // The clock can be stopped low (after a falling edge) and started again on the same grid
  bit clk_run = 1'b1;
  initial begin
    #2;
    forever begin
      #(HALF_PS);
      if (clk_run || clk) clk = ~clk;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reference, from the edge table alone. At edge n the port register takes en_i and rst_ni,
  // we_i and rst_ni, addr_i and wdata_i; at edge n+1 the request is performed: a read of the
  // word as it was before that edge's write (a write reads too), on rdata_o until edge n+2,
  // then the write. The contents start unknown: a word is compared only once written.
  // ---------------------------------------------------------------------------------------
  word_t model[PROG_WORDS];
  bit known[PROG_WORDS];

  bit port_en = 1'b0;
  bit port_we = 1'b0;
  addr_t port_addr;
  word_t port_wdata;

  bit read_check = 1'b0;  // rdata_o is defined in this clock and must be read_word
  bit read_of_write;  // that read is a write's own read
  addr_t read_addr;
  word_t read_word;

  int checks = 0;  // every comparison of rdata_o or of a count
  int reads_checked = 0;  // accesses whose read was compared
  int write_reads_checked = 0;  // of them, writes returning the old word
  int read_after_write = 0;  // reads of the word the previous edge's request wrote
  int dropped_at_port_edge = 0;  // requests with rst_ni low at their edge n
  int kept_past_reset = 0;  // requests performed with rst_ni low at their edge n+1
  int disabled_writes = 0;  // we_i high with en_i low
  int pulses_between_edges = 0;  // rst_ni low and high again inside one clock
  bit last_write_valid = 1'b0;
  addr_t last_write_addr;

  int mid_clock_reads = 0;  // reads compared in the middle of their clock as well
  int unsigned edges = 0;  // rising edges so far
  int unsigned fell_after_edge = '1;  // the edge count when rst_ni last fell

  function automatic void compare(input string where);
    string kind;
    kind = read_of_write ? "a write's own read, the old word" : "a read";
    if (rdata !== read_word) begin
      $fatal(1, "%s read of %03h (%s) at t=%0t: rdata_o %04h, expected %04h", where, read_addr,
             kind, $time, rdata, read_word);
    end
    checks++;
  endfunction

  // In the middle of the clock after the macro edge
  always @(negedge clk) begin
    if (read_check) begin
      compare("mid-clock");
      mid_clock_reads++;
    end
  end

  always @(posedge clk) begin
    // Just before edge n+2: the word is still on rdata_o (the flops update after this)
    if (read_check) begin
      compare("end-of-clock");
      reads_checked++;
      if (read_of_write) write_reads_checked++;
    end
    // Edge n+1 for the port register taken at the previous edge
    read_check = port_en && known[port_addr];
    read_of_write = port_we;
    read_addr = port_addr;
    read_word = model[port_addr];
    if (port_en && !port_we && last_write_valid && (port_addr == last_write_addr))
      read_after_write++;
    last_write_valid = port_en && port_we;
    last_write_addr  = port_addr;
    if (port_en && !rst_n) kept_past_reset++;
    if (port_en && port_we) begin
      model[port_addr] = port_wdata;
      known[port_addr] = 1'b1;
    end
    // Edge n: the port register
    if (en && !rst_n) dropped_at_port_edge++;
    if (we && !en) disabled_writes++;
    port_en = en && rst_n;
    port_we = we && rst_n;
    port_addr = addr;
    port_wdata = wdata;
    edges++;
  end

  // A RESET pulse that no rising edge sees: the edge table samples rst_ni at edges only
  always @(negedge rst_n) fell_after_edge = edges;
  always @(posedge rst_n) begin
    if (edges == fell_after_edge) pulses_between_edges++;
  end

  // ---------------------------------------------------------------------------------------
  // Stimulus: one request per clock, presented 1 ps after the rising edge; rst_ni may fall
  // at fall_at and rise at rise_at ps after that edge (-1: no change), never on an edge.
  // Nor at the falling edge: Verilator 5 can miss an always @(negedge clk) when a process
  // resumes from a delay at that time and then waits for the rising edge, which would skip a
  // mid-clock comparison (the count of those is checked at the end).
  // ---------------------------------------------------------------------------------------
  localparam int unsigned MID_PS = HALF_PS + 1;  // a mid-clock moment off the falling edge

  // A moment in [lo, hi] ps after the rising edge, off the falling edge
  function automatic int moment(input int lo, input int hi);
    int t;
    t = $urandom_range(lo, hi - 1);
    return (t >= HALF_PS) ? t + 1 : t;
  endfunction

  task automatic step(input bit enable, input bit write, input addr_t address, input word_t data,
                      input int fall_at = -1, input int rise_at = -1);
    int now;
    en = enable;
    we = write;
    addr = address;
    wdata = data;
    now = 1;
    if ((fall_at >= 0) && ((rise_at < 0) || (fall_at < rise_at))) begin
      #(fall_at - now);
      rst_n = 1'b0;
      now   = fall_at;
    end
    if (rise_at >= 0) begin
      #(rise_at - now);
      rst_n = 1'b1;
      now   = rise_at;
    end
    if ((fall_at >= 0) && (rise_at >= 0) && (fall_at > rise_at)) begin
      #(fall_at - now);
      rst_n = 1'b0;
    end
    @(posedge clk);
    #1;
  endtask

  task automatic read(input addr_t address);
    step(1'b1, 1'b0, address, word_t'($urandom));
  endtask

  task automatic write(input addr_t address, input word_t data);
    step(1'b1, 1'b1, address, data);
  endtask

  task automatic idle();
    step(1'b0, 1'b0, addr_t'($urandom), word_t'($urandom));
  endtask

  // Two idle clocks: the last request is performed and its read compared
  task automatic drain();
    idle();
    idle();
  endtask

  function automatic word_t other_word(input word_t w);
    return w ^ word_t'($urandom_range(1, (1 << PM_WORD_W) - 1));
  endfunction

  // A count the stimulus must reach, compared like a read
  task automatic expect_count(input string what, input int got, input int want);
    if (got != want) $fatal(1, "%s: %0d, expected %0d", what, got, want);
    checks++;
  endtask

  task automatic expect_word(input string what, input addr_t address, input word_t want);
    if (!known[address] || (model[address] !== want)) begin
      $fatal(1, "%s: the reference holds %04h at %03h, the case expected %04h", what,
             model[address], address, want);
    end
  endtask

  // ---------------------------------------------------------------------------------------
  // Directed RESET cases at one address; each ends with the word read back
  // ---------------------------------------------------------------------------------------
  task automatic reset_cases();
    addr_t a;
    addr_t b;
    word_t w0;
    word_t w1;
    int count_at_start;
    a  = addr_t'($urandom);
    b  = a ^ addr_t'($urandom_range(1, PROG_WORDS - 1));
    w0 = word_t'($urandom);
    w1 = other_word(w0);
    write(a, w0);
    drain();

    // rst_ni low at edge n (falling mid-clock before it, rising 1 ps after): the write is
    // dropped, although rst_ni is high again at n+1
    count_at_start = dropped_at_port_edge;
    step(1'b1, 1'b1, a, w1, MID_PS, -1);
    step(1'b0, 1'b0, a, w1, -1, 1);
    expect_count("dropped at the port edge", dropped_at_port_edge - count_at_start, 1);
    drain();
    read(a);
    drain();
    expect_word("write dropped at its edge n", a, w0);

    // rst_ni low at edges n and n+1, the write held at the inputs: dropped at both edges
    step(1'b1, 1'b1, a, w1, 100, -1);
    step(1'b1, 1'b1, a, w1);
    step(1'b1, 1'b0, b, w1, -1, 1);
    drain();
    read(a);
    drain();
    expect_word("write dropped over two edges", a, w0);

    // rst_ni high at edge n, falling 1 ps or 3332 ps after it (just before n+1): the write
    // taken at n is performed at n+1 and the one presented at n+1 is dropped; likewise a read
    // taken at n is on rdata_o in the clock after n+1, during RESET
    for (int fall_ps = 1; fall_ps <= PERIOD_PS - 2; fall_ps += PERIOD_PS - 3) begin
      count_at_start = kept_past_reset;
      w0 = other_word(w0);
      write(a, w0);
      step(1'b1, 1'b1, a, other_word(w0), fall_ps, -1);
      step(1'b0, 1'b0, a, w0, -1, MID_PS);
      expect_count("performed with rst_ni low at n+1", kept_past_reset - count_at_start, 1);
      drain();
      read(a);
      drain();
      expect_word("write kept past RESET at n+1", a, w0);
      count_at_start = reads_checked;
      read(a);
      step(1'b0, 1'b0, a, w1, fall_ps, -1);
      step(1'b0, 1'b0, a, w1, -1, 1);
      drain();
      expect_count("read performed with rst_ni low at n+1", reads_checked - count_at_start, 1);
    end

    // rst_ni high at edge n, then low, and the clock stopped for 20 periods before n+1: the
    // port register has no clear, so the write is performed at the first edge after the
    // clock returns, with rst_ni still low
    count_at_start = kept_past_reset;
    w0 = other_word(w0);
    write(a, w0);
    en = 1'b0;
    we = 1'b0;
    #99;
    rst_n = 1'b0;
    #(HALF_PS);
    clk_run = 1'b0;
    #(20 * PERIOD_PS);
    clk_run = 1'b1;
    @(posedge clk);
    #1;
    step(1'b0, 1'b0, a, w1, -1, MID_PS);
    expect_count("performed after the clock stopped in RESET", kept_past_reset - count_at_start, 1);
    drain();
    read(a);
    drain();
    expect_word("write kept while the clock stopped", a, w0);

    // A pulse just before edge n and one between n and n+1: no edge sees rst_ni low, so the
    // request at n and the one at n+1 are both performed
    w0 = other_word(w0);
    count_at_start = pulses_between_edges;
    step(1'b1, 1'b1, a, w0, 200, 3100);
    step(1'b1, 1'b1, b, w1, 5, 3300);
    step(1'b1, 1'b0, a, w1);
    expect_count("pulses between edges", pulses_between_edges - count_at_start, 2);
    drain();
    expect_word("write under a pulse between edges", a, w0);
    expect_word("write under a second pulse", b, w1);
    read(b);
    drain();
  endtask

  // ---------------------------------------------------------------------------------------
  // RESET for many clocks with a write request in every clock: all dropped, nothing lost
  // ---------------------------------------------------------------------------------------
  task automatic long_reset();
    step(1'b0, 1'b0, '0, '0, MID_PS, -1);
    for (int k = 0; k < 64; k++) step(1'b1, 1'b1, addr_t'($urandom), word_t'($urandom));
    step(1'b0, 1'b0, '0, '0, -1, MID_PS);
    drain();
  endtask

  task automatic read_all(input bit descending);
    int count_at_start;
    count_at_start = reads_checked;
    for (int i = 0; i < PROG_WORDS; i++) read(addr_t'(descending ? PROG_WORDS - 1 - i : i));
    drain();
    expect_count("read-back of every word", reads_checked - count_at_start, PROG_WORDS);
  endtask

  // ---------------------------------------------------------------------------------------
  // Random traffic: back-to-back reads and writes, often at a few hot addresses, with RESET
  // falling and rising at random moments of a clock (never on an edge)
  // ---------------------------------------------------------------------------------------
  task automatic random_traffic(input int clocks);
    addr_t hot[4];
    for (int h = 0; h < 4; h++) hot[h] = addr_t'($urandom);
    for (int k = 0; k < clocks; k++) begin
      addr_t a;
      int fall_at;
      int rise_at;
      a = ($urandom_range(0, 2) == 0) ? hot[$urandom_range(0, 3)] : addr_t'($urandom);
      fall_at = -1;
      rise_at = -1;
      if (rst_n && ($urandom_range(0, 39) == 0)) begin
        fall_at = moment(1, PERIOD_PS - 3);
        // a pulse inside this clock, or a RESET lasting over one or more edges
        if ($urandom_range(0, 2) == 0) rise_at = moment(fall_at + 1, PERIOD_PS - 1);
      end else if (!rst_n && ($urandom_range(0, 2) == 0)) begin
        rise_at = moment(1, PERIOD_PS - 1);
      end
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: step(1'b1, 1'b0, a, word_t'($urandom), fall_at, rise_at);
        3, 4, 5: step(1'b1, 1'b1, a, word_t'($urandom), fall_at, rise_at);
        6: step(1'b0, 1'b1, a, word_t'($urandom), fall_at, rise_at);
        7: step(1'b0, 1'b0, a, word_t'($urandom), fall_at, rise_at);
        default: begin
          // a write and, at the next edge, a read of the same or another address
          step(1'b1, 1'b1, a, word_t'($urandom), fall_at, rise_at);
          step(1'b1, 1'b0, ($urandom_range(0, 1) == 0) ? a : hot[$urandom_range(0, 3)],
               word_t'($urandom));
        end
      endcase
    end
    if (!rst_n) step(1'b0, 1'b0, '0, '0, -1, MID_PS);
    drain();
  endtask

  int seed;
  int count_at_start;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < PROG_WORDS; i++) known[i] = 1'b0;
    // Power-up in RESET; the contents are unknown until written
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle();

    // Every word written twice (the second pass reads the first pass's words through each
    // write's own read), then read back in both orders
    for (int i = 0; i < PROG_WORDS; i++) write(addr_t'(i), word_t'($urandom));
    count_at_start = write_reads_checked;
    for (int i = 0; i < PROG_WORDS; i++) write(addr_t'(i), word_t'($urandom));
    drain();
    expect_count("writes returning the old word", write_reads_checked - count_at_start, PROG_WORDS);
    read_all(1'b0);
    read_all(1'b1);

    // Right after a write: a read of the same word returns the new word, one of another word
    // that word; a request with en_i low does nothing, we_i high or not
    for (int k = 0; k < 64; k++) begin
      addr_t a;
      word_t w;
      a = addr_t'($urandom);
      w = other_word(model[a]);
      write(a, w);
      read(a);
      read(a ^ addr_t'($urandom_range(1, PROG_WORDS - 1)));
      step(1'b0, 1'b1, a, other_word(w));
      step(1'b0, 1'b0, a, other_word(w));
      read(a);
      drain();
      expect_word("write with en_i low", a, w);
    end

    for (int k = 0; k < 16; k++) reset_cases();
    long_reset();
    read_all(1'b0);

    random_traffic(RANDOM_CLOCKS);
    long_reset();
    read_all(1'b1);

    expect_count("reads compared mid-clock", mid_clock_reads, reads_checked);
    if ((read_after_write == 0) || (dropped_at_port_edge == 0) || (kept_past_reset == 0) ||
        (disabled_writes == 0) || (pulses_between_edges == 0)) begin
      $fatal(1, "missed a case: after write %0d, dropped %0d, kept %0d, en_i low %0d, pulses %0d",
             read_after_write, dropped_at_port_edge, kept_past_reset, disabled_writes,
             pulses_between_edges);
    end
    $display("seed %0d: reads %0d (of writes %0d), read after write %0d", seed, reads_checked,
             write_reads_checked, read_after_write);
    $display("requests dropped at edge n %0d, performed past RESET at n+1 %0d",
             dropped_at_port_edge, kept_past_reset);
    $display("we_i with en_i low %0d, RESET pulses between edges %0d", disabled_writes,
             pulses_between_edges);
    $display("TEST PASSED checks=%0d", checks);
    $finish;
  end

  initial begin
    #(64'd2_000_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
