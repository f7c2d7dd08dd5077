// One bench of bedrock_ram_write_stage: a requester whose registers RESET clears asynchronously,
// an rst_ni driven like the block's synchronizer, the stage, a flop RAM behind it (bedrock_dataram
// at 6 x 8, a bench array otherwise) and two models from the spec: the edge table, clock by clock,
// and the rule that a request survives unless RESET falls from its edge n up to its edge n+1.
module ram_write_stage_env #(
    parameter int unsigned ADDR_W = 6,
    parameter int unsigned DATA_W = 8,
    parameter bit USE_DATARAM = 1'b0,
    parameter int unsigned PERIOD_PS = 3334,
    parameter string NAME = "env"
) (
    input logic            clk_i,
    // Time step of clk_i's latest rising edge, set before the edge itself
    input longint unsigned rise_time_i
);
  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned WORDS = 2 ** ADDR_W;
  // "A few ps" around an edge
  localparam int unsigned FEW_PS = 5;
  localparam longint unsigned PERIOD = longint'(PERIOD_PS);

  if (USE_DATARAM && (ADDR_W != bedrock_pkg::RAM_ADDR_W || DATA_W != bedrock_pkg::DATA_W)) begin
    : gen_dataram_width_check
    $fatal(
        1,
        "ram_write_stage_env: bedrock_dataram is %0d x %0d",
        bedrock_pkg::RAM_WORDS,
        bedrock_pkg::DATA_W
    );
  end

  // A value the model knows (NO, YES) or one of two the spec allows (EITHER)
  typedef enum logic [1:0] {
    NO,
    YES,
    EITHER
  } maybe_e;

  // Where RESET fell relative to one request's edges n, n+1, n+2
  typedef enum int unsigned {
    FALL_NONE,
    FALL_AT_REQUEST_STEP,
    FALL_JUST_AFTER_REQUEST,
    FALL_MID_REQUEST_COMMIT,
    FALL_JUST_BEFORE_COMMIT,
    FALL_AT_COMMIT_STEP,
    FALL_JUST_AFTER_COMMIT,
    FALL_MID_COMMIT_STORE,
    FALL_JUST_BEFORE_STORE,
    FALL_AT_STORE_STEP,
    FALL_CLASSES
  } fall_class_e;

  // How the reset driver places a fall against the next rising edge
  typedef enum int unsigned {
    PLACE_SAME_STEP_BY_DELAY,
    PLACE_SAME_STEP_BY_EVENT,
    PLACE_FEW_PS_BEFORE,
    PLACE_FEW_PS_AFTER,
    PLACE_ANYWHERE,
    PLACES
  } place_e;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    logic [DATA_W-1:0] data;
    longint unsigned   edge_time;
    bit                racy_edge;
    int                previous_id;
  } request_t;

  typedef struct {
    longint unsigned fall_time;
    logic            we_before;
  } fall_t;

  // Stage and RAM
  logic rst_n = 1'b0;
  logic req_we = 1'b0;
  logic [ADDR_W-1:0] req_addr = '0;
  logic [DATA_W-1:0] req_data = '0;
  logic ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [DATA_W-1:0] ram_data;
  logic [ADDR_W-1:0] read_addr = '0;
  logic [DATA_W-1:0] read_data;
  logic [DATA_W-1:0] ram_view[WORDS];

  bedrock_ram_write_stage #(
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .we_i   (req_we),
      .waddr_i(req_addr),
      .wdata_i(req_data),
      .we_o   (ram_we),
      .waddr_o(ram_addr),
      .wdata_o(ram_data)
  );

  if (USE_DATARAM) begin : g_ram
    bedrock_dataram u_ram (
        .clk_i  (clk_i),
        .we_i   (ram_we),
        .waddr_i(ram_addr),
        .wdata_i(ram_data),
        .raddr_i(read_addr),
        .rdata_o(read_data)
    );
    // Peeked for checking only
    always_comb for (int i = 0; i < WORDS; i++) ram_view[i] = u_ram.mem_q[i];
  end else begin : g_ram
    // Bench flop array with bedrock_dataram's behaviour, for the widths it does not have
    logic [DATA_W-1:0] mem_q  [WORDS];
    logic [DATA_W-1:0] read_q;
    always_ff @(posedge clk_i) begin
      if (ram_we) mem_q[ram_addr] <= ram_data;
      read_q <= mem_q[read_addr];
    end
    assign read_data = read_q;
    always_comb for (int i = 0; i < WORDS; i++) ram_view[i] = mem_q[i];
  end

  // Counters
  int checks = 0;
  int requests = 0;
  int stored = 0;
  int dropped = 0;
  int ignored_in_reset = 0;
  int back_to_back_stored = 0;
  int same_address_back_to_back_stored = 0;
  int racy_commit_stored = 0;
  int racy_commit_dropped = 0;
  int resets = 0;
  int falls_same_step = 0;
  int falls_few_ps = 0;
  int falls_off_edge = 0;
  int ram_input_changes = 0;
  int reads_checked = 0;
  int fall_outcomes[FALL_CLASSES][2];
  int placements[PLACES];

  // Model of the edge table
  maybe_e model_req_we = EITHER;
  logic [ADDR_W-1:0] model_req_addr;
  logic [DATA_W-1:0] model_req_data;
  int model_req_id = -1;
  maybe_e model_commit_we = EITHER;
  logic [ADDR_W-1:0] model_commit_addr;
  logic [DATA_W-1:0] model_commit_data;
  int model_commit_id = -1;
  bit commit_fresh = 1'b0;
  int store_check_id = -1;
  logic [DATA_W-1:0] shadow[WORDS];
  logic [DATA_W-1:0] expected_read;
  bit read_pending = 1'b0;
  bit armed = 1'b0;
  bit edge_seen = 1'b0;
  int next_id = 0;
  request_t pending[int];
  // Requests stored recently, for the back-to-back count
  bit stored_ids[int];
  logic [ADDR_W-1:0] stored_addr[int];
  fall_t falls[$];
  // Set by the reset driver before a fall it places in the time step of that rising edge
  longint unsigned race_edge_time = '1;

  function automatic maybe_e both(maybe_e left, maybe_e right);
    if (left == NO || right == NO) return NO;
    if (left == YES && right == YES) return YES;
    return EITHER;
  endfunction

  function automatic string class_name(fall_class_e fall_class);
    case (fall_class)
      FALL_AT_REQUEST_STEP: return "in edge n's time step";
      FALL_JUST_AFTER_REQUEST: return "a few ps after edge n";
      FALL_MID_REQUEST_COMMIT: return "between edges n and n+1";
      FALL_JUST_BEFORE_COMMIT: return "a few ps before edge n+1";
      FALL_AT_COMMIT_STEP: return "in edge n+1's time step";
      FALL_JUST_AFTER_COMMIT: return "a few ps after edge n+1";
      FALL_MID_COMMIT_STORE: return "between edges n+1 and n+2";
      FALL_JUST_BEFORE_STORE: return "a few ps before edge n+2";
      FALL_AT_STORE_STEP: return "in edge n+2's time step";
      default: return "no RESET near the request";
    endcase
  endfunction

  // Where the (only: RESET stays low two periods) fall within edges n..n+2 lies
  function automatic fall_class_e classify(longint unsigned edge_time);
    foreach (falls[k]) begin
      longint unsigned fall_time = falls[k].fall_time;
      if (fall_time < edge_time || fall_time > edge_time + 2 * PERIOD) continue;
      if (fall_time == edge_time) return FALL_AT_REQUEST_STEP;
      if (fall_time <= edge_time + FEW_PS) return FALL_JUST_AFTER_REQUEST;
      if (fall_time < edge_time + PERIOD - FEW_PS) return FALL_MID_REQUEST_COMMIT;
      if (fall_time < edge_time + PERIOD) return FALL_JUST_BEFORE_COMMIT;
      if (fall_time == edge_time + PERIOD) return FALL_AT_COMMIT_STEP;
      if (fall_time <= edge_time + PERIOD + FEW_PS) return FALL_JUST_AFTER_COMMIT;
      if (fall_time < edge_time + 2 * PERIOD - FEW_PS) return FALL_MID_COMMIT_STORE;
      if (fall_time < edge_time + 2 * PERIOD) return FALL_JUST_BEFORE_STORE;
      return FALL_AT_STORE_STEP;
    end
    return FALL_NONE;
  endfunction

  // The spec's rule for a request taken at edge n with rst_ni high: dropped if RESET fell in
  // edge n's time step or before edge n+1, either outcome if it fell in n+1's time step,
  // stored otherwise
  function automatic maybe_e survives(longint unsigned edge_time);
    maybe_e rule = YES;
    foreach (falls[k]) begin
      longint unsigned fall_time = falls[k].fall_time;
      if (fall_time >= edge_time && fall_time < edge_time + PERIOD) rule = NO;
      else if (fall_time == edge_time + PERIOD && rule == YES) rule = EITHER;
    end
    return rule;
  endfunction

  // A request edge that shared its time step with RESET's fall held a request only if the
  // requester's enable was high before its asynchronous clear
  function automatic bit racy_request_existed(longint unsigned edge_time);
    foreach (falls[k]) if (falls[k].fall_time == edge_time) return falls[k].we_before;
    return 1'b1;
  endfunction

  // After edge n+1: the model's fate of the request against the timing rule
  task automatic decide_fate(int id, bit is_stored);
    request_t request = pending[id];
    maybe_e rule = survives(request.edge_time);
    fall_class_e fall_class;
    if (request.racy_edge && !racy_request_existed(request.edge_time)) begin
      if (is_stored) $fatal(1, "%s: stored a request that was never made (t=%0t)", NAME, $time);
      pending.delete(id);
      return;
    end
    requests++;
    checks++;
    if (rule == YES && !is_stored)
      $fatal(
          1,
          "%s: request %0h <- %0h of edge %0t, rst_ni high at n and n+1, dropped",
          NAME,
          request.addr,
          request.data,
          request.edge_time
      );
    if (rule == NO && is_stored)
      $fatal(
          1,
          "%s: request %0h <- %0h of edge %0t committed though RESET fell before n+1 (%s)",
          NAME,
          request.addr,
          request.data,
          request.edge_time,
          class_name(
              classify(request.edge_time)
          )
      );
    if (!is_stored) begin
      fall_class = classify(request.edge_time);
      fall_outcomes[fall_class][0]++;
      dropped++;
      pending.delete(id);
    end
  endtask

  // Request edge n, commit edge n+1 and store edge n+2 of the spec's table, from the values
  // before the edge (requests change at an edge only through nonblocking updates)
  always @(posedge clk_i) begin
    bit racy;
    maybe_e rst_sampled;
    maybe_e we_sampled;
    maybe_e next_req;
    racy = ($time == race_edge_time);
    rst_sampled = racy ? EITHER : (rst_n ? YES : NO);
    edge_seen = 1'b1;
    if (armed) begin
      expected_read = shadow[read_addr];
      read_pending  = 1'b1;
      if (model_commit_we == EITHER)
        $fatal(1, "%s: model: commit not resolved before its store edge", NAME);
      if (model_commit_we == YES) begin
        shadow[model_commit_addr] = model_commit_data;
        store_check_id = model_commit_id;
      end
    end
    model_commit_we   = both(model_req_we, rst_sampled);
    model_commit_addr = model_req_addr;
    model_commit_data = model_req_data;
    model_commit_id   = model_req_id;
    commit_fresh      = (model_req_id >= 0);
    we_sampled        = racy ? EITHER : (req_we ? YES : NO);
    next_req          = both(we_sampled, rst_sampled);
    if (!racy && req_we && !rst_n) ignored_in_reset++;
    model_req_we   = next_req;
    model_req_addr = req_addr;
    model_req_data = req_data;
    model_req_id   = -1;
    if (next_req != NO) begin
      int previous;
      request_t request;
      previous = next_id - 1;
      request.addr = req_addr;
      request.data = req_data;
      request.edge_time = $time;
      request.racy_edge = racy;
      request.previous_id = -1;
      if (pending.exists(previous) && pending[previous].edge_time + PERIOD == $time)
        request.previous_id = previous;
      pending[next_id] = request;
      model_req_id = next_id;
      next_id++;
    end
  end

  // Mid-period: outputs and array against the model (nothing here changes off an edge)
  always @(negedge clk_i) begin
    if (!armed && edge_seen) begin
      // The first edge, in RESET, found the power-up enable: the array from here is the old value
      foreach (shadow[i]) shadow[i] = ram_view[i];
      armed = 1'b1;
    end
    if (armed) begin
      if (commit_fresh) begin
        if (model_commit_we == EITHER) begin
          // RESET fell in the commit edge's time step: the stage's we_o tells which order won
          model_commit_we = ram_we ? YES : NO;
          if (ram_we) racy_commit_stored++;
          else racy_commit_dropped++;
        end
        decide_fate(model_commit_id, model_commit_we == YES);
        if (model_commit_we != YES) model_commit_id = -1;
        commit_fresh = 1'b0;
      end
      checks++;
      if (ram_we !== (model_commit_we == YES))
        $fatal(1, "%s: we_o %b, expected %b (t=%0t)", NAME, ram_we, model_commit_we == YES, $time);
      if (model_commit_we == YES) begin
        checks++;
        if (ram_addr !== model_commit_addr || ram_data !== model_commit_data)
          $fatal(
              1,
              "%s: commit %0h <- %0h, expected %0h <- %0h (t=%0t)",
              NAME,
              ram_addr,
              ram_data,
              model_commit_addr,
              model_commit_data,
              $time
          );
      end
      // Every word: the stored requests land whole, nothing else ever changes
      checks++;
      foreach (shadow[i]) begin
        if (ram_view[i] !== shadow[i])
          $fatal(
              1,
              "%s: RAM word %0h is %0h, expected %0h (t=%0t)",
              NAME,
              i,
              ram_view[i],
              shadow[i],
              $time
          );
      end
      if (read_pending) begin
        checks++;
        reads_checked++;
        if (read_data !== expected_read)
          $fatal(
              1, "%s: read port %0h, expected %0h (t=%0t)", NAME, read_data, expected_read, $time
          );
      end
      if (store_check_id >= 0) begin
        request_t request;
        fall_class_e fall_class;
        request = pending[store_check_id];
        fall_class = classify(request.edge_time);
        checks++;
        if (ram_view[request.addr] !== request.data)
          $fatal(
              1,
              "%s: request %0h <- %0h of edge %0t not stored at n+2",
              NAME,
              request.addr,
              request.data,
              request.edge_time
          );
        if (request.edge_time + 2 * PERIOD != rise_time_i)
          $fatal(
              1,
              "%s: model: request of edge %0t stored at %0t",
              NAME,
              request.edge_time,
              rise_time_i
          );
        stored++;
        fall_outcomes[fall_class][1]++;
        if (request.previous_id >= 0 && stored_ids.exists(request.previous_id)) begin
          back_to_back_stored++;
          if (stored_addr[request.previous_id] == request.addr) same_address_back_to_back_stored++;
        end
        stored_ids[store_check_id]  = 1'b1;
        stored_addr[store_check_id] = request.addr;
        if (stored_ids.exists(store_check_id - 2)) begin
          stored_ids.delete(store_check_id - 2);
          stored_addr.delete(store_check_id - 2);
        end
        pending.delete(store_check_id);
        store_check_id = -1;
      end
    end
    read_addr = ADDR_W'($urandom);
  end

  // The RAM's inputs change only in the time step of a rising edge of clk_i
  always @(ram_we or ram_addr or ram_data) begin
    if ($time != 0) begin
      checks++;
      ram_input_changes++;
      if ($time != rise_time_i)
        $fatal(
            1,
            "%s: RAM input changed at t=%0t, off the edge at %0t (rst_ni %b)",
            NAME,
            $time,
            rise_time_i,
            rst_n
        );
    end
  end

  // Requester. Its decode keeps running through RESET in some resets: req_we and rst_ni must
  // drop what it offers then.
  bit decode_in_reset = 1'b0;
  int burst_left = 0;

  // Like the core's decode from state flops: a new request at each edge, often on consecutive
  // edges and often at the same address
  always @(posedge clk_i) begin
    if (rst_n || decode_in_reset) begin
      logic we;
      if (burst_left > 0) begin
        we = 1'b1;
        burst_left--;
      end else begin
        we = ($urandom_range(0, 2) == 0);
        if (we && $urandom_range(0, 2) == 0) burst_left = $urandom_range(1, 3);
      end
      req_we   <= we;
      req_addr <= ($urandom_range(0, 3) == 0) ? req_addr : ADDR_W'($urandom);
      req_data <= DATA_W'($urandom);
    end
  end

  // Changes between edges, often a few ps after one or before the next
  initial begin
    forever begin
      @(posedge clk_i);
      if ($urandom_range(0, 3) == 0) begin
        int unsigned late;
        case ($urandom_range(
            0, 2
        ))
          0: late = $urandom_range(1, FEW_PS);
          1: late = PERIOD_PS - $urandom_range(1, FEW_PS);
          default: late = $urandom_range(1, PERIOD_PS - 1);
        endcase
        #(late);
        if (rst_n || decode_in_reset) begin
          if ($urandom_range(0, 1) == 0) req_we = $urandom_range(0, 1);
          if ($urandom_range(0, 1) == 0) req_addr = ADDR_W'($urandom);
          if ($urandom_range(0, 1) == 0) req_data = DATA_W'($urandom);
        end
      end
    end
  end

  // Registers cleared asynchronously by RESET: the enable drops at the fall (in some resets a
  // few ps later), address and data bits reach 0 one group at a time
  always @(negedge rst_n) begin
    int unsigned steps;
    bit late_enable;
    steps = $urandom_range(1, 4);
    late_enable = ($urandom_range(0, 4) == 0);
    decode_in_reset = ($urandom_range(0, 3) == 0);
    if (!late_enable) req_we = 1'b0;
    for (int unsigned step = 0; step < steps; step++) begin
      if (step > 0) #($urandom_range(1, 400));
      if (step == 1) req_we = 1'b0;
      if (step + 1 == steps) begin
        req_addr = '0;
        req_data = '0;
      end else begin
        req_addr = req_addr & ADDR_W'($urandom);
        req_data = req_data & DATA_W'($urandom);
      end
    end
    if (late_enable) req_we = 1'b0;
  end

  task automatic assert_reset(place_e place);
    fall_t fall;
    longint unsigned since_rise = $time - rise_time_i;
    fall.fall_time = $time;
    fall.we_before = req_we;
    falls.push_back(fall);
    if (falls.size() > 4) void'(falls.pop_front());
    rst_n = 1'b0;
    resets++;
    placements[place]++;
    if (place == PLACE_SAME_STEP_BY_DELAY || place == PLACE_SAME_STEP_BY_EVENT) falls_same_step++;
    else if (since_rise <= FEW_PS || since_rise >= PERIOD - FEW_PS) falls_few_ps++;
    else falls_off_edge++;
  endtask

  // rst_ni as the block's synchronizer drives it: asserts at any moment, releases just after
  // an edge (in its time step, as a flop does, or a few hundred ps later), low at least two
  // periods
  initial begin
    longint unsigned low_since;
    repeat ($urandom_range(3, 5)) @(posedge clk_i);
    rst_n <= 1'b1;
    forever begin
      longint unsigned next_rise;
      int unsigned offset;
      place_e place;
      repeat ($urandom_range(1, 24)) @(posedge clk_i);
      @(negedge clk_i);
      // Mostly aim at a request in flight: the next edge is then its edge n+1
      if ($urandom_range(0, 9) < 7)
        for (int k = 0; k < 8 && model_req_we != YES; k++) @(negedge clk_i);
      place = place_e'($urandom_range(0, PLACES - 1));
      next_rise = rise_time_i + PERIOD;
      offset = $urandom_range(1, FEW_PS);
      case (place)
        PLACE_SAME_STEP_BY_DELAY: begin
          race_edge_time = next_rise;
          #(next_rise - $time);
        end
        PLACE_SAME_STEP_BY_EVENT: begin
          race_edge_time = next_rise;
          @(posedge clk_i);
        end
        PLACE_FEW_PS_BEFORE: #(next_rise - offset - $time);
        PLACE_FEW_PS_AFTER: #(next_rise + offset - $time);
        default: #(next_rise + $urandom_range(1, PERIOD_PS - 1) - $time);
      endcase
      assert_reset(place);
      low_since = $time;
      repeat ($urandom_range(3, 8)) @(posedge clk_i);
      if ($urandom_range(0, 1) == 0) begin
        rst_n <= 1'b1;
      end else begin
        #($urandom_range(1, PERIOD_PS / 2));
        rst_n = 1'b1;
      end
      if ($time - low_since < 2 * PERIOD)
        $fatal(1, "%s: bench: rst_ni low for only %0d ps", NAME, $time - low_since);
    end
  end

  // Figures of the run; fails if a case the test is for was never reached
  function automatic int summary();
    int missing = 0;
    $display("%s: requests %0d, stored %0d, dropped by reset %0d, offered in reset %0d", NAME,
             requests, stored, dropped, ignored_in_reset);
    $display("%s: resets %0d, near edges %0d (same time step %0d, a few ps off %0d), elsewhere %0d",
             NAME, resets, falls_same_step + falls_few_ps, falls_same_step, falls_few_ps,
             falls_off_edge);
    $display("%s: back-to-back stored %0d (same address %0d), RAM input changes %0d, reads %0d",
             NAME, back_to_back_stored, same_address_back_to_back_stored, ram_input_changes,
             reads_checked);
    $display("%s: RESET in edge n+1's time step: stored %0d, dropped %0d", NAME,
             racy_commit_stored, racy_commit_dropped);
    for (int c = FALL_AT_REQUEST_STEP; c < FALL_CLASSES; c++) begin
      $display("%s:   RESET %-26s stored %5d  dropped %5d", NAME, class_name(fall_class_e'(c)),
               fall_outcomes[c][1], fall_outcomes[c][0]);
    end
    $display("%s: checks %0d", NAME, checks);
    // The spec's outcome for each position, and that the run reached it
    if (stored == 0 || dropped == 0 || ignored_in_reset == 0) missing++;
    if (back_to_back_stored == 0 || same_address_back_to_back_stored == 0) missing++;
    if (fall_outcomes[FALL_AT_REQUEST_STEP][0] == 0) missing++;
    if (fall_outcomes[FALL_JUST_AFTER_REQUEST][0] == 0) missing++;
    if (fall_outcomes[FALL_MID_REQUEST_COMMIT][0] == 0) missing++;
    if (fall_outcomes[FALL_JUST_BEFORE_COMMIT][0] == 0) missing++;
    if (racy_commit_stored + racy_commit_dropped == 0) missing++;
    if (fall_outcomes[FALL_JUST_AFTER_COMMIT][1] == 0) missing++;
    if (fall_outcomes[FALL_MID_COMMIT_STORE][1] == 0) missing++;
    if (fall_outcomes[FALL_JUST_BEFORE_STORE][1] == 0) missing++;
    if (fall_outcomes[FALL_AT_STORE_STEP][1] == 0) missing++;
    if (falls_off_edge == 0 || ram_input_changes == 0 || reads_checked == 0) missing++;
    if (missing != 0) $fatal(1, "%s: %0d of the planned cases never reached", NAME, missing);
    return checks;
  endfunction

endmodule
