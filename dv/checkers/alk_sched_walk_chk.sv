`include "alk_defs.vh"

module alk_sched_walk_chk #(
    parameter int NUM_PORTS = 16
) (
    input logic                                                   clk,
    input logic                                                   rst,
    input logic [                                `ALK_SLOT_W-1:0] slot_phase,
    input logic [                               `ALK_STIME_W-1:0] sched_now,
    input logic [                               `ALK_EPOCH_W-1:0] sched_epoch,
    input logic                                                   step_pending,
    input logic [                               `ALK_STIME_W-1:0] step_at,
    input logic [                               `ALK_STIME_W-1:0] step_offset,
    input logic [                               `ALK_EPOCH_W-1:0] step_epoch,
    input logic                                                   cycle_valid,
    input logic                                                   cycle_ready,
    input logic [                               `ALK_STIME_W-1:0] cycle_start,
    input logic [                               `ALK_STIME_W-1:0] cycle_end,
    input logic [                               `ALK_STIME_W-1:0] cycle_from,
    input logic [                                 `ALK_LEN_W-1:0] cycle_len,
    input logic                                                   cycle_idle,
    input logic [                               `ALK_EPOCH_W-1:0] cycle_epoch,
    input logic                                                   cut_valid,
    input logic [                               `ALK_STIME_W-1:0] cut_end,
    input logic                                                   restart,
    input logic                                                   land_take,
    input logic [                               `ALK_STIME_W-1:0] land_start,
    input logic [                               `ALK_STIME_W-1:0] land_end,
    input logic [                               `ALK_STIME_W-1:0] land_from,
    input logic [                                 `ALK_LEN_W-1:0] land_len,
    input logic                                                   land_idle,
    input logic [                               `ALK_EPOCH_W-1:0] land_epoch,
    input logic                                                   active,
    input logic [                                            1:0] ctx_take,
    input logic [                                            1:0] ctx_cut,
    input logic [                                            1:0] ctx_abandon,
    input logic [                                            1:0] ctx_flush,
    input logic [                                            1:0] ctx_grant,
    input logic [                         `ALK_SCHED_INDEX_W-1:0] walk_index,
    input logic [`ALK_RSV_PAIR_LSB+NUM_PORTS*`ALK_RSV_PAIR_W-1:0] walk_rdata,
    input logic                                                   resv_valid,
    input logic [                           `ALK_NUM_CLASSES-1:0] resv_classes,
    input logic [                        NUM_PORTS*NUM_PORTS-1:0] resv_map
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int RW = `ALK_RSV_PAIR_W;
  localparam int LSB = `ALK_RSV_PAIR_LSB;
  localparam int TW = `ALK_STIME_W;
  localparam int EPW = `ALK_EPOCH_W;
  // the slot time is the schedule time 32 cycles after the phase 7 capture, 60 ns
  localparam logic [TW-1:0] LEAD_NS = 60;

  typedef struct packed {
    logic [TW-1:0]  start;
    logic [EPW-1:0] epoch;
    logic           valid;
    logic [NC-1:0]  classes;
    logic [N*N-1:0] map;
  } record_t;

  // slot time of the sample, from the capture two slots before it
  logic        [ TW-1:0] capture_now       [2];
  logic        [EPW-1:0] capture_epoch     [2];
  logic                  capture_pending   [2];
  logic        [ TW-1:0] capture_at        [2];
  logic        [ TW-1:0] capture_offset    [2];
  logic        [EPW-1:0] capture_step_epoch[2];
  int unsigned           captures;

  always_ff @(posedge clk) begin
    if (rst) begin
      captures <= 0;
    end else if (slot_phase == 3'd7) begin
      capture_now[1]        <= capture_now[0];
      capture_epoch[1]      <= capture_epoch[0];
      capture_pending[1]    <= capture_pending[0];
      capture_at[1]         <= capture_at[0];
      capture_offset[1]     <= capture_offset[0];
      capture_step_epoch[1] <= capture_step_epoch[0];
      capture_now[0]        <= sched_now;
      capture_epoch[0]      <= sched_epoch;
      capture_pending[0]    <= step_pending;
      capture_at[0]         <= step_at;
      capture_offset[0]     <= step_offset;
      capture_step_epoch[0] <= step_epoch;
      if (captures < 3) captures <= captures + 1;
    end
  end

  // window in force at the slot time: the latest record of its epoch that has started
  logic              checked;
  logic              exp_valid;
  logic    [ NC-1:0] exp_classes;
  logic    [N*N-1:0] exp_map;
  record_t           in_force;
  logic              have_force;

  // the windows of every cycle handed to each context, from its start and the durations as they
  // are read; a window read again, or read ahead and dropped by the walker, is taken once
  record_t           expected     [2][$];
  logic              walking      [2];
  logic    [ TW-1:0] window_start [2];
  logic    [ TW-1:0] walk_end     [2];
  logic    [ TW-1:0] walk_from    [2];
  logic    [EPW-1:0] walk_epoch   [2];
  int                walk_index_next[2];
  int                walk_len     [2];
  logic              data_next    [2];
  int                data_index;

  function automatic record_t decode(input logic [LSB+N*RW-1:0] data, input logic [TW-1:0] start,
                                     input logic [EPW-1:0] epoch);
    record_t r;
    r.start   = start;
    r.epoch   = epoch;
    r.valid   = 1'b1;
    r.classes = data[`ALK_RSV_CLASSES];
    r.map     = '0;
    for (int o = 0; o < N; o++) begin
      if (data[LSB+o*RW+PW] && int'(data[LSB+o*RW+:PW]) < N)
        r.map[o*N+int'(data[LSB+o*RW+:PW])] = 1'b1;
    end
    return r;
  endfunction

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int c = 0; c < 2; c++) begin
        expected[c].delete();
        walking[c]   <= 1'b0;
        data_next[c] <= 1'b0;
      end
      have_force <= 1'b0;
      checked    <= 1'b0;
    end else begin
      data_index <= int'(walk_index);
      for (int c = 0; c < 2; c++) begin
        automatic logic from_land = land_take && (c != int'(active));
        automatic logic [TW-1:0] t_start = from_land ? land_start : cycle_start;
        automatic logic [TW-1:0] t_end = from_land ? land_end : cycle_end;
        automatic logic [TW-1:0] t_from = from_land ? land_from : cycle_from;
        automatic logic [`ALK_LEN_W-1:0] t_len = from_land ? land_len : cycle_len;
        automatic logic t_idle = from_land ? land_idle : cycle_idle;
        automatic logic [EPW-1:0] t_epoch = from_land ? land_epoch : cycle_epoch;
        data_next[c] <= ctx_grant[c];

        // a time set abandons the cycle in progress, a flush also its records
        if (ctx_flush[c]) begin
          expected[c].delete();
          walking[c] <= 1'b0;
        end else if (ctx_abandon[c]) begin
          walking[c] <= 1'b0;
        end else if (ctx_take[c]) begin
          if (t_idle || t_len == '0) begin
            automatic record_t r = '0;
            r.start = (t_start < t_from) ? t_from : t_start;
            r.epoch = t_epoch;
            expected[c].push_back(r);
            walking[c] <= 1'b0;
          end else begin
            walking[c]         <= 1'b1;
            window_start[c]    <= t_start;
            walk_end[c]        <= t_end;
            walk_from[c]       <= t_from;
            walk_epoch[c]      <= t_epoch;
            walk_len[c]        <= int'(t_len);
            walk_index_next[c] <= 0;
          end
        end else if (walking[c]) begin
          if (ctx_cut[c]) walk_end[c] <= cut_end;
          if (data_next[c] && data_index == walk_index_next[c]) begin
            automatic logic [TW-1:0] window_end = window_start[c] +
                TW'(walk_rdata[`ALK_RSV_DURATION]);
            automatic logic last = (walk_index_next[c] == walk_len[c] - 1);
            if (window_start[c] >= walk_end[c]) begin
              walking[c] <= 1'b0;
            end else begin
              if (last || window_end > walk_from[c]) begin
                expected[c].push_back(decode(
                    walk_rdata, (window_start[c] < walk_from[c]) ? walk_from[c] : window_start[c],
                    walk_epoch[c]));
              end
              window_start[c]    <= window_end;
              walk_index_next[c] <= walk_index_next[c] + 1;
              if (last) walking[c] <= 1'b0;
            end
          end
        end
      end

      if (slot_phase == 3'd7 && captures >= 2) begin
        automatic logic [TW-1:0] slot_time = capture_now[1] + LEAD_NS;
        automatic logic [EPW-1:0] slot_epoch = capture_epoch[1];
        automatic logic force_now = have_force;
        automatic record_t force_rec = in_force;
        if (capture_pending[1] && slot_time >= capture_at[1]) begin
          slot_time  = slot_time + capture_offset[1];
          slot_epoch = capture_step_epoch[1];
        end
        for (int c = 0; c < 2; c++) begin
          while (expected[c].size() > 0) begin
            if (expected[c][0].epoch == slot_epoch && expected[c][0].start <= slot_time) begin
              force_rec = expected[c].pop_front();
              force_now = 1'b1;
            end else if (expected[c][0].epoch != slot_epoch &&
                         expected[c][0].epoch != EPW'(slot_epoch + 1)) begin
              void'(expected[c].pop_front());
            end else begin
              break;
            end
          end
        end
        have_force  <= force_now;
        in_force    <= force_rec;
        checked     <= 1'b1;
        exp_valid   <= force_now && force_rec.valid && force_rec.epoch == slot_epoch;
        exp_classes <= force_rec.classes;
        exp_map     <= force_rec.map;
      end
    end
  end

  // every reserved input and output at most once
  logic map_clash;

  alk_resv_map_chk #(
      .NUM_PORTS(N)
  ) u_map (
      .resv_map(resv_map),
      .clash   (map_clash)
  );

  a_window_in_force :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (slot_phase == 3'd0 && checked) |->
      resv_valid == exp_valid && (!exp_valid || (resv_classes == exp_classes && resv_map == exp_map)))
  else $error("alk_sched_walk: window registers differ from the window in force at the slot time");

  a_window_one_to_one :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) resv_valid |-> !map_clash)
  else $error("alk_sched_walk: window reserves one input or output twice");

  a_window_quiet :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      !resv_valid |-> resv_classes == '0 && resv_map == '0)
  else $error("alk_sched_walk: window fields set without a window");

endmodule

bind alk_sched_walk alk_sched_walk_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_sched_walk_chk (
    .clk         (clk),
    .rst         (rst),
    .slot_phase  (slot_phase),
    .sched_now   (sched_now),
    .sched_epoch (sched_epoch),
    .step_pending(step_pending),
    .step_at     (step_at),
    .step_offset (step_offset),
    .step_epoch  (step_epoch),
    .cycle_valid (cycle_valid),
    .cycle_ready (cycle_ready),
    .cycle_start (cycle_start),
    .cycle_end   (cycle_end),
    .cycle_from  (cycle_from),
    .cycle_len   (cycle_len),
    .cycle_idle  (cycle_idle),
    .cycle_epoch (cycle_epoch),
    .cut_valid   (cut_valid),
    .cut_end     (cut_end),
    .restart     (restart),
    .land_take   (land_valid && land_ready),
    .land_start  (land_start),
    .land_end    (land_end),
    .land_from   (land_from),
    .land_len    (land_len),
    .land_idle   (land_idle),
    .land_epoch  (land_epoch),
    .active      (active_reg),
    .ctx_take    (ctx_take),
    .ctx_cut     (ctx_cut),
    .ctx_abandon (ctx_abandon),
    .ctx_flush   (flush_reg),
    .ctx_grant   (ctx_grant),
    .walk_index  (walk_index),
    .walk_rdata  (walk_rdata),
    .resv_valid  (resv_valid),
    .resv_classes(resv_classes),
    .resv_map    (resv_map)
);

module alk_sched_walk_ctx_chk (
    input logic                    clk,
    input logic                    rst,
    input logic [ `ALK_SLOT_W-1:0] slot_phase,
    input logic                    step_pending,
    input logic                    active,
    input logic [             1:0] busy,
    input logic [`ALK_EPOCH_W-1:0] epoch_0,
    input logic [`ALK_EPOCH_W-1:0] epoch_1,
    input logic [             1:0] req,
    input logic [`ALK_EPOCH_W-1:0] slot_epoch
);

  logic same_epoch;
  assign same_epoch = busy[0] && busy[1] && epoch_0 == epoch_1;

  // Outside a step's lead at most one context holds a cycle. A time set drops a pending step, and
  // the landing cycle it leaves in the free context is flushed once the list timer has seen the set.
  a_one_free :
  assert property (@(posedge clk) disable iff (rst)
      !step_pending && busy == 2'b11 |-> ##[1:64] busy != 2'b11)
  else $error("alk_sched_walk: both walk contexts hold a cycle outside a step's lead");

  a_flip_at_epoch :
  assert property (@(posedge clk) disable iff (rst)
      active != $past(active) |-> slot_epoch != $past(slot_epoch) && $past(slot_phase) == 3'd7)
  else $error("alk_sched_walk: the active context changed without a change of the slot epoch");

  a_epoch_held_once :
  assert property (@(posedge clk) disable iff (rst) !same_epoch)
  else $error("alk_sched_walk: both walk contexts hold the same epoch");

  a_read_own_epoch :
  assert property (@(posedge clk) disable iff (rst) (req != 2'b00) |-> !same_epoch)
  else $error("alk_sched_walk: a context reads while the other holds the same epoch");

endmodule

bind alk_sched_walk alk_sched_walk_ctx_chk u_alk_sched_walk_ctx_chk (
    .clk         (clk),
    .rst         (rst),
    .slot_phase  (slot_phase),
    .step_pending(step_pending),
    .active      (active_reg),
    .busy        (ctx_busy),
    .epoch_0     (ctx_epoch[0]),
    .epoch_1     (ctx_epoch[1]),
    .req         (ctx_req),
    .slot_epoch  (slot_epoch_reg)
);
