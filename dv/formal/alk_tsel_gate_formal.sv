`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_gate_formal (
    input logic                                         clk,
    input logic                                         rst,
    input logic [                                  2:0] time_phase,
    input logic [                     `ALK_EPOCH_W-1:0] epoch_start,
    input logic                                         s_gev_valid,
    input logic [                       `ALK_GEV_W-1:0] s_gev_data,
    input logic                                         watch_pick,
    input logic [                                 15:0] hold_advance_in,
    input logic [                                 15:0] release_advance_in,
    input logic [                    `ALK_MACCFG_W-1:0] mac_cfg_in,
    input logic                                         mac_time_valid,
    input logic                                         cfg_ready,
    input logic                                         guard_skip_in,
    input logic                                         status_valid,
    input logic [4+`ALK_NUM_CLASSES*(`ALK_LEN_W+1)-1:0] status_data,
    input logic                                         fetch_ready,
    input logic [                                  1:0] chan_head_ready,
    input logic [                                  1:0] chan_frame_done,
    input logic [                                  1:0] chan_busy,
    input logic                                         hold_evt_ready
);

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int CW = `ALK_CLASS_W;
  localparam int LW = `ALK_LEN_W;
  localparam int TW = `ALK_STIME_W;
  localparam int SW = `ALK_TS_TIME_SAT_W;
  localparam int SHW = `ALK_TS_MC_CBS_W;
  localparam logic [TW-1:0] GATE_LEAD = `ALK_TS_GATE_LEAD_NS;
  // once the burst after a reset is over, events reach the window this far ahead: the walker's
  // 2 us less the crossing
  localparam logic [TW-1:0] LOOKAHEAD = 1900;
  localparam logic [TW-1:0] MIN_INTERVAL = 128;
  // the state in force is sent at the master's time and crosses within this
  localparam logic [TW-1:0] NOW_AGE = 64;
  localparam logic [LW-1:0] LEN_MIN = 64;
  localparam logic [LW-1:0] LEN_MAX = 2000;

  // replica time, 6.4 ns per cycle in whole ns (6, 7, 6, 7, 6) from a free phase. Every
  // comparison in the units takes a difference of two times, so one start stands for all; the
  // proof starts at 2^20 ns.
  localparam logic [TW-1:0] TIME_ORIGIN = 64'd1048576;
  logic [          TW-1:0] sched_ns;
  logic [             2:0] phase;
  logic [`ALK_EPOCH_W-1:0] epoch;
  logic                    started = 1'b0;

  always @(posedge clk) begin
    started <= 1'b1;
    epoch   <= started ? epoch : epoch_start;
    if (!started) begin
      sched_ns <= TIME_ORIGIN;
      phase    <= time_phase;
    end else begin
      sched_ns <= sched_ns + ((phase == 3'd1 || phase == 3'd3) ? 64'd7 : 64'd6);
      phase    <= (phase == 3'd4) ? 3'd0 : phase + 3'd1;
    end
  end

  always @* begin
    if (!started) assume (rst);
    if (!started) assume (time_phase < 3'd5);
  end

  // the configuration is chosen once; a frame's checks use the values of its deciding cycle
  logic [             15:0] hold_advance;
  logic [             15:0] release_advance;
  logic [`ALK_MACCFG_W-1:0] mac_cfg;
  logic                     guard_skip;

  always @(posedge clk) begin
    if (!started) begin
      hold_advance    <= hold_advance_in;
      release_advance <= release_advance_in;
      mac_cfg         <= mac_cfg_in;
      guard_skip      <= guard_skip_in;
    end
  end

  // units under test: the event window and the launcher, shapers off
  logic [              NC-1:0] gate_state;
  logic                        gate_ready;
  logic                        tx_hold;
  logic [              NC-1:0] close_valid;
  logic [           NC*SW-1:0] close_in;
  logic [              NC-1:0] close_held;
  logic [              NC-1:0] open_valid;
  logic [           NC*SW-1:0] open_in;
  logic [`ALK_TS_WINDOW_W-1:0] event_count;
  logic                        s_gev_ready;
  logic                        fetch_valid;
  logic [                CW:0] fetch_data;
  logic [                 1:0] launch;
  logic [            2*LW-1:0] launch_len;
  logic [                 1:0] flush;
  logic [                 3:0] flush_frames;
  logic                        hold_evt_valid;
  logic [              CW-1:0] hold_evt_class;
  logic [                 7:0] flush_count;
  logic [                 2:0] forced_count;
  logic [              NC-1:0] pfc_req;
  logic                        step_valid;
  logic [              SW-1:0] step_in;
  logic [                 1:0] credit_negative;

  wire [`ALK_TS_ELAPSED_W-1:0] elapsed;
  wire                         time_jump;

  alk_tsel_gate u_gate (
      .clk            (clk),
      .rst            (rst),
      .sched_ns       (sched_ns),
      .epoch          (epoch),
      .step_pending   (1'b0),
      .step_at        ({TW{1'b0}}),
      .s_gev_valid    (s_gev_valid),
      .s_gev_ready    (s_gev_ready),
      .s_gev_data     (s_gev_data),
      .hold_advance   (hold_advance),
      .release_advance(release_advance),
      .gate_state     (gate_state),
      .gate_ready     (gate_ready),
      .tx_hold        (tx_hold),
      .close_valid    (close_valid),
      .close_in       (close_in),
      .close_held     (close_held),
      .open_valid     (open_valid),
      .open_in        (open_in),
      .step_valid     (step_valid),
      .step_in        (step_in),
      .elapsed        (elapsed),
      .time_jump      (time_jump),
      .event_count    (event_count)
  );

  alk_tsel_launch u_launch (
      .clk            (clk),
      .rst            (rst),
      .mac_cfg        (mac_cfg),
      .mac_time_valid (mac_time_valid),
      .cfg_ready      (cfg_ready),
      .guard_skip     (guard_skip),
      .shaper_cfg     ({(2 * SHW) {1'b0}}),
      .gate_state     (gate_state),
      .gate_ready     (gate_ready),
      .tx_hold        (tx_hold),
      .close_valid    (close_valid),
      .close_in       (close_in),
      .close_held     (close_held),
      .open_valid     (open_valid),
      .open_in        (open_in),
      .step_valid     (step_valid),
      .step_in        (step_in),
      .elapsed        (elapsed),
      .time_jump      (time_jump),
      .pause_req      ({NC{1'b1}}),
      .pfc_req        (pfc_req),
      .status_valid   (status_valid),
      .status_data    (status_data),
      .fetch_valid    (fetch_valid),
      .fetch_ready    (fetch_ready),
      .fetch_data     (fetch_data),
      .launch         (launch),
      .launch_len     (launch_len),
      .flush          (flush),
      .flush_frames   (flush_frames),
      .chan_head_ready(chan_head_ready),
      .chan_frame_done(chan_frame_done),
      .chan_busy      (chan_busy),
      .chan_first_waiting(2'b00),
      .hold_evt_valid (hold_evt_valid),
      .hold_evt_ready (hold_evt_ready),
      .hold_evt_class (hold_evt_class),
      .flush_count    (flush_count),
      .forced_count   (forced_count),
      .credit_negative(credit_negative)
  );

  // gate events as the walker sends them after a port reset: the state in force first, then the
  // events ahead back to back, in time order and at least 128 ns apart. Once that burst has ended
  // (eight cycles without an event, as the port's readiness counts them), only events that are
  // still a lookahead away follow.
  wire           push = s_gev_valid && s_gev_ready;
  wire  [TW-1:0] push_time = s_gev_data[`ALK_GEV_TIME];
  wire  [   1:0] push_op = s_gev_data[`ALK_GEV_OP];
  logic          pushed_any;
  logic [TW-1:0] last_time;
  logic [   3:0] gap;

  always @(posedge clk) begin
    if (rst) begin
      pushed_any <= 1'b0;
      gap        <= 4'd0;
    end else if (push) begin
      pushed_any <= 1'b1;
      last_time  <= push_time;
      gap        <= 4'd0;
    end else if (gap != 4'd15) begin
      gap <= gap + 4'd1;
    end
  end

  wire burst_over = gate_ready || (pushed_any && gap >= 4'(`ALK_TS_READY_QUIET));

  always @* begin
    if (rst) assume (!s_gev_valid);
    if (s_gev_valid) begin
      assume (s_gev_data[`ALK_GEV_EPOCH] == epoch);
      assume (push_op != 2'd3);
      assume (push_time < 64'h0000_0000_0400_0000);
      assume (s_gev_data[`ALK_GEV_NOW] == !pushed_any);
      if (!pushed_any) begin
        assume (push_time <= sched_ns + GATE_LEAD && push_time + NOW_AGE >= sched_ns);
      end else begin
        assume (push_time >= last_time + MIN_INTERVAL);
      end
      if (burst_over) assume (push_time >= sched_ns + LOOKAHEAD);
    end
  end

  // a frame's length is known once its class shows a frame
  always @* begin
    if (status_valid) begin
      for (int c = 0; c < NC; c++) begin
        if (status_data[NC*LW+c]) begin
          assume (status_data[c*LW+:LW] >= LEN_MIN && status_data[c*LW+:LW] <= LEN_MAX);
        end
      end
    end
  end

`ifdef ALK_PROOF_TIGHT
  // A tight start comes at least 10 cycles after its fetch, since the fit at the fetch keeps a lead
  // of 16 cycles. Its task pins every input that it does not need, to keep steps 24 and 25 within a
  // minute: one 64-byte class 7 frame, the state in force and one more event.
  logic [1:0] push_count;

  always @(posedge clk) begin
    if (rst) push_count <= 2'd0;
    else if (push && push_count != 2'd2) push_count <= push_count + 2'd1;
  end

  always @* begin
    assume (!mac_cfg_in[`ALK_MACCFG_PREEMPT_EN] && !guard_skip_in);
    assume (mac_time_valid && cfg_ready && fetch_ready && hold_evt_ready);
    assume (chan_busy == 2'b00 && chan_frame_done == 2'b00);
    assume (status_valid && status_data[NC*LW+:NC] == {1'b1, {(NC - 1) {1'b0}}});
    assume (status_data[(NC-1)*LW+:LW] == LEN_MIN);
    if (push_count == 2'd2) assume (!s_gev_valid);
  end
`endif

  // hold state after each pushed event, in time order
  logic held_run;
  wire  held_next = (push_op == `ALK_GOP_HOLD) || ((push_op != `ALK_GOP_RELEASE) && held_run);

  always @(posedge clk) begin
    if (rst) held_run <= 1'b0;
    else if (push) held_run <= held_next;
  end

  // one event, picked freely by the solver, is watched with the event that follows it. It is in
  // force from the first cycle with R + 16 >= its time until the next one is.
  logic          watch_set;
  logic          next_set;
  logic [TW-1:0] watch_time;
  logic [NC-1:0] watch_states;
  logic          watch_held;
  logic [TW-1:0] next_time;

  always @(posedge clk) begin
    if (rst) begin
      watch_set <= 1'b0;
      next_set  <= 1'b0;
    end else if (push) begin
      if (!watch_set && watch_pick) begin
        watch_set    <= 1'b1;
        watch_time   <= push_time;
        watch_states <= s_gev_data[`ALK_GEV_STATES];
        watch_held   <= held_next;
      end else if (watch_set && !next_set) begin
        next_set  <= 1'b1;
        next_time <= push_time;
      end
    end
  end

  wire in_force = watch_set && (watch_time <= sched_ns + GATE_LEAD) &&
      !(next_set && next_time <= sched_ns + GATE_LEAD);

  // frames fetched and started on both channels, with the cycles each must keep its gate open
  logic [1:0] start;
  logic [1:0] head_open;
  logic [1:0] queue_ok;
  logic [3:0] span_active;
  logic [3:0] span_open;
  logic [3:0] span_skip;
  logic [2*LW-1:0] started_len;

  assign start = u_launch.start;

  alk_tsel_frames u_frames (
      .clk          (clk),
      .rst          (rst),
      .gate_state   (gate_state),
      .guard_skip   (guard_skip),
      .preempt_en   (mac_cfg[`ALK_MACCFG_PREEMPT_EN]),
      .status_valid (status_valid),
      .status_len   (status_data[NC*LW-1:0]),
      .fetch_valid  (fetch_valid),
      .fetch_data   (fetch_data),
      .start        (start),
      .flush        (flush),
      .flush_frames (flush_frames),
      .head_open    (head_open),
      .queue_ok     (queue_ok),
      .span_active  (span_active),
      .span_open    (span_open),
      .span_skip_now(span_skip),
      .started_len  (started_len)
  );

  // the gate invariants: no frame of a closed class starts, and a frame keeps its gate open for
  // its whole span, unless it is preemptable and the close leaves the MAC held
  wire [1:0] len_ok = ~launch | {launch_len[LW+:LW] == started_len[LW+:LW],
                                 launch_len[0+:LW] == started_len[0+:LW]};
  wire [3:0] span_shut = span_active & ~span_open;

  // the check of the gate states against the events runs as a task of its own, since each of its
  // steps takes far longer
  always @(posedge clk) begin
    if (started && !rst) begin
`ifdef ALK_PROOF_MODEL
      a_gate_model : assert (!gate_ready || !in_force || gate_state == watch_states);
`else
      a_start_open : assert ((start & ~head_open) == 2'b00);
      a_span_open : assert ((span_shut & ~span_skip) == 4'h0);
      a_span_held : assert (span_shut == 4'h0 || !in_force || watch_held);
      a_launch_len : assert (len_ok == 2'b11);
      a_queue_bound : assert (queue_ok == 2'b11);
`endif
    end
  end

  always @(posedge clk) begin
    if (started && !rst) begin
`ifdef ALK_PROOF_TIGHT
      c_tight_fit :
      cover (start[0] && close_valid[u_launch.head_class[0]] &&
          18'(close_in[u_launch.head_class[0]*SW+:SW]) * 18'd5 <=
          18'(u_launch.head_duration[0]) * 18'd32 + 18'd255);
`else
      c_launch_express : cover (launch[0]);
      c_launch_preempt : cover (launch[1]);
      c_span_held : cover ((span_shut & span_skip) != 4'h0 && in_force && watch_held);
      c_flush : cover (flush != 2'b00);
`endif
    end
  end

endmodule
