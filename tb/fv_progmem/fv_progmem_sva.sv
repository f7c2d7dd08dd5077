// Concurrent-assertion form of the bedrock_progmem properties proved by the formal harness, on the
// port and the macro's pins: enables, address and data at the macro as the port register of the
// last edge, and every word of a 2,048-word reference read back two edges after its request.
// Every property evaluation is counted in checks.
module fv_progmem_sva
  import bedrock_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 en_i,
    input logic                 we_i,
    input logic [     PC_W-1:0] addr_i,
    input logic [PM_WORD_W-1:0] wdata_i,
    input logic [PM_WORD_W-1:0] rdata_o,
    // The macro's pins
    input logic                 ce_in,
    input logic                 we_in,
    input logic [     PC_W-1:0] addr_in,
    input logic [         38:0] wd_in
);

  localparam int unsigned MACRO_W = 39;

  int unsigned checks = 0;
  int unsigned reads_checked = 0;
  int unsigned dropped_at_request = 0;  // en_i high, rst_ni low at the request's edge
  int unsigned kept_past_reset = 0;  // taken out of reset, rst_ni low at the macro's edge
  int unsigned read_after_write = 0;  // a read of the word the previous access wrote

  // Edges seen: the port register holds power-up values until the first edge, and the
  // history below one edge back, so the properties start at the second edge
  int unsigned edges = 0;
  logic armed;
  always_ff @(posedge clk_i) if (edges < 3) edges <= edges + 1;
  assign armed = (edges >= 2);

  // ---------------------------------------------------------------------------------------
  // Request history: sampled at an edge, what the previous edge sampled (edge n, the port
  // register's row of the table), when the macro uses its pins (edge n+1)
  // ---------------------------------------------------------------------------------------
  logic                 hist_en_q = 1'b0;
  logic                 hist_we_q = 1'b0;
  logic                 hist_rst_n_q = 1'b0;
  logic [     PC_W-1:0] hist_addr_q;
  logic [PM_WORD_W-1:0] hist_data_q;
  always_ff @(posedge clk_i) begin
    hist_en_q    <= en_i;
    hist_we_q    <= we_i;
    hist_rst_n_q <= rst_ni;
    hist_addr_q  <= addr_i;
    hist_data_q  <= wdata_i;
  end

  logic               req_access;  // the access the macro must do at this edge
  logic               req_write;
  logic [MACRO_W-1:0] req_wd;  // the macro's write data for it
  assign req_access = hist_en_q && hist_rst_n_q;
  assign req_write  = hist_en_q && hist_we_q && hist_rst_n_q;
  assign req_wd     = {{(MACRO_W - PM_WORD_W) {1'b0}}, hist_data_q};

  // ---------------------------------------------------------------------------------------
  // Pin properties
  // ---------------------------------------------------------------------------------------
  access_only_for_request :
  assert property (@(posedge clk_i) disable iff (!armed) ce_in |-> hist_en_q && hist_rst_n_q)
    checks++;
  else $fatal(1, "macro access without en_i and rst_ni high at the previous edge");
  write_only_for_request :
  assert property (@(posedge clk_i) disable iff (!armed)
                   ce_in && we_in |-> hist_en_q && hist_we_q && hist_rst_n_q)
    checks++;
  else $fatal(1, "macro write without en_i, we_i and rst_ni high at the previous edge");
  request_performed :
  assert property (@(posedge clk_i) disable iff (!armed) req_access |-> ce_in) checks++;
  else $fatal(1, "request out of reset at its edge not performed at the next");
  write_performed :
  assert property (@(posedge clk_i) disable iff (!armed) req_write |-> ce_in && we_in) checks++;
  else $fatal(1, "write out of reset at its edge not performed at the next");
  no_access_after_reset_edge :
  assert property (@(posedge clk_i) disable iff (!armed) !hist_rst_n_q |-> !ce_in && !we_in)
    checks++;
  else $fatal(1, "macro enable at the edge after one with rst_ni low");
  enables_as_table :
  assert property (@(posedge clk_i) disable iff (!armed)
                   (ce_in == req_access) && (we_in == (hist_we_q && hist_rst_n_q)))
    checks++;
  else $fatal(1, "ce_in %b we_in %b, not the port register of the previous edge", ce_in, we_in);
  address_data_follow :
  assert property (@(posedge clk_i) disable iff (!armed)
                   (addr_in == hist_addr_q) && (wd_in == req_wd))
    checks++;
  else
    $fatal(
        1,
        "addr_in %h wd_in %h, not addr_i %h wdata_i %h of the previous edge",
        addr_in,
        wd_in,
        hist_addr_q,
        hist_data_q
    );

  // ---------------------------------------------------------------------------------------
  // End to end: the reference memory fed by the requests alone. Port register at edge n,
  // access at n+1 (read of the old word, then the write), word on rdata_o until n+2, where
  // it is sampled. A word is compared once the port has written it; the first edge acts on
  // the power-up port register and is not counted.
  // ---------------------------------------------------------------------------------------
  logic [PM_WORD_W-1:0] ref_q               [PROG_WORDS];
  bit                   known_q             [PROG_WORDS] = '{default: 1'b0};
  logic                 exp_read_q = 1'b0;
  logic [     PC_W-1:0] exp_addr_q;
  logic [PM_WORD_W-1:0] exp_word_q;
  logic                 last_write_q = 1'b0;
  logic [     PC_W-1:0] last_write_addr_q;

  always_ff @(posedge clk_i) begin
    exp_read_q <= (edges >= 1) && req_access && known_q[hist_addr_q];
    exp_addr_q <= hist_addr_q;
    exp_word_q <= ref_q[hist_addr_q];
    if ((edges >= 1) && req_write) begin
      ref_q[hist_addr_q]   <= hist_data_q;
      known_q[hist_addr_q] <= 1'b1;
    end
    last_write_q      <= (edges >= 1) && req_write;
    last_write_addr_q <= hist_addr_q;
    if (armed && en_i && !rst_ni) dropped_at_request <= dropped_at_request + 1;
    if (armed && req_access && !rst_ni) kept_past_reset <= kept_past_reset + 1;
    if (armed && req_access && !req_write && last_write_q && (hist_addr_q == last_write_addr_q))
      read_after_write <= read_after_write + 1;
    if (exp_read_q) reads_checked <= reads_checked + 1;
  end

  read_returns_reference :
  assert property (@(posedge clk_i) exp_read_q |-> rdata_o == exp_word_q) checks++;
  else
    $fatal(1, "read of %03h: rdata_o %04h, the requests say %04h", exp_addr_q, rdata_o, exp_word_q);

  // The macro's inputs change only at clock edges, RESET or not (a direct form of "the port
  // register is the macro's only input", which the synchronous proof states as equalities)
  realtime last_edge_time = 0.0;
  always @(posedge clk_i) last_edge_time = $realtime;
  always @(ce_in or we_in or addr_in or wd_in) begin
    if (armed) begin
      checks++;
      if ($realtime != last_edge_time)
        $fatal(1, "macro input changed at %0t, between clock edges", $realtime);
    end
  end

endmodule
