// Program memory, 2048 words of 13 bits (8 data and 5 SECDED check bits), one port: a wrapper
// around one ASAP7 fakeram7_2048x39 macro (upper 26 bits tied off) with a port register in
// front of it, so that every macro input changes only at a clock edge, RESET or not.
`include "bedrock_assert.svh"
module bedrock_progmem
  import bedrock_pkg::*;
(
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [     PC_W-1:0] addr_i,
    input  logic [PM_WORD_W-1:0] wdata_i,
    output logic [PM_WORD_W-1:0] rdata_o
);

  localparam int unsigned MACRO_W = 39;

  // Port register: the macro's only inputs. Its enables sample rst_ni as it falls, like a
  // synchronizer's first flop, and the macro uses them a whole period later
  (* async_reg = "true" *) logic port_en_q;
  (* async_reg = "true" *) logic port_we_q;
  logic [PC_W-1:0] port_addr_q;
  logic [PM_WORD_W-1:0] port_wdata_q;
  logic [MACRO_W-1:0] macro_rdata;

  // The enables clear synchronously. An asynchronous clear would move CE and WE at RESET's
  // own time, inside the macro's setup or hold window, where an SRAM may write some cells of
  // the addressed word and not others. Their inputs come from the owners' enable flops, which
  // RESET clears asynchronously: they can only fall, so a RESET near this edge leaves each
  // enable 0 or 1, never a request that was not made.
  always_ff @(posedge clk_i) begin
    port_en_q <= en_i && rst_ni;
    port_we_q <= we_i && rst_ni;
  end

  // Address and write data without reset, loaded at every edge: their inputs are the owners'
  // datapath registers, also without reset, so RESET never moves them. An access captured
  // here while RESET is settling is dropped at the next edge (rst_ni is low by then for a
  // whole period); one captured cleanly meets the macro's edge whole
  always_ff @(posedge clk_i) begin
    port_addr_q  <= addr_i;
    port_wdata_q <= wdata_i;
  end

  fakeram7_2048x39 u_macro (
      .rd_out (macro_rdata),
      .addr_in(port_addr_q),
      .we_in  (port_we_q),
      .wd_in  ({{(MACRO_W - PM_WORD_W) {1'b0}}, port_wdata_q}),
      .clk    (clk_i),
      .ce_in  (port_en_q)
  );

  assign rdata_o = macro_rdata[PM_WORD_W-1:0];

  // Bits 38:13 are written as zero and never read: the macro is wider than a program word
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MACRO_W-PM_WORD_W-1:0] unused_rdata;
  assign unused_rdata = macro_rdata[MACRO_W-1:PM_WORD_W];
  /* verilator lint_on UNUSEDSIGNAL */

`ifndef SYNTHESIS
  // Checks across RESET are written without the reset's disable, so that they hold from the
  // first edge; a reset seen in the commit edge's own time step is excused, as its order
  // against the flops is not defined in simulation
  logic reset_low;
  assign reset_low = !rst_ni;
  `ASSERT(no_access_after_reset_edge, reset_low |=> !port_en_q && !port_we_q, clk_i, 1'b1)
  `ASSERT(access_only_as_requested, !en_i |=> !port_en_q, clk_i, 1'b1)
  `ASSERT(write_only_as_requested, !we_i |=> !port_we_q, clk_i, 1'b1)
  `ASSERT(access_kept_when_running, en_i && rst_ni |=> port_en_q || reset_low, clk_i, 1'b1)
  `ASSERT(write_kept_when_running, we_i && rst_ni |=> port_we_q || reset_low, clk_i, 1'b1)
  `ASSERT(port_carries_request, {port_addr_q, port_wdata_q} == $past({addr_i, wdata_i}), clk_i,
          rst_ni)
  `ASSERT(addr_known_when_enabled, en_i && rst_ni |-> !$isunknown(addr_i), clk_i, 1'b1)
  `ASSERT(wdata_known_when_written, en_i && we_i && rst_ni |-> !$isunknown(wdata_i), clk_i, 1'b1)
  `COVER(cover_access_dropped_by_reset, port_en_q && reset_low, clk_i, 1'b1)
`endif

endmodule
