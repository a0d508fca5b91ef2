`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_gate (
    input  wire                                           clk,
    input  wire                                           rst,
    input  wire [                       `ALK_STIME_W-1:0] sched_ns,
    input  wire [                       `ALK_EPOCH_W-1:0] epoch,
    input  wire                                           step_pending,
    /* verilator lint_off UNUSEDSIGNAL */
    // a step is near, so its low bits place it against the replica
    input  wire [                       `ALK_STIME_W-1:0] step_at,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                           s_gev_valid,
    output wire                                           s_gev_ready,
    input  wire [                         `ALK_GEV_W-1:0] s_gev_data,
    input  wire [                                   15:0] hold_advance,
    input  wire [                                   15:0] release_advance,
    output wire [                   `ALK_NUM_CLASSES-1:0] gate_state,
    output wire                                           gate_ready,
    output wire                                           tx_hold,
    output wire [                   `ALK_NUM_CLASSES-1:0] close_valid,
    output wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] close_in,
    output wire [                   `ALK_NUM_CLASSES-1:0] close_held,
    output wire [                   `ALK_NUM_CLASSES-1:0] open_valid,
    output wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] open_in,
    output wire                                           step_valid,
    output wire [                 `ALK_TS_TIME_SAT_W-1:0] step_in,
    output wire [                  `ALK_TS_ELAPSED_W-1:0] elapsed,
    output wire                                           time_jump,
    output wire [                   `ALK_TS_WINDOW_W-1:0] event_count
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam DEPTH = `ALK_TS_WINDOW;
  localparam CW = `ALK_TS_WINDOW_W;
  localparam [TW-1:0] GATE_LEAD = `ALK_TS_GATE_LEAD_NS;
  localparam [TW-1:0] HOLD_LEAD = `ALK_TS_HOLD_LEAD_NS;
  localparam [3:0] QUIET = `ALK_TS_READY_QUIET;

  // event window, entry 0 is the oldest
  reg  [   CW-1:0] count_reg;
  reg  [   TW-1:0] time_reg                  [0:DEPTH-1];
  reg  [   NC-1:0] states_reg                [0:DEPTH-1];
  reg  [      1:0] op_reg                    [0:DEPTH-1];
  reg  [   EW-1:0] epoch_reg                 [0:DEPTH-1];
  reg  [DEPTH-1:0] now_reg;
  reg  [DEPTH-1:0] hold_done_reg;

  // applied state
  reg  [   NC-1:0] gate_reg;
  reg              hold_reg;
  reg              op_hold_reg;
  reg              now_seen_reg;
  reg              ready_reg;
  reg  [      3:0] quiet_reg;

  wire [DEPTH-1:0] valid;
  wire [DEPTH-1:0] current;
  wire [   EW-1:0] next_epoch = epoch + 1'b1;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      assign valid[i]   = (count_reg > i);
      assign current[i] = valid[i] && (epoch_reg[i] == epoch);
    end
  endgenerate

  // head: due against the replica, or stale from an older epoch
  wire head_stale = valid[0] && (epoch_reg[0] != epoch) && (epoch_reg[0] != next_epoch);
  wire head_due = current[0] && (time_reg[0] <= sched_ns + GATE_LEAD);
  wire pop = head_stale || head_due;
  wire push = s_gev_valid && s_gev_ready;

  assign s_gev_ready = (count_reg != DEPTH[CW-1:0]);

  // earliest hold or release still to act, ahead of its gate event by its advance
  reg              hold_found;
  reg     [CW-1:0] hold_index;
  reg     [TW-1:0] hold_time;
  reg     [   1:0] hold_op;
  integer          k;

  always @(*) begin
    hold_found = 1'b0;
    hold_index = {CW{1'b0}};
    hold_time  = {TW{1'b0}};
    hold_op    = `ALK_GOP_SET;
    for (k = DEPTH - 1; k >= 0; k = k - 1) begin
      if (current[k] && !now_reg[k] && !hold_done_reg[k] && (op_reg[k] != `ALK_GOP_SET)) begin
        hold_found = 1'b1;
        hold_index = k[CW-1:0];
        hold_time  = time_reg[k];
        hold_op    = op_reg[k];
      end
    end
  end

  wire [15:0] advance = (hold_op == `ALK_GOP_HOLD) ? hold_advance : release_advance;
  wire [TW-1:0] hold_limit = sched_ns + HOLD_LEAD + {{(TW - 16) {1'b0}}, advance};
  wire hold_act = hold_found && (hold_time <= hold_limit) && !(pop && hold_index == 0);

  // window update
  wire [CW-1:0] push_index = count_reg - {{(CW - 1) {1'b0}}, pop};

  always @(posedge clk) begin
    if (rst) begin
      count_reg <= {CW{1'b0}};
    end else begin
      count_reg <= count_reg + {{(CW - 1) {1'b0}}, push} - {{(CW - 1) {1'b0}}, pop};
    end
  end

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_slot
      wire load = push && (push_index == i);
      wire marked = hold_act && (hold_index == i);

      if (i < DEPTH - 1) begin : g_shift
        wire marked_next = hold_act && (hold_index == i + 1);

        always @(posedge clk) begin
          if (rst) begin
            now_reg[i]       <= 1'b0;
            hold_done_reg[i] <= 1'b0;
          end else if (load) begin
            now_reg[i]       <= s_gev_data[`ALK_GEV_NOW];
            hold_done_reg[i] <= 1'b0;
          end else if (pop) begin
            now_reg[i]       <= now_reg[i+1];
            hold_done_reg[i] <= hold_done_reg[i+1] || marked_next;
          end else if (marked) begin
            hold_done_reg[i] <= 1'b1;
          end
        end

        always @(posedge clk) begin
          if (load) begin
            time_reg[i]   <= s_gev_data[`ALK_GEV_TIME];
            states_reg[i] <= s_gev_data[`ALK_GEV_STATES];
            op_reg[i]     <= s_gev_data[`ALK_GEV_OP];
            epoch_reg[i]  <= s_gev_data[`ALK_GEV_EPOCH];
          end else if (pop) begin
            time_reg[i]   <= time_reg[i+1];
            states_reg[i] <= states_reg[i+1];
            op_reg[i]     <= op_reg[i+1];
            epoch_reg[i]  <= epoch_reg[i+1];
          end
        end
      end else begin : g_last
        always @(posedge clk) begin
          if (rst) begin
            now_reg[i]       <= 1'b0;
            hold_done_reg[i] <= 1'b0;
          end else if (load) begin
            now_reg[i]       <= s_gev_data[`ALK_GEV_NOW];
            hold_done_reg[i] <= 1'b0;
          end else if (marked && !pop) begin
            hold_done_reg[i] <= 1'b1;
          end
        end

        always @(posedge clk) begin
          if (load) begin
            time_reg[i]   <= s_gev_data[`ALK_GEV_TIME];
            states_reg[i] <= s_gev_data[`ALK_GEV_STATES];
            op_reg[i]     <= s_gev_data[`ALK_GEV_OP];
            epoch_reg[i]  <= s_gev_data[`ALK_GEV_EPOCH];
          end
        end
      end
    end
  endgenerate

  // gate states in force, hold request and readiness
  wire apply = head_due;
  wire head_hold = (op_reg[0] == `ALK_GOP_HOLD);
  wire head_release = (op_reg[0] == `ALK_GOP_RELEASE);

  always @(posedge clk) begin
    if (rst) begin
      gate_reg     <= {NC{1'b0}};
      hold_reg     <= 1'b0;
      op_hold_reg  <= 1'b0;
      now_seen_reg <= 1'b0;
      ready_reg    <= 1'b0;
      quiet_reg    <= QUIET;
    end else begin
      if (apply) begin
        gate_reg <= states_reg[0];
        if (head_hold || head_release) begin
          op_hold_reg <= head_hold;
          // an advance shorter than the lead acts when the gate event does
          if (!hold_done_reg[0]) begin
            hold_reg <= head_hold;
          end
        end
        if (now_reg[0]) begin
          now_seen_reg <= 1'b1;
        end
      end
      if (hold_act) begin
        hold_reg <= (hold_op == `ALK_GOP_HOLD);
      end

      // after the state in force, the events ahead follow back to back: wait for a quiet crossing
      if (!now_seen_reg || s_gev_valid) begin
        quiet_reg <= QUIET;
      end else if (quiet_reg != 4'd0) begin
        quiet_reg <= quiet_reg - 4'd1;
      end
      if (now_seen_reg && quiet_reg == 4'd0) begin
        ready_reg <= 1'b1;
      end
    end
  end

  // an event due in this cycle governs it already, so the state reaches the wire at its time
  assign gate_state  = apply ? states_reg[0] : gate_reg;
  assign gate_ready  = ready_reg;
  assign tx_hold     = hold_reg;
  assign event_count = count_reg;

  // Next close and next open per class, with the hold in force from the closing event on. They
  // are taken from the window as it will be in the next cycle and registered, as the time to
  // each event from the replica time of the cycle before this one; the launcher takes off the ns
  // elapsed since. This keeps the subtraction from the replica time off the launch decision, and
  // the registered replica time keeps it off the input.
  localparam SW = `ALK_TS_TIME_SAT_W;

  // Time from the replica to an event, saturated, and zero once it has passed. An event of the
  // current epoch is at most the walker's 2 us ahead, and the oldest one kept is the state in
  // force, at most a cycle time and its extension (each under 2^32 ns) old, so a 36-bit
  // difference is exact and keeps the carry chain short.
  localparam NEAR_W = 36;

  function automatic [SW-1:0] time_to(input [NEAR_W-1:0] at, input [NEAR_W-1:0] now);
    reg [NEAR_W-1:0] diff;
    begin
      diff = at - now;
      if (diff[NEAR_W-1]) begin
        time_to = {SW{1'b0}};
      end else if (|diff[NEAR_W-2:SW]) begin
        time_to = {SW{1'b1}};
      end else begin
        time_to = diff[SW-1:0];
      end
    end
  endfunction

  reg  [NEAR_W-1:0] ns_before_reg;
  reg               step_pending_before_reg;
  reg  [NEAR_W-1:0] step_at_before_reg;
  wire [SW-1:0] step_left = time_to(step_at_before_reg, ns_before_reg);
  wire [SW-1:0] arrival_left = time_to(s_gev_data[NEAR_W-1:0], ns_before_reg);
  wire          arrival_current = push && (s_gev_data[`ALK_GEV_EPOCH] == epoch);
  wire          arrival_upcoming = push && (s_gev_data[`ALK_GEV_EPOCH] == next_epoch);
  wire [NC-1:0] arrival_states = s_gev_data[`ALK_GEV_STATES];
  wire [   1:0] arrival_op = s_gev_data[`ALK_GEV_OP];

  // The window after this cycle differs from the present one only by the head, if it leaves, and
  // the arrival behind the last entry. A leaving head is current (applied) or stale, never of the
  // next epoch, and the hold after it is the one the entries behind it see either way, so the
  // head is searched with the rest and dropped at the end when it leaves.
  wire [   SW-1:0] left           [0:DEPTH-1];
  wire [DEPTH-1:0] step_before;
  wire [DEPTH-1:0] held_after;

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_left
      wire prior;

      assign left[i] = time_to(time_reg[i][NEAR_W-1:0], ns_before_reg);
      assign step_before[i] = step_left < left[i];

      if (i == 0) begin : g_first
        assign prior = op_hold_reg;
      end else begin : g_rest
        assign prior = held_after[i-1];
      end
      assign held_after[i] = (current[i] && op_reg[i] == `ALK_GOP_HOLD) ||
          (!(current[i] && op_reg[i] == `ALK_GOP_RELEASE) && prior);
    end
  endgenerate

  wire arrival_held = (arrival_current && arrival_op == `ALK_GOP_HOLD)
      || (!(arrival_current && arrival_op == `ALK_GOP_RELEASE) && held_after[DEPTH-1]);
  wire arrival_step_before = step_left < arrival_left;

  // a pending step ends the current epoch at step_at: a class that any waiting event of the next
  // epoch closes, or every class before such an event has arrived, is taken to close there
  wire [DEPTH-1:0] upcoming;

  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_upcoming
      assign upcoming[i] = valid[i] && (epoch_reg[i] == next_epoch);
    end
  endgenerate

  reg [   NC-1:0] close_valid_reg;
  reg [NC*SW-1:0] close_in_reg;
  reg [   NC-1:0] close_held_reg;
  reg [   NC-1:0] open_valid_reg;
  reg [NC*SW-1:0] open_in_reg;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      reg                 close_found;
      reg     [   SW-1:0] close_left;
      reg                 close_hold;
      reg                 close_step;
      reg                 open_found;
      reg     [   SW-1:0] open_left;
      reg     [DEPTH-1:0] next_closes;
      integer             e;

      // entries 1 on, then the arrival behind them: the first match of each kind, picked by a
      // one-hot mask so that the choice is an AND-OR tree rather than a chain of 17 muxes
      reg     [  DEPTH:0] close_match;
      reg     [  DEPTH:0] open_match;
      reg     [  DEPTH:0] close_first;
      reg     [  DEPTH:0] open_first;
      reg                 close_seen;
      reg                 open_seen;

      always @(*) begin
        for (e = 1; e < DEPTH; e = e + 1) begin
          close_match[e] = current[e] && !states_reg[e][c];
          open_match[e]  = current[e] && states_reg[e][c];
          next_closes[e] = upcoming[e] && !states_reg[e][c];
        end
        close_match[0]     = 1'b0;
        open_match[0]      = 1'b0;
        next_closes[0]     = upcoming[0] && !states_reg[0][c];
        close_match[DEPTH] = arrival_current && !arrival_states[c];
        open_match[DEPTH]  = arrival_current && arrival_states[c];
        close_seen         = 1'b0;
        open_seen          = 1'b0;
        for (e = 0; e <= DEPTH; e = e + 1) begin
          close_first[e] = close_match[e] && !close_seen;
          open_first[e]  = open_match[e] && !open_seen;
          close_seen     = close_seen || close_match[e];
          open_seen      = open_seen || open_match[e];
        end
      end

      always @(*) begin
        close_found = close_seen;
        open_found  = open_seen;
        close_left  = close_first[DEPTH] ? arrival_left : {SW{1'b0}};
        close_hold  = close_first[DEPTH] && arrival_held;
        close_step  = close_first[DEPTH] && arrival_step_before;
        open_left   = open_first[DEPTH] ? arrival_left : {SW{1'b0}};
        for (e = 1; e < DEPTH; e = e + 1) begin
          close_left = close_left | (close_first[e] ? left[e] : {SW{1'b0}});
          close_hold = close_hold | (close_first[e] && held_after[e]);
          close_step = close_step | (close_first[e] && step_before[e]);
          open_left  = open_left | (open_first[e] ? left[e] : {SW{1'b0}});
        end
      end

      // the head, unless it leaves in this cycle
      wire head_close = !pop && current[0] && !states_reg[0][c];
      wire head_open = !pop && current[0] && states_reg[0][c];
      wire found = head_close || close_found;
      wire [SW-1:0] found_left = head_close ? left[0] : close_left;
      wire found_hold = head_close ? held_after[0] : close_hold;
      wire found_step = head_close ? step_before[0] : close_step;

      wire any_upcoming = (upcoming != {DEPTH{1'b0}}) || arrival_upcoming;
      wire any_closes = (next_closes != {DEPTH{1'b0}}) || (arrival_upcoming && !arrival_states[c]);
      wire step_close = step_pending_before_reg && (!any_upcoming || any_closes);
      wire step_first = step_close && (!found || found_step);

      always @(posedge clk) begin
        if (rst) begin
          close_valid_reg[c] <= 1'b0;
          close_held_reg[c]  <= 1'b0;
          open_valid_reg[c]  <= 1'b0;
        end else begin
          close_valid_reg[c] <= found || step_close;
          close_held_reg[c]  <= !step_first && found_hold;
          open_valid_reg[c]  <= head_open || open_found;
        end
      end

      always @(posedge clk) begin
        close_in_reg[c*SW+:SW] <= step_first ? step_left : found_left;
        open_in_reg[c*SW+:SW]  <= head_open ? left[0] : open_left;
      end
    end
  endgenerate

  // the step instant, taken like the event times
  reg          step_valid_reg;
  reg [SW-1:0] step_in_reg;

  always @(posedge clk) begin
    step_in_reg <= step_left;
    if (rst) begin
      step_valid_reg <= 1'b0;
    end else begin
      step_valid_reg <= step_pending_before_reg;
    end
  end

  assign step_valid  = step_valid_reg;
  assign step_in     = step_in_reg;
  assign close_valid = close_valid_reg;
  assign close_in    = close_in_reg;
  assign close_held  = close_held_reg;
  assign open_valid  = open_valid_reg;
  assign open_in     = open_in_reg;

  // replica ns over the two cycles since the times were taken, with the step taken at the same
  // time; a step, a set of the time or the first cycles after a reset make the registered times
  // meaningless for a cycle
  localparam JW = 12;

  reg  [JW-1:0] ns_taken_reg;
  reg  [EW-1:0] epoch_before_reg;
  reg  [EW-1:0] epoch_taken_reg;
  reg  [   1:0] primed_reg;
  wire [JW-1:0] advance_ns = sched_ns[JW-1:0] - ns_taken_reg;

  always @(posedge clk) begin
    ns_before_reg      <= sched_ns[NEAR_W-1:0];
    ns_taken_reg       <= ns_before_reg[JW-1:0];
    step_at_before_reg <= step_at[NEAR_W-1:0];
    epoch_before_reg   <= epoch;
    epoch_taken_reg    <= epoch_before_reg;
    if (rst) begin
      primed_reg              <= 2'b00;
      step_pending_before_reg <= 1'b0;
    end else begin
      primed_reg              <= {primed_reg[0], 1'b1};
      step_pending_before_reg <= step_pending;
    end
  end

  assign elapsed = advance_ns[`ALK_TS_ELAPSED_W-1:0];
  assign time_jump = !primed_reg[1] || (epoch != epoch_before_reg) || (epoch_before_reg != epoch_taken_reg)
      || (advance_ns[JW-1:`ALK_TS_ELAPSED_W] != {(JW - `ALK_TS_ELAPSED_W) {1'b0}});

endmodule
