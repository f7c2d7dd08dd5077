// Write port in front of a flop RAM that RESET does not clear: the request goes through two
// register stages, so the RAM's enable, address and data change only at clock edges, and a
// write in flight when RESET asserts is stored whole (two edges after its request) or not at all.
`include "bedrock_assert.svh"
module bedrock_ram_write_stage #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Request, possibly decoded from registers that RESET clears asynchronously
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [DATA_W-1:0] wdata_i,
    // To the RAM's write port: all registered, none cleared asynchronously
    output logic              we_o,
    output logic [ADDR_W-1:0] waddr_o,
    output logic [DATA_W-1:0] wdata_o
);

  `ELAB_ASSERT(gen_addr_w_check, ADDR_W >= 1, "bedrock_ram_write_stage: ADDR_W must be at least 1")
  `ELAB_ASSERT(gen_data_w_check, DATA_W >= 1, "bedrock_ram_write_stage: DATA_W must be at least 1")

  // Request stage. Its inputs may still be settling from RESET's asynchronous clear at this
  // edge, so what it holds is trusted only if the next edge still finds the block out of reset.
  // Both enables may sample rst_ni as it falls, so they are marked as synchronizer flops
  (* async_reg = "true" *) logic req_we_q;
  logic [ADDR_W-1:0] req_addr_q;
  logic [DATA_W-1:0] req_data_q;
  // Commit stage: its enable is the one decision, taken at an edge a whole period after the
  // request was captured; address and data are copies of stable registers
  (* async_reg = "true" *) logic commit_we_q;
  logic [ADDR_W-1:0] commit_addr_q;
  logic [DATA_W-1:0] commit_data_q;

  // Both enables clear synchronously: an asynchronous clear would move the RAM's enable inside
  // its setup window and let each bit of the addressed word take its old or new value alone.
  // rst_ni may fall near an edge, so each enable flop samples it as a synchronizer's first
  // stage would, and the RAM uses it a period later, when it has settled with the probability
  // of a one-flop synchronizer with a whole period to resolve.
  always_ff @(posedge clk_i) begin
    req_we_q    <= we_i && rst_ni;
    commit_we_q <= req_we_q && rst_ni;
  end

  // Datapath registers without reset: RESET's edge never reaches them
  always_ff @(posedge clk_i) begin
    req_addr_q    <= waddr_i;
    req_data_q    <= wdata_i;
    commit_addr_q <= req_addr_q;
    commit_data_q <= req_data_q;
  end

  assign we_o    = commit_we_q;
  assign waddr_o = commit_addr_q;
  assign wdata_o = commit_data_q;

`ifndef SYNTHESIS
  // Checks. Those across RESET are written without the reset's disable and without $past, so
  // that they hold from the first edge; the datapath one is off in reset like every module's
  logic reset_low;
  logic [ADDR_W+DATA_W-1:0] request_word;
  logic [ADDR_W+DATA_W-1:0] commit_word;
  assign reset_low    = !rst_ni;
  assign request_word = {req_addr_q, req_data_q};
  assign commit_word  = {commit_addr_q, commit_data_q};
  `ASSERT(no_commit_after_reset_edge, reset_low |=> !commit_we_q, clk_i, 1'b1)
  `ASSERT(no_request_after_reset_edge, reset_low |=> !req_we_q, clk_i, 1'b1)
  `ASSERT(commit_only_from_request, !req_we_q |=> !commit_we_q, clk_i, 1'b1)
  // A RESET in the very time step of the commit edge may or may not be seen by the commit
  // flop (the order of the two is not defined), so a reset seen after that edge excuses it
  `ASSERT(request_committed_when_running, req_we_q && rst_ni |=> commit_we_q || reset_low, clk_i,
          1'b1)
  `ASSERT(commit_carries_request, commit_word == $past(request_word), clk_i, rst_ni)
  `ASSERT(waddr_known_when_requested, we_i && rst_ni |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `COVER(cover_request_dropped_by_reset, req_we_q && reset_low, clk_i, 1'b1)
`endif

endmodule
