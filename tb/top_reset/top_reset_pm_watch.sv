// RESET at the program memory macro's port: every macro input (enable, write enable, address,
// write data) changes only in the time step of an xtal_clk rising edge, RESET or not, so the
// macro performs what its port register held at the RESET rise whole at the next edge; after
// that edge the enables stay low until an owner may use the port again. Counts the RESETs with a
// write on the macro's port or a write request one stage earlier, for the loader and the scrub.
`include "bedrock_assert.svh"
module top_reset_pm_watch #(
    parameter int unsigned ADDR_W = 11,
    parameter int unsigned WDATA_W = 39,
    parameter int unsigned NEAR_EDGE_PS = 20  // a RESET this close before an edge may race it
) (
    input logic               clk_i,
    input logic               reset_i,
    // The core runs: its fetch, check and scrub own the port, otherwise the loader does
    input logic               running_i,
    // From the testbench's streams: a prog beat or a cfg RUN accepted since the last RESET rise,
    // so that an owner may use the port again
    input logic               claimed_i,
    // The port register's request inputs (the owners' enables), read for classification only
    input logic               req_en_i,
    input logic               req_we_i,
    input logic [ ADDR_W-1:0] req_addr_i,
    input logic [WDATA_W-1:0] req_wdata_i,
    // The macro's pins
    input logic               en_i,
    input logic               we_i,
    input logic [ ADDR_W-1:0] addr_i,
    input logic [WDATA_W-1:0] wdata_i
);

  typedef struct packed {
    logic en;
    logic we;
    logic [ADDR_W-1:0] addr;
    logic [WDATA_W-1:0] wdata;
  } port_t;

  port_t port_now;
  port_t req_now;
  assign port_now = '{en: en_i, we: we_i, addr: addr_i, wdata: wdata_i};
  assign req_now  = '{en: req_en_i, we: req_we_i, addr: req_addr_i, wdata: req_wdata_i};

  // Each port's history: its value after the last change, and the value it held through the
  // time steps before that change. Within one time step the order of the RESET pin, the flops
  // it resets, the clock's flops and this monitor is not defined, so values before are taken here.
  port_t port_last;
  port_t port_prior;
  realtime last_change = -1.0;
  port_t req_last;
  port_t req_prior;
  realtime req_last_change = -1.0;
  realtime edge_time = -1.0;

  // Any change of the macro's inputs away from an edge's time step, wherever it falls; resolved
  // at the next edge, since in the edge's own time step the change may come before this monitor
  // sees the edge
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
  realtime rise_prev_edge = 0.0;  // the last edge before the rise
  port_t port_before;
  port_t req_before;
  bit moved = 0;
  realtime moved_time = 0.0;
  port_t moved_from;
  port_t moved_to;
  bit running_at_rise = 0;

  // After a RESET: the enables low from the first edge after the rise until an owner may use
  // the port again. The first edge after the rise performs what the port held; at the second
  // the port register shows what it took at the first, which is 0 unless RESET came within
  // NEAR_EDGE_PS of that edge (then its request whole, or nothing, or a read).
  bit guard_open = 0;
  int unsigned guard_edges = 0;  // edges after the rise seen while the guard is open
  bit near_before_edge = 0;  // the last window's RESET within NEAR_EDGE_PS before its edge

  longint unsigned checks = 0;
  int unsigned windows = 0;  // RESETs checked
  int unsigned coincident = 0;  // RESETs in the time step of an edge: order undefined
  int unsigned cut_loader_writes = 0;  // a loader write on the macro's port (port register)
  int unsigned cut_scrub_writes = 0;  // a scrub write-back on the macro's port
  int unsigned cut_loader_requests = 0;  // a loader write request at the port register's inputs
  int unsigned cut_scrub_requests = 0;  // a scrub write-back request there
  int unsigned cut_both = 0;  // a write on the port and the next request behind it
  int unsigned cut_near_edge_writes = 0;  // write on the port, RESET just before the macro's edge
  int unsigned cut_near_edge_requests = 0;  // request, RESET just before the port register's edge
  int unsigned near_requests_kept = 0;  // of those, taken by the port register all the same
  int unsigned cut_reads = 0;  // a read on the port and no write request
  int unsigned cut_idle = 0;
  longint unsigned held_edges = 0;  // edges after a RESET at which the enables were low

  // The last window's findings (held until the next window is checked), for the cover points
  // and the testbench
  bit last_port_write = 0;
  bit last_request_write = 0;
  bit last_scrub = 0;
  bit last_near_edge = 0;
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
    return $sformatf("en %b we %b addr %03h wdata %010h", port.en, port.we, port.addr, port.wdata);
  endfunction

  function automatic bit is_write(port_t port);
    return port.en === 1'b1 && port.we === 1'b1;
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

  always @(req_now) begin
    if ($realtime != req_last_change) req_prior = req_last;
    req_last = req_now;
    req_last_change = $realtime;
  end

  always @(posedge reset_i) begin
    // The power-up RESET meets flops that have seen no edge yet: no window, but the enables
    // are low from its first edge on as after any RESET
    if (!powered) begin
      powered = 1;
      req_before = req_now;
      rise_time = $realtime;
      guard_open = 1;
      guard_edges = 0;
      near_before_edge = 0;
    end else if (!window_open) begin
      port_before = ($realtime == last_change) ? port_prior : port_last;
      req_before = ($realtime == req_last_change) ? req_prior : req_last;
      window_open = 1;
      window_coincident = ($realtime == edge_time);
      rise_time = $realtime;
      rise_prev_edge = edge_time;
      running_at_rise = running_i;
      moved = 0;
      note(port_before, port_now);
      guard_open = 1;
      guard_edges = 0;
      near_before_edge = 0;
    end
  end

  // The port register's value after the first edge of a guard, against what that edge could
  // take: nothing, or with RESET just before it the request whole or as a read
  function automatic void check_first_taken(port_t taken);
    bit ok;
    string why;
    if (near_before_edge) why = "RESET just before that edge";
    else why = "rst_ni low there";
    if (!near_before_edge) begin
      ok = (taken.en === 1'b0 && taken.we === 1'b0);
    end else begin
      ok = (taken.en === 1'b0 || (req_before.en === 1'b1 && taken.en === 1'b1 &&
                                  taken.addr === req_before.addr)) &&
          (taken.we === 1'b0 || (req_before.we === 1'b1 && taken.we === 1'b1 &&
                                 (taken.en !== 1'b1 || taken.wdata === req_before.wdata)));
      if (is_write(req_before) && taken.en === 1'b1) near_requests_kept++;
    end
    check(ok, $sformatf(
          "RESET at %0t ps: the port register took %s at the first edge after it (%s), %s %s",
          rise_time,
          port_text(
              taken
          ),
          why,
          "request before RESET",
          port_text(
              req_before
          )
          ));
    if (!(taken.en === 1'b1)) held_edges++;
  endfunction

  always @(posedge clk_i) begin
    port_t at_edge;
    // What the port held up to this edge (not what the edge's own flops give it)
    at_edge = ($realtime == last_change) ? port_prior : port_last;
    edge_time = $realtime;
    window_done = 1'b0;
    if (stray && stray_time == $realtime) stray = 0;  // the change came with this edge
    if (window_open) begin
      window_open = 0;
      if (window_coincident || $realtime == rise_time) begin
        window_coincident = 1;
        coincident++;
      end else begin
        windows++;
        check(!moved || moved_time >= $realtime, $sformatf(
              "RESET at %0t ps: the program memory macro's inputs changed at %0t ps, %s %0t ps: %s -> %s",
              rise_time,
              moved_time,
              "between the RESET rise and the next xtal_clk edge at",
              $realtime,
              port_text(
                  moved_from
              ),
              port_text(
                  moved_to
              )
              ));
        check(at_edge === port_before, $sformatf(
              "RESET at %0t ps: the macro took %s at the edge at %0t ps, its port held %s at the rise",
              rise_time,
              port_text(
                  at_edge
              ),
              $realtime,
              port_text(
                  port_before
              )
              ));
        near_before_edge = ($realtime - rise_time <= NEAR_EDGE_PS);
        last_port_write = is_write(port_before);
        last_request_write = is_write(req_before);
        last_scrub = running_at_rise;
        last_near_edge = near_before_edge;
        if (last_port_write) begin
          if (running_at_rise) cut_scrub_writes++;
          else cut_loader_writes++;
          cut_near_edge_writes += int'(near_before_edge);
        end
        if (last_request_write) begin
          if (running_at_rise) cut_scrub_requests++;
          else cut_loader_requests++;
          cut_near_edge_requests += int'(near_before_edge);
        end
        cut_both += int'(last_port_write && last_request_write);
        if (!last_port_write && !last_request_write) begin
          if (port_before.en === 1'b1) cut_reads++;
          else cut_idle++;
        end
        done_pending = 1;
      end
    end
    // The guard: from the second edge after the rise, what the port register took at the edge
    // before; ends when an owner may use the port again
    if (guard_open && $realtime > rise_time) begin
      guard_edges++;
      if (guard_edges >= 2 && claimed_i === 1'b1) begin
        guard_open = 0;
      end else if (guard_edges == 2) begin
        check_first_taken(at_edge);
      end else if (guard_edges > 2) begin
        check(at_edge.en === 1'b0 && at_edge.we === 1'b0, $sformatf(
              "RESET at %0t ps: the macro's enables are up at the edge at %0t ps: %s, %s",
              rise_time,
              $realtime,
              port_text(
                  at_edge
              ),
              "no owner may use the port yet"
              ));
        held_edges++;
      end
    end
    // A change away from any edge (inside a RESET window the check above reports it first)
    check(!stray || stray_time >= $realtime, $sformatf(
          "the program memory macro's inputs changed at %0t ps, away from an xtal_clk edge: %s -> %s",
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

  always @(negedge clk_i) begin
    window_done  = done_pending;
    done_pending = 0;
  end

  `COVER(cover_reset_in_loader_write_clock, last_port_write && !last_scrub, window_done, 1'b1)
  `COVER(cover_reset_in_scrub_write_clock, last_port_write && last_scrub, window_done, 1'b1)
  `COVER(cover_reset_in_loader_write_request_clock, last_request_write && !last_scrub, window_done,
         1'b1)
  `COVER(cover_reset_in_scrub_write_request_clock, last_request_write && last_scrub, window_done,
         1'b1)
  `COVER(cover_reset_near_edge_with_write_on_port, last_port_write && last_near_edge, window_done,
         1'b1)
  `COVER(cover_reset_near_edge_with_write_request, last_request_write && last_near_edge,
         window_done, 1'b1)
endmodule
