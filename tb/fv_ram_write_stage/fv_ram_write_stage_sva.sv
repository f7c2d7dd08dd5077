// Concurrent-assertion form of the bedrock_ram_write_stage properties proved by the formal
// harness, bound to the write stage: the commit rules of the specification's edge table, and a
// model of the data RAM's 64 words fed by the stage against a reference fed by the requests.
// Every property evaluation is counted in checks.
module fv_ram_write_stage_sva #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [DATA_W-1:0] wdata_i,
    input logic              we_o,
    input logic [ADDR_W-1:0] waddr_o,
    input logic [DATA_W-1:0] wdata_o
);

  localparam int unsigned Words = 2 ** ADDR_W;

  int unsigned checks = 0;
  int unsigned stored = 0;  // writes the array took
  int unsigned dropped_at_commit = 0;  // requested out of reset, rst_ni low at the commit edge
  int unsigned dropped_at_request = 0;  // requested while rst_ni was low at the request edge
  int unsigned same_word_back_to_back = 0;

  // Edges seen since the start: the properties look up to three edges back, and the stage's
  // enables and the RAM model are meaningful only once the first edge (in reset) has passed
  int unsigned edges = 0;
  logic armed;
  always_ff @(posedge clk_i) if (edges < 4) edges <= edges + 1;
  assign armed = (edges >= 3);

  // The data RAM as bedrock_dataram stores the stage's outputs, and as the requests alone say
  // it must be: a request at edge n with rst_ni high at n and n+1 is stored at n+2. Both start
  // from the same contents; the first edge's write (enables not yet cleared) is not taken.
  logic [DATA_W-1:0] ram_q         [Words];
  logic [DATA_W-1:0] ref_q         [Words];
  logic              req_we_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [DATA_W-1:0] req_data_q;
  logic              commit_we_q;
  logic [ADDR_W-1:0] commit_addr_q;
  logic [DATA_W-1:0] commit_data_q;

  initial begin
    for (int unsigned a = 0; a < Words; a++) begin
      ram_q[a] = DATA_W'(a * 37);
      ref_q[a] = DATA_W'(a * 37);
    end
  end

  always_ff @(posedge clk_i) begin
    req_we_q      <= we_i && rst_ni;
    req_addr_q    <= waddr_i;
    req_data_q    <= wdata_i;
    commit_we_q   <= req_we_q && rst_ni && (edges >= 1);
    commit_addr_q <= req_addr_q;
    commit_data_q <= req_data_q;
    if ((edges >= 1) && we_o) ram_q[waddr_o] <= wdata_o;
    if ((edges >= 1) && commit_we_q) ref_q[commit_addr_q] <= commit_data_q;
  end

  // The array's previous write, for the back-to-back count
  logic              last_we_q;
  logic [ADDR_W-1:0] last_addr_q;
  logic [DATA_W-1:0] last_data_q;
  always_ff @(posedge clk_i) begin
    if (armed && we_o) stored <= stored + 1;
    if (armed && req_we_q && !rst_ni) dropped_at_commit <= dropped_at_commit + 1;
    if (armed && we_i && !rst_ni) dropped_at_request <= dropped_at_request + 1;
    if (armed && we_o && last_we_q && (waddr_o == last_addr_q) && (wdata_o != last_data_q))
      same_word_back_to_back <= same_word_back_to_back + 1;
    last_we_q   <= we_o;
    last_addr_q <= waddr_o;
    last_data_q <= wdata_o;
  end

  // Request history: sampled at an edge, index k is what the edge k edges back sampled
  logic              hist_we_q   [1:3];
  logic              hist_rst_n_q[1:3];
  logic [ADDR_W-1:0] hist_addr_q [1:3];
  logic [DATA_W-1:0] hist_data_q [1:3];
  always_ff @(posedge clk_i) begin
    hist_we_q[1]    <= we_i;
    hist_rst_n_q[1] <= rst_ni;
    hist_addr_q[1]  <= waddr_i;
    hist_data_q[1]  <= wdata_i;
    for (int k = 2; k <= 3; k++) begin
      hist_we_q[k]    <= hist_we_q[k-1];
      hist_rst_n_q[k] <= hist_rst_n_q[k-1];
      hist_addr_q[k]  <= hist_addr_q[k-1];
      hist_data_q[k]  <= hist_data_q[k-1];
    end
  end

  // Commit rules, sampled at the edge where the array uses the stage's outputs (n+2)
  we_only_for_request :
  assert property (@(posedge clk_i) disable iff (!armed)
                   we_o |-> hist_we_q[2] && hist_rst_n_q[2] && hist_rst_n_q[1])
    checks++;
  else $fatal(1, "we_o without a request two edges back out of reset at both edges");
  write_of_one_request :
  assert property (@(posedge clk_i) disable iff (!armed)
                   we_o |-> (waddr_o == hist_addr_q[2]) && (wdata_o == hist_data_q[2]))
    checks++;
  else
    $fatal(
        1, "write %h to %h, requested %h to %h", wdata_o, waddr_o, hist_data_q[2], hist_addr_q[2]
    );
  request_committed :
  assert property (@(posedge clk_i) disable iff (!armed) we_i && rst_ni ##1 rst_ni |=> we_o)
    checks++;
  else $fatal(1, "request out of reset at its edge and the next was not committed");
  address_data_follow :
  assert property (@(posedge clk_i) disable iff (!armed)
                   (waddr_o == hist_addr_q[2]) && (wdata_o == hist_data_q[2]))
    checks++;
  else $fatal(1, "waddr_o %h wdata_o %h, not the request of two edges back", waddr_o, wdata_o);

  // The RAM model, word by word: a word changes only at the address of the request stored at
  // the last edge (sampled at n+3: requested at n, committed at n+1), only to its whole byte,
  // and holds what the reference says
  for (genvar a = 0; a < Words; a++) begin : gen_word
    logic [DATA_W-1:0] word;
    logic [DATA_W-1:0] ref_word;
    logic [DATA_W-1:0] word_prev_q;  // the word one edge earlier
    logic              changed;
    assign word = ram_q[a];
    assign ref_word = ref_q[a];
    always_ff @(posedge clk_i) word_prev_q <= word;
    assign changed = (word != word_prev_q);
    word_change_addressed :
    assert property (@(posedge clk_i) disable iff (!armed)
                     changed |-> hist_we_q[3] && hist_rst_n_q[3] && hist_rst_n_q[2] &&
                     (hist_addr_q[3] == ADDR_W'(a)))
      checks++;
    else $fatal(1, "RAM word %0d changed without a committed request to it", a);
    word_change_whole :
    assert property (@(posedge clk_i) disable iff (!armed) changed |-> word == hist_data_q[3])
      checks++;
    else $fatal(1, "RAM word %0d became %h, requested %h", a, word, hist_data_q[3]);
    word_as_reference :
    assert property (@(posedge clk_i) disable iff (!armed) word == ref_word) checks++;
    else $fatal(1, "RAM word %0d is %h, the requests say %h", a, word, ref_word);
  end

  // The array's inputs change only at clock edges (a direct form of "registered only", which
  // the synchronous proof states as the equalities above)
  realtime last_edge_time = 0.0;
  always @(posedge clk_i) last_edge_time = $realtime;
  always @(we_o or waddr_o or wdata_o) begin
    if (armed) begin
      checks++;
      if ($realtime != last_edge_time)
        $fatal(1, "RAM write port changed at %0t, between clock edges", $realtime);
    end
  end

endmodule
