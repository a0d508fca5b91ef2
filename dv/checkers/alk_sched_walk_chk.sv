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
    input logic                                                   walk_grant,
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

  // the windows of every cycle handed over, from its start and the durations as they are read
  record_t           expected     [$];
  logic              walking;
  logic    [ TW-1:0] window_start;
  logic    [ TW-1:0] walk_end;
  logic    [ TW-1:0] walk_from;
  logic    [EPW-1:0] walk_epoch;
  int                walk_left;
  logic              data_next;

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
      expected.delete();
      walking    <= 1'b0;
      data_next  <= 1'b0;
      have_force <= 1'b0;
      checked    <= 1'b0;
    end else begin
      data_next <= walk_grant;

      // only a time set abandons the cycle in progress; after a step the cut cycle runs to step_at
      if (restart && !cycle_valid) begin
        walking <= 1'b0;
      end else if (cycle_valid && cycle_ready) begin
        if (cycle_idle || cycle_len == '0) begin
          automatic record_t r = '0;
          r.start = (cycle_start < cycle_from) ? cycle_from : cycle_start;
          r.epoch = cycle_epoch;
          expected.push_back(r);
          walking <= 1'b0;
        end else begin
          walking      <= 1'b1;
          window_start <= cycle_start;
          walk_end     <= cycle_end;
          walk_from    <= cycle_from;
          walk_epoch   <= cycle_epoch;
          walk_left    <= int'(cycle_len);
        end
      end else if (walking) begin
        if (cut_valid) walk_end <= cut_end;
        if (data_next) begin
          automatic logic [TW-1:0] window_end = window_start + TW'(walk_rdata[`ALK_RSV_DURATION]);
          automatic logic last = (walk_left == 1);
          if (window_start >= walk_end) begin
            walking <= 1'b0;
          end else begin
            if (last || window_end > walk_from) begin
              expected.push_back(
                  decode(
                  walk_rdata, (window_start < walk_from) ? walk_from : window_start, walk_epoch));
            end
            window_start <= window_end;
            walk_left    <= walk_left - 1;
            if (last) walking <= 1'b0;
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
        while (expected.size() > 0) begin
          if (expected[0].epoch == slot_epoch && expected[0].start <= slot_time) begin
            force_rec = expected.pop_front();
            force_now = 1'b1;
          end else if (expected[0].epoch != slot_epoch &&
                       expected[0].epoch != EPW'(slot_epoch + 1)) begin
            void'(expected.pop_front());
          end else begin
            break;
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
  logic         map_clash;
  logic [N-1:0] map_row;
  logic [N-1:0] map_seen;
  logic [N-1:0] map_twice;

  always_comb begin
    map_clash = 1'b0;
    map_seen  = '0;
    map_twice = '0;
    for (int o = 0; o < N; o++) begin
      map_row = resv_map[o*N+:N];
      if ((map_row & (map_row - 1'b1)) != '0) map_clash = 1'b1;
      map_twice = map_twice | (map_seen & map_row);
      map_seen  = map_seen | map_row;
    end
    if (map_twice != '0) map_clash = 1'b1;
  end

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
    .walk_grant  (walk_grant),
    .walk_rdata  (walk_rdata),
    .resv_valid  (resv_valid),
    .resv_classes(resv_classes),
    .resv_map    (resv_map)
);
