// RESET at the data RAM's inputs: enable, address and data change only at xtal_clk edges, also
// from just before a RESET rise to the next edge; after a RESET the array differs from its state
// at the rise only in the write its inputs held then, stored whole, until the core runs again.
// Counts the RESETs with a write at the inputs, in the write stage or being decoded.
`include "bedrock_assert.svh"
module top_reset_ram_watch #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 8,
    parameter int unsigned WORDS = 64,
    parameter int unsigned NEAR_EDGE_PS = 20  // a RESET this close before the edge is counted
) (
    input logic              clk_i,
    input logic              reset_i,
    // ALE: the core runs again, so firmware writes are expected from here on
    input logic              ale_i,
    // From the testbench's timing model of the running firmware: a write decoded in this clock,
    // or a request in the write stage (captured, not yet at the RAM's inputs)
    input logic              decoding_i,
    input logic              requested_i,
    input logic              we_i,
    input logic [ADDR_W-1:0] waddr_i,
    input logic [DATA_W-1:0] wdata_i,
    // The array, read only for checking
    input logic [DATA_W-1:0] mem_i      [WORDS]
);

  typedef struct packed {
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
  } port_t;

  port_t port_now;
  assign port_now = '{we: we_i, addr: waddr_i, data: wdata_i};

  // The inputs' history: their value after the last change, and the value they held through the
  // time steps before that change. Within one time step the order of the RESET pin, the flops it
  // resets, the clock's flops and this monitor is not defined, so values before are taken here.
  port_t port_last;
  port_t port_prior;
  realtime last_change = -1.0;
  realtime edge_time = -1.0;

  // Any change away from an edge's time step, wherever it falls; resolved at the next edge,
  // since in the edge's own time step the change may come before this monitor sees the edge
  bit powered = 0;
  bit armed = 0;
  bit stray = 0;
  realtime stray_time = 0.0;
  port_t stray_from;
  port_t stray_to;

  // The window from a RESET rise to the next xtal_clk rising edge
  bit window_open = 0;
  bit window_coincident = 0;  // RESET rose in the time step of an xtal_clk edge
  realtime rise_time = 0.0;
  port_t port_before;
  bit moved = 0;
  realtime moved_time = 0.0;
  port_t moved_from;
  port_t moved_to;
  bit decoding_at_rise = 0;
  bit requested_at_rise = 0;

  // After a RESET: the array against its snapshot at the rise, until ALE shows the core running
  bit guard_open = 0;
  bit first_edge_seen = 0;  // the first edge after the rise, which stores a write in flight
  bit store_checked = 0;
  logic [DATA_W-1:0] snapshot[WORDS];
  // Writes the array may take after the rise: what the inputs held at the rise, and in a RESET
  // coincident with an edge, what that edge's flops gave them
  bit allowed_valid[2];
  port_t allowed[2];
  bit must_store = 0;  // not coincident: the write at the inputs is stored at the first edge

  longint unsigned checks = 0;
  int unsigned windows = 0;  // RESETs checked
  int unsigned coincident = 0;  // RESETs in the time step of an edge: order undefined, not checked
  int unsigned cut_at_inputs = 0;  // a write at the RAM's inputs when RESET rose
  int unsigned cut_stored_new = 0;  // of those, stored with a value the byte did not have
  int unsigned cut_near_edge = 0;  // of those, RESET at most NEAR_EDGE_PS before the edge
  int unsigned cut_requested = 0;  // a request in the write stage (timing model)
  int unsigned cut_decoding = 0;  // a write being decoded (timing model)
  int unsigned cut_split = 0;  // one byte at the inputs and the next one in the write stage
  int unsigned cut_idle = 0;
  int unsigned guards = 0;  // arrays compared after a RESET
  longint unsigned held_edges = 0;  // edges after a RESET at which the enable was low as required

  // The last window's findings (held until the next window is checked), for the cover points
  bit cut_write_at_inputs = 0;
  bit cut_write_near_edge = 0;
  bit cut_request_in_stage = 0;
  bit cut_write_decoded = 0;
  bit done_pending = 0;
  logic window_done = 1'b0;  // high in the second half of the clock after a window's edge

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      $display("TEST FAILED %s", what);
      $fatal(1, "CHECK FAILED at %0t ps: %s", $realtime, what);
    end
  endfunction

  function automatic string port_text(port_t port);
    return $sformatf("we %b waddr %02h wdata %02h", port.we, port.addr, port.data);
  endfunction

  // A change seen inside the window, from prev to next
  function automatic void note(port_t prev, port_t next);
    if (!window_open || moved || next === prev) return;
    moved = 1;
    moved_time = $realtime;
    moved_from = prev;
    moved_to = next;
  endfunction

  always @(port_now) begin
    if ($realtime != last_change) port_prior = port_last;
    note(port_last, port_now);
    if (armed && !stray && $realtime != edge_time) begin
      stray = 1;
      stray_time = $realtime;
      stray_from = port_last;
      stray_to = port_now;
    end
    port_last   = port_now;
    last_change = $realtime;
  end

  // The array as it stands against the snapshot: a byte other than a write allowed after the
  // rise keeps its value; an allowed one has its old value or the write's data, whole
  function automatic void compare_array(string when);
    bit ok;
    for (int unsigned addr = 0; addr < WORDS; addr++) begin
      if (mem_i[addr] === snapshot[addr]) continue;
      ok = 0;
      for (int index = 0; index < 2; index++)
      if (allowed_valid[index] && allowed[index].addr == ADDR_W'(addr) &&
          mem_i[addr] === allowed[index].data)
        ok = 1;
      if (!ok)
        check(0, $sformatf(
              "RESET at %0t ps: data RAM byte %02h is %02h %s, was %02h at the rise; %s %s, %s",
              rise_time,
              addr,
              mem_i[addr],
              when,
              snapshot[addr],
              "writes allowed:",
              allowed_valid[0] ? port_text(
                  allowed[0]
              ) : "none",
              allowed_valid[1] ? port_text(
                  allowed[1]
              ) : "none"
              ));
    end
    checks++;
  endfunction

  always @(posedge reset_i) begin
    // The power-up RESET meets flops that have seen no edge yet: nothing to hold
    if (!powered) begin
      powered = 1;
    end else begin
      if (guard_open) begin
        compare_array("at the next RESET");
        guards++;
      end
      port_before = ($realtime == last_change) ? port_prior : port_last;
      window_open = 1;
      window_coincident = ($realtime == edge_time);
      rise_time = $realtime;
      moved = 0;
      note(port_before, port_now);
      decoding_at_rise = decoding_i;
      requested_at_rise = requested_i;
      snapshot = mem_i;
      guard_open = 1;
      first_edge_seen = 0;
      store_checked = 0;
      allowed_valid[0] = (port_before.we === 1'b1);
      allowed[0] = port_before;
      allowed_valid[1] = 0;
      allowed[1] = '0;
      must_store = 0;
    end
  end

  always @(posedge clk_i) begin
    port_t at_edge;
    // What the inputs held up to this edge (not what the edge's own flops give them)
    at_edge = ($realtime == last_change) ? port_prior : port_last;
    edge_time = $realtime;
    window_done = 1'b0;
    if (stray && stray_time == $realtime) stray = 0;  // the change came with this edge
    if (guard_open && $realtime != rise_time) begin
      if (!first_edge_seen) begin
        first_edge_seen = 1;
        if (window_coincident) begin
          // The edge of the rise's time step may have committed a write, stored here
          allowed_valid[1] = (at_edge.we === 1'b1);
          allowed[1] = at_edge;
        end else begin
          must_store = (port_before.we === 1'b1);
        end
      end else begin
        // Both stage enables clear at the first edge after the rise: no write from here on
        checks++;
        held_edges++;
        if (at_edge.we !== 1'b0)
          check(0, $sformatf(
                "RESET at %0t ps: the data RAM's enable is %b at the edge at %0t ps: %s",
                rise_time,
                at_edge.we,
                $realtime,
                port_text(
                    at_edge
                )
                ));
      end
    end
    if (window_open) begin
      window_open = 0;
      if (window_coincident || $realtime == rise_time) begin
        window_coincident = 1;
        coincident++;
      end else begin
        windows++;
        check(!moved || moved_time >= $realtime, {
              $sformatf(
                  "RESET at %0t ps: the data RAM's inputs moved at %0t ps, ", rise_time, moved_time
              ),
              $sformatf(
                  "before the edge at %0t ps: %s -> %s",
                  $realtime,
                  port_text(
                      moved_from
                  ),
                  port_text(
                      moved_to
                  )
              )
              });
        check(at_edge === port_before, $sformatf(
              "RESET at %0t ps: the data RAM took %s at the edge at %0t ps, held %s at the rise",
              rise_time,
              port_text(
                  at_edge
              ),
              $realtime,
              port_text(
                  port_before
              )
              ));
        cut_write_at_inputs = (port_before.we === 1'b1);
        cut_write_near_edge = cut_write_at_inputs && ($realtime - rise_time <= NEAR_EDGE_PS);
        cut_request_in_stage = (requested_at_rise === 1'b1);
        cut_write_decoded = (decoding_at_rise === 1'b1);
        cut_at_inputs += int'(cut_write_at_inputs);
        cut_near_edge += int'(cut_write_near_edge);
        cut_requested += int'(cut_request_in_stage);
        cut_decoding += int'(cut_write_decoded);
        cut_split += int'(cut_write_at_inputs && cut_request_in_stage);
        if (!cut_write_at_inputs && !cut_request_in_stage && !cut_write_decoded) cut_idle++;
        if (cut_write_at_inputs && snapshot[port_before.addr] !== port_before.data)
          cut_stored_new++;
        done_pending = 1;
      end
    end
    // A change away from any edge outside a RESET window (inside one the check above reports it)
    check(!stray || stray_time >= $realtime, $sformatf(
          "the data RAM's inputs changed at %0t ps, away from an xtal_clk edge: %s -> %s",
          stray_time,
          port_text(
              stray_from
          ),
          port_text(
              stray_to
          )
          ));
    if (powered) armed = 1;
  end

  // Mid-clock, where nothing at the inputs or in the array moves: the array against the snapshot
  // from the first edge after the rise until the core runs again
  always @(negedge clk_i) begin
    if (guard_open && first_edge_seen) begin
      if (must_store && !store_checked) begin
        store_checked = 1;
        check(mem_i[port_before.addr] === port_before.data, $sformatf(
              "RESET at %0t ps: the write at the data RAM's inputs (%s) was not stored: byte %s",
              rise_time,
              port_text(
                  port_before
              ),
              $sformatf(
                  "%02h is %02h", port_before.addr, mem_i[port_before.addr]
              )
              ));
      end
      if (ale_i === 1'b1) begin
        compare_array("when the core runs again");
        guard_open = 0;
        guards++;
      end else begin
        compare_array("while the core is in reset or held");
      end
    end
    window_done  = done_pending;
    done_pending = 0;
  end

  `COVER(cover_reset_with_ram_write_at_inputs, cut_write_at_inputs, window_done, 1'b1)
  `COVER(cover_reset_near_edge_with_ram_write_at_inputs, cut_write_near_edge, window_done, 1'b1)
  `COVER(cover_reset_with_ram_request_in_write_stage, cut_request_in_stage, window_done, 1'b1)
  `COVER(cover_reset_while_ram_write_decoded, cut_write_decoded, window_done, 1'b1)
  `COVER(cover_reset_with_stack_bytes_split, cut_write_at_inputs && cut_request_in_stage,
         window_done, 1'b1)
endmodule
