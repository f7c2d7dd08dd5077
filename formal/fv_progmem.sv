// Formal harness for bedrock_progmem on a stand-in of its macro that stores one word at a free,
// fixed address: free requests and a free rst_ni (taken at clock edges only), the request history
// of the specification's edge table, the macro's pins against it, and the watched word end to end.
module fv_progmem
  import bedrock_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 en_i,
    input logic                 we_i,
    input logic [     PC_W-1:0] addr_i,
    input logic [PM_WORD_W-1:0] wdata_i
);

  localparam int unsigned MACRO_W = 39;

  logic [PM_WORD_W-1:0] rdata;

  bedrock_progmem u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata)
  );

  // The macro's pins, which the specification names, and the stand-in's watched address; the
  // wrapper's instance of the macro is the one hierarchical name the harness needs
  logic               ce;
  logic               mwe;
  logic [   PC_W-1:0] maddr;
  logic [MACRO_W-1:0] mwd;
  logic [   PC_W-1:0] watch_addr;
  assign ce         = u_dut.u_macro.ce_in;
  assign mwe        = u_dut.u_macro.we_in;
  assign maddr      = u_dut.u_macro.addr_in;
  assign mwd        = u_dut.u_macro.wd_in;
  assign watch_addr = u_dut.u_macro.watch_addr;

  // ---------------------------------------------------------------------------------------
  // Request history. A formal step is the clock period after an edge; what a step's inputs
  // hold is what the next edge samples. In the step after edge n the macro's pins must be the
  // port register of edge n (the table's row n) and the macro acts on them at the edge that
  // ends the step (row n+1). Before the first edge the port register holds power-up values,
  // so the pin properties start after it.
  // ---------------------------------------------------------------------------------------
  logic                 past_q = 1'b0;
  logic                 hist_en_q;
  logic                 hist_we_q;
  logic                 hist_rst_n_q;
  logic [     PC_W-1:0] hist_addr_q;
  logic [PM_WORD_W-1:0] hist_data_q;
  always_ff @(posedge clk_i) begin
    past_q       <= 1'b1;
    hist_en_q    <= en_i;
    hist_we_q    <= we_i;
    hist_rst_n_q <= rst_ni;
    hist_addr_q  <= addr_i;
    hist_data_q  <= wdata_i;
  end

  // The access the macro must do at the end of this step, from the requests alone
  logic req_access;
  logic req_write;
  assign req_access = hist_en_q && hist_rst_n_q;
  assign req_write  = hist_en_q && hist_we_q && hist_rst_n_q;

  // ---------------------------------------------------------------------------------------
  // The watched word as the port's requests say it must be: known once a request wrote it.
  // A request that reads it (a write reads too) shows the word as it was before its own write
  // on rdata_o in the step after the macro's edge, the only step where rdata_o is defined.
  // The first edge acts on the power-up port register, so it is not counted.
  // ---------------------------------------------------------------------------------------
  logic                 ref_known_q = 1'b0;
  logic [PM_WORD_W-1:0] ref_word_q;
  logic                 exp_read_q = 1'b0;
  logic [PM_WORD_W-1:0] exp_word_q;
  // History for the cover points: the last edge's write of the watched word, and a write of
  // another word since the watched one was first written
  logic                 wrote_watch_q = 1'b0;
  logic                 wrote_other_q = 1'b0;
  always_ff @(posedge clk_i) begin
    if (past_q) begin
      exp_read_q <= req_access && (hist_addr_q == watch_addr) && ref_known_q;
      exp_word_q <= ref_word_q;
      if (req_write && (hist_addr_q == watch_addr)) begin
        ref_known_q <= 1'b1;
        ref_word_q  <= hist_data_q;
      end
      wrote_watch_q <= req_write && (hist_addr_q == watch_addr);
      if (ref_known_q && req_write && (hist_addr_q != watch_addr)) wrote_other_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------------------
  always_comb begin
    if (past_q) begin
      // An access only for a request with en_i and rst_ni high at its edge; a write only
      // for one with en_i, we_i and rst_ni high
      assert (!ce || (hist_en_q && hist_rst_n_q));
      assert (!(ce && mwe) || (hist_en_q && hist_we_q && hist_rst_n_q));
      // Such a request is performed at the next edge, whatever rst_ni is by then
      assert (!req_access || ce);
      assert (!req_write || (ce && mwe));
      // rst_ni low at edge n: no access and no write enable at n+1
      assert (hist_rst_n_q || (!ce && !mwe));
      // The enables are the port register's as the table writes them, in every clock
      assert (ce == (hist_en_q && hist_rst_n_q));
      assert (mwe == (hist_we_q && hist_rst_n_q));
      // Address and data are those of the last edge in every clock, access or not; the
      // macro's upper bits are written as zero
      assert (maddr == hist_addr_q);
      assert (mwd[PM_WORD_W-1:0] == hist_data_q);
      assert (mwd[MACRO_W-1:PM_WORD_W] == '0);
    end
    // End to end: a read of the watched word returns the last word written there through the
    // port, two edges after its request; a write of any other word never changes it
    if (exp_read_q) assert (rdata == exp_word_q);
  end

  always_comb begin
    if (past_q) begin
      // A read of the watched word right after its write, and one at a later edge
      cover (exp_read_q && wrote_watch_q);
      cover (exp_read_q && !wrote_watch_q);
      // A request dropped by rst_ni low at its edge, and one performed with rst_ni low at the
      // next edge
      cover (hist_en_q && hist_we_q && !hist_rst_n_q && (hist_addr_q == watch_addr));
      cover (req_write && (hist_addr_q == watch_addr) && !rst_ni);
      // A read of the watched word after a write of another word
      cover (exp_read_q && wrote_other_q);
    end
  end

endmodule
