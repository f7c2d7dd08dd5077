// Formal harness for bedrock_ram_write_stage: free requests and a free rst_ni (low in the first
// clock, then any sequence, taken by the stage at clock edges only), the request history of the
// specification's edge table, and the data RAM's write port modelled at one symbolic address.
module fv_ram_write_stage #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 8
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [DATA_W-1:0] wdata_i,
    // The one RAM word the model follows; any address, fixed for the whole trace
    input logic [ADDR_W-1:0] watch_addr_i
);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [DATA_W-1:0] wdata;

  bedrock_ram_write_stage #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(wdata_i),
      .we_o   (we),
      .waddr_o(waddr),
      .wdata_o(wdata)
  );

  // ---------------------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------------------
  logic init_q = 1'b1;
  logic past_q = 1'b0;  // one edge seen: the stage's enables have been cleared once
  logic past2_q = 1'b0;  // two edges seen: the RAM model has a previous value
  logic [ADDR_W-1:0] watch_addr_q;
  always_ff @(posedge clk_i) begin
    init_q       <= 1'b0;
    past_q       <= 1'b1;
    past2_q      <= past_q;
    watch_addr_q <= watch_addr_i;
  end

  always_comb begin
    if (init_q) assume (!rst_ni);
    if (!init_q) assume (watch_addr_i == watch_addr_q);
  end

  // ---------------------------------------------------------------------------------------
  // Request history, from the specification's edge table. A formal step is the clock period
  // after an edge; what a step's inputs hold is what the next edge samples. With m the edge
  // that ends the current step, the array stores at m (edge n+2 of the table) what the stage
  // shows now, which must be: the request sampled at edge m-2 (n: we_i and rst_ni, waddr_i,
  // wdata_i), kept by the commit edge m-1 (n+1) only if rst_ni was high there too. Index 1
  // holds what edge m-1 sampled, index 2 what edge m-2 sampled; rst_ni reads low before the
  // first edge, as the environment starts in reset.
  // ---------------------------------------------------------------------------------------
  logic              hist1_we_q = 1'b0;
  logic              hist1_rst_n_q = 1'b0;
  logic [ADDR_W-1:0] hist1_addr_q;
  logic [DATA_W-1:0] hist1_data_q;
  logic              hist2_we_q = 1'b0;
  logic              hist2_rst_n_q = 1'b0;
  logic [ADDR_W-1:0] hist2_addr_q;
  logic [DATA_W-1:0] hist2_data_q;

  always_ff @(posedge clk_i) begin
    hist1_we_q    <= we_i;
    hist1_rst_n_q <= rst_ni;
    hist1_addr_q  <= waddr_i;
    hist1_data_q  <= wdata_i;
    hist2_we_q    <= hist1_we_q;
    hist2_rst_n_q <= hist1_rst_n_q;
    hist2_addr_q  <= hist1_addr_q;
    hist2_data_q  <= hist1_data_q;
  end

  // The write the array must take at edge m: requested at m-2 with rst_ni high there and at m-1
  logic              exp_we;
  logic [ADDR_W-1:0] exp_addr;
  logic [DATA_W-1:0] exp_data;
  assign exp_we   = hist2_we_q && hist2_rst_n_q && hist1_rst_n_q;
  assign exp_addr = hist2_addr_q;
  assign exp_data = hist2_data_q;

  // ---------------------------------------------------------------------------------------
  // The data RAM at the watched address: ram_word_q is the word as bedrock_dataram stores it
  // from the stage's outputs, ref_word_q the word as the requests alone say it must be. The
  // RAM holds anything at power-up, so both start from one arbitrary value after the first
  // edge (which writes from enables not yet cleared).
  // ---------------------------------------------------------------------------------------
  logic [DATA_W-1:0] ram_word_q;
  logic [DATA_W-1:0] ref_word_q;
  logic [DATA_W-1:0] ram_prev_q;  // the RAM word one edge earlier
  logic              store_we_q;  // the write the last edge had to take
  logic [ADDR_W-1:0] store_addr_q;
  logic [DATA_W-1:0] store_data_q;

  always_ff @(posedge clk_i) begin
    if (past_q && we && (waddr == watch_addr_i)) ram_word_q <= wdata;
    if (past_q && exp_we && (exp_addr == watch_addr_i)) ref_word_q <= exp_data;
    ram_prev_q   <= ram_word_q;
    store_we_q   <= exp_we;
    store_addr_q <= exp_addr;
    store_data_q <= exp_data;
  end

  always_comb begin
    if (init_q) assume (ram_word_q == ref_word_q);
  end

  // ---------------------------------------------------------------------------------------
  // Properties. Together the first three say that the array's inputs, whenever the array uses
  // them, are exactly registers of the last two edges, so they depend on nothing else (rst_ni
  // between edges included).
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (past_q) begin
      // we_o only for a request two edges back with rst_ni high at its edge and the next
      assert (!we || exp_we);
      // With we_o, the address and data of that one request: never a mix of two
      assert (!we || ((waddr == exp_addr) && (wdata == exp_data)));
      // Such a request is always committed
      assert (!exp_we || we);
    end
    if (past2_q) begin
      // Address and data registers have no reset and follow the table in every clock, with
      // or without a request (from the second edge on: before it they hold power-up values)
      assert ((waddr == exp_addr) && (wdata == exp_data));
      // A RAM word changes only where the last edge's write was addressed, and only to the
      // whole requested byte
      assert ((ram_word_q == ram_prev_q) || (store_we_q && (store_addr_q == watch_addr_i)));
      assert ((ram_word_q == ram_prev_q) || (ram_word_q == store_data_q));
    end
    // The RAM holds exactly what the requests put there: every other address unchanged
    assert (ram_word_q == ref_word_q);
  end

  always_comb begin
    if (past2_q) begin
      // A write stored, one dropped at its commit edge, one captured while RESET was low
      cover (store_we_q && (store_addr_q == watch_addr_i) && (ram_word_q != ram_prev_q));
      cover (hist2_we_q && hist2_rst_n_q && !hist1_rst_n_q);
      cover (hist2_we_q && !hist2_rst_n_q && hist1_rst_n_q);
      // Two writes back to back to the watched word
      cover (store_we_q && exp_we && (store_addr_q == watch_addr_i) && (exp_addr == watch_addr_i)
             && (store_data_q != exp_data));
    end
  end

endmodule
