// Occupancy model of one bedrock_async_fifo from its two ports (beats written minus beats read,
// output register included), checked against the FIFO's depth: never more than DEPTH beats;
// once every read has had SYNC_STAGES + 2 write clocks to cross, ready exactly while fewer
// than DEPTH beats are held; once every write has had SYNC_STAGES + 2 read clocks, valid
// exactly while a beat is held. Keeps the largest occupancy seen since clear_max().
module bedrock_tb_fifo_occupancy #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned SYNC_STAGES = 2,
    parameter string NAME = "fifo"
) (
    input logic wr_clk_i,
    input logic wr_rst_ni,
    input logic wr_valid_i,
    input logic wr_ready_i,
    input logic rd_clk_i,
    input logic rd_rst_ni,
    input logic rd_valid_i,
    input logic rd_ready_i
);

  localparam int unsigned CROSS_EDGES = SYNC_STAGES + 2;  // a pointer seen by the other side
  localparam int unsigned SETTLE_EDGES = 2 * SYNC_STAGES + 4;  // both sides out of reset
  localparam int unsigned READ_BUBBLE_EDGES = 2;  // the output register refilled after a read

  longint unsigned checks = 0;
  longint unsigned writes = 0;
  longint unsigned reads = 0;
  int unsigned occupancy = 0;
  int unsigned max_occupancy = 0;

  longint unsigned wr_edges = 0;
  longint unsigned rd_edges = 0;
  longint unsigned wr_edges_at_read = 0;
  longint unsigned rd_edges_at_write = 0;
  longint unsigned rd_edges_at_read = 0;
  int unsigned wr_settled = 0;
  int unsigned rd_settled = 0;
  // Falling edges the comparisons below ran at, from the first rising edge on
  longint unsigned wr_falls = 0;
  longint unsigned rd_falls = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) $fatal(1, "CHECK FAILED at %0t ps: %s FIFO: %s", $realtime, NAME, what);
  endfunction

  // Each rising edge after the first follows exactly one falling edge: a falling edge dropped
  // by the simulator fails here instead of skipping that edge's comparison in silence. The
  // simulator, Verilator 5, has been seen to drop one for a process like the two below when a
  // timed process resumes from a delay at the edge and then waits on the same clock.
  function automatic void check_falls(string side, longint unsigned falls, longint unsigned rises);
    if (rises > 0 && falls != rises) begin
      $fatal(1, "CHECK FAILED at %0t ps: %s FIFO: %0d %s clock falling edges seen for %0d rising",
             $realtime, NAME, falls, side, rises);
    end
  endfunction

  function automatic void clear_max();
    max_occupancy = occupancy;
  endfunction

  function automatic void update();
    check(reads <= writes, $sformatf("%0d beats read, %0d written", reads, writes));
    occupancy = int'(writes - reads);
    check(occupancy <= DEPTH, $sformatf("%0d beats held, DEPTH %0d", occupancy, DEPTH));
    if (occupancy > max_occupancy) max_occupancy = occupancy;
  endfunction

  // RESET empties the FIFO on both sides at once
  always @(negedge wr_rst_ni or negedge rd_rst_ni) begin
    writes = 0;
    reads = 0;
    occupancy = 0;
    wr_settled = 0;
    rd_settled = 0;
  end

  always @(posedge wr_clk_i) begin
    check_falls("write", wr_falls, wr_edges);
    wr_edges++;
    // Each side runs from its own reset release; the other may still be in reset
    if (!wr_rst_ni || !rd_rst_ni) wr_settled = 0;
    else if (wr_settled < SETTLE_EDGES) wr_settled++;
    if (wr_rst_ni) begin
      if (wr_valid_i && wr_ready_i) begin
        writes++;
        rd_edges_at_write = rd_edges;
      end
    end
  end

  always @(posedge rd_clk_i) begin
    check_falls("read", rd_falls, rd_edges);
    rd_edges++;
    if (!wr_rst_ni || !rd_rst_ni) rd_settled = 0;
    else if (rd_settled < SETTLE_EDGES) rd_settled++;
    if (rd_rst_ni) begin
      if (rd_valid_i && rd_ready_i) begin
        reads++;
        wr_edges_at_read = wr_edges;
        rd_edges_at_read = rd_edges;
      end
    end
  end

  // Between edges: ready and valid as they stand for the next edge
  always @(negedge wr_clk_i) begin
    if (wr_edges > 0) wr_falls++;
    if (wr_rst_ni || rd_rst_ni) update();
    if (wr_rst_ni && rd_rst_ni) begin
      if (wr_settled >= SETTLE_EDGES && rd_settled >= SETTLE_EDGES &&
          wr_edges - wr_edges_at_read >= CROSS_EDGES) begin
        check(wr_ready_i === (occupancy < DEPTH), $sformatf(
              "write ready %b with %0d of %0d beats held", wr_ready_i, occupancy, DEPTH));
      end
    end
  end

  always @(negedge rd_clk_i) begin
    if (rd_edges > 0) rd_falls++;
    if (wr_rst_ni || rd_rst_ni) update();
    if (wr_rst_ni && rd_rst_ni) begin
      if (wr_settled >= SETTLE_EDGES && rd_settled >= SETTLE_EDGES &&
          rd_edges - rd_edges_at_write >= CROSS_EDGES &&
          rd_edges - rd_edges_at_read >= READ_BUBBLE_EDGES) begin
        check(rd_valid_i === (occupancy > 0), $sformatf(
              "read valid %b with %0d beats held", rd_valid_i, occupancy));
      end
    end
  end
endmodule
