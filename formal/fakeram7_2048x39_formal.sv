// Formal-only stand-in for the ASAP7 fakeram7_2048x39 macro, with the macro's port list: one word,
// at an address chosen freely and fixed for the whole trace, is stored as the macro stores it;
// a read of it returns the word as it was before that clock's write. A read of any other word,
// and the output in a clock without ce_in, is a free value, so a proof relies on nothing else.
// The module carries the macro's name; the file name tells this stand-in from the model and stub
module fakeram7_2048x39 (
    output logic [38:0] rd_out,
    input  logic [10:0] addr_in,
    input  logic        we_in,
    input  logic [38:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  // Left undriven on purpose: the formal flow gives an undriven net a free value in every step
  logic [10:0] any_addr;
  logic [38:0] any_rdata;

  // The watched address: free in the first step, then held for the rest of the trace. It is a
  // driven net, so that a harness reading it sees this one value, not a free value of its own.
  logic        watch_fixed_q = 1'b0;
  logic [10:0] watch_addr_q;
  logic [10:0] watch_addr;
  assign watch_addr = watch_fixed_q ? watch_addr_q : any_addr;
  always_ff @(posedge clk) begin
    watch_fixed_q <= 1'b1;
    watch_addr_q  <= watch_addr;
  end

  // The watched word has no reset (any power-up value), like every word of the macro
  logic [38:0] watch_word_q;
  always_ff @(posedge clk) begin
    if (ce_in && we_in && (addr_in == watch_addr)) watch_word_q <= wd_in;
    rd_out <= (ce_in && (addr_in == watch_addr)) ? watch_word_q : any_rdata;
  end

endmodule
