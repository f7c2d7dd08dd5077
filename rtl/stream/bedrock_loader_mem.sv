// Loader memory access: a prog request from the take register is decided held or not, a
// held WRITE is encoded and written, a held READ is read and the memory's output decoded in
// a step of its own on its way into the completion queue.
`include "bedrock_assert.svh"
module bedrock_loader_mem
  import bedrock_pkg::*;
#(
    parameter int unsigned RSP_DEPTH = 16,
    localparam int unsigned SLOT_W = $clog2(RSP_DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                    req_valid_i,
    input prog_beat_t              req_i,
    input logic       [SLOT_W-1:0] req_slot_i,

    input  logic held_i,
    input  logic hold_req_i,
    output logic req_ok_o,
    output logic busy_o,

    output logic                 pm_en_o,
    output logic                 pm_we_o,
    output logic [     PC_W-1:0] pm_addr_o,
    output logic [PM_WORD_W-1:0] pm_wdata_o,
    input  logic [PM_WORD_W-1:0] pm_rdata_i,

    output logic                     done_valid_o,
    output logic        [SLOT_W-1:0] done_slot_o,
    output logic        [DATA_W-1:0] done_data_o,
    output ecc_status_e              done_ecc_o
);

  // Held and still requested at this edge: the core leaves the held state only at an S28 edge
  // with the request low before it, so it stays held through the clock of the access
  logic issue;
  logic [PM_WORD_W-1:0] encoded;

  logic pm_en_q;
  logic pm_we_q;
  logic [PC_W-1:0] pm_addr_q;
  logic [PM_WORD_W-1:0] pm_wdata_q;
  // A READ is the port clock of an access without a write
  logic read_issued;
  // A READ's slot through the port clock, the clock of the memory's port register and the
  // clock in which the memory's output holds the word
  logic [SLOT_W-1:0] read_issued_slot_q;
  logic read_stage_q;
  logic [SLOT_W-1:0] read_stage_slot_q;
  logic word_valid_q;
  logic [SLOT_W-1:0] word_slot_q;

  logic [PM_WORD_W-1:0] unused_corrected_word;

  assign req_ok_o = held_i && hold_req_i;
  assign issue = req_valid_i && req_ok_o;
  assign read_issued = pm_en_q && !pm_we_q;

  bedrock_ecc_enc u_ecc_enc (
      .data_i(req_i.data),
      .word_o(encoded)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pm_en_q            <= 1'b0;
      pm_we_q            <= 1'b0;
      read_issued_slot_q <= '0;
      read_stage_q       <= 1'b0;
      read_stage_slot_q  <= '0;
      word_valid_q       <= 1'b0;
      word_slot_q        <= '0;
    end else begin
      pm_en_q      <= issue;
      pm_we_q      <= issue && (req_i.op == PROG_WRITE);
      read_stage_q <= read_issued;
      word_valid_q <= read_stage_q;
      if (issue) begin
        read_issued_slot_q <= req_slot_i;
      end
      read_stage_slot_q <= read_issued_slot_q;
      word_slot_q       <= read_stage_slot_q;
    end
  end

  // The port's address and write data are datapath without reset, loaded at every issue with
  // the enables they go with: the memory's port register takes them a clock later, and RESET's
  // asynchronous edge must not move them there (bedrock_progmem)
  always_ff @(posedge clk_i) begin
    if (issue) begin
      pm_addr_q  <= req_i.addr;
      pm_wdata_q <= encoded;
    end
  end

  // The memory's output is registered (the macro's read), so its decode is the step's one
  // operation; the completion queue takes the result
  bedrock_ecc_dec u_ecc_dec (
      .word_i  (pm_rdata_i),
      .data_o  (done_data_o),
      .word_o  (unused_corrected_word),
      .status_o(done_ecc_o)
  );

  assign done_valid_o = word_valid_q;
  assign done_slot_o = word_slot_q;
  // busy_o ends with the port clock. A RUN that waited for it acts at the earliest on the edge
  // at which the macro stores a WRITE, and the core's first request reaches the memory's port
  // register four edges later (held_o falls at an S28 edge that samples the lowered hold
  // request, the select returns at S29, the request at S0, the port register at S1), so the
  // port register needs no count here
  assign busy_o = pm_en_q || read_stage_q || word_valid_q;

  assign pm_en_o = pm_en_q;
  assign pm_we_o = pm_we_q;
  assign pm_addr_o = pm_addr_q;
  assign pm_wdata_o = pm_wdata_q;

  // A prog READ writes nothing back: the corrected word is the core's scrub output only
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_word;
  assign unused_word = ^unused_corrected_word;
  /* verilator lint_on UNUSEDSIGNAL */

  // disable iff reads the reset as a level; no flop is clocked from it in the assertions
  /* verilator lint_off SYNCASYNCNET */
  `ASSERT(port_only_while_held, pm_en_o |-> held_i, clk_i, rst_ni)
  `ASSERT(write_within_access, pm_we_o |-> pm_en_o, clk_i, rst_ni)
  `ASSERT(read_is_access, issue && (req_i.op == PROG_READ) |=> read_issued, clk_i, rst_ni)
  `ASSERT(word_known, word_valid_q |-> !$isunknown(pm_rdata_i), clk_i, rst_ni)
  `ASSERT(req_known, req_valid_i |-> !$isunknown({req_i, req_slot_i}), clk_i, rst_ni)
  `ASSERT(decode_in_own_step, word_valid_q |-> $past(read_stage_q), clk_i, rst_ni)
  // The address and word, which have no reset, are those of the access they go with and
  // change only at an issue edge
  `ASSERT(addr_of_access, issue |=> pm_en_o && (pm_addr_o == $past(req_i.addr)), clk_i, rst_ni)
  `ASSERT(wdata_of_access, issue |=> pm_wdata_o == $past(encoded), clk_i, rst_ni)
  `ASSERT(port_data_only_at_issue, !issue |=> $stable(pm_addr_o) && $stable(pm_wdata_o), clk_i,
          rst_ni)
  /* verilator lint_on SYNCASYNCNET */

endmodule
