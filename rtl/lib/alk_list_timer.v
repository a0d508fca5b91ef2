`include "alk_defs.vh"

module alk_list_timer #(
    parameter LEN_W = 11,
    parameter LAND  = 0
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] sched_now,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    step_pending,
    input  wire [`ALK_STIME_W-1:0] step_at,
    input  wire [`ALK_STIME_W-1:0] step_offset,
    input  wire [`ALK_EPOCH_W-1:0] step_epoch,
    input  wire [`ALK_CYCLE_W-1:0] lookahead,
    output wire [`ALK_STIME_W-1:0] view_time,
    output wire [`ALK_EPOCH_W-1:0] view_epoch,
    input  wire                    commit_valid,
    input  wire [`ALK_STIME_W-1:0] commit_time,
    input  wire [`ALK_STIME_W-1:0] adm_base,
    input  wire [`ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [`ALK_CYCLE_W-1:0] adm_ext,
    input  wire [       LEN_W-1:0] adm_len,
    input  wire                    adm_enable,
    output wire                    calc_req_valid,
    input  wire                    calc_req_ready,
    output wire [`ALK_STIME_W-1:0] calc_req_base,
    output wire [`ALK_CYCLE_W-1:0] calc_req_cycle,
    output wire [`ALK_STIME_W-1:0] calc_req_now,
    input  wire                    calc_resp_valid,
    input  wire                    calc_resp_future,
    input  wire [`ALK_STIME_W-1:0] calc_resp_start,
    output wire                    cycle_valid,
    input  wire                    cycle_ready,
    output wire [`ALK_STIME_W-1:0] cycle_start,
    output wire [`ALK_STIME_W-1:0] cycle_end,
    output wire [`ALK_STIME_W-1:0] cycle_from,
    output wire                    cycle_bank,
    output wire [       LEN_W-1:0] cycle_len,
    output wire                    cycle_idle,
    output wire [`ALK_EPOCH_W-1:0] cycle_epoch,
    output wire                    cut_valid,
    output wire [`ALK_STIME_W-1:0] cut_end,
    output wire [`ALK_EPOCH_W-1:0] cut_epoch,
    output wire                    restart,
    output wire                    land_valid,
    input  wire                    land_ready,
    output wire [`ALK_STIME_W-1:0] land_start,
    output wire [`ALK_STIME_W-1:0] land_end,
    output wire [`ALK_STIME_W-1:0] land_from,
    output wire                    land_bank,
    output wire [       LEN_W-1:0] land_len,
    output wire                    land_idle,
    output wire [`ALK_EPOCH_W-1:0] land_epoch,
    output wire                    pending,
    output wire [`ALK_STIME_W-1:0] change_time,
    output wire [`ALK_STIME_W-1:0] oper_base,
    output wire [`ALK_CYCLE_W-1:0] oper_cycle,
    output wire [`ALK_CYCLE_W-1:0] oper_ext,
    output wire [       LEN_W-1:0] oper_len,
    output wire                    oper_valid,
    output wire                    evt_change_error,
    output wire                    bank_swap
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam CW = `ALK_CYCLE_W;

  wire             view_ready;
  wire             commit_taken;
  wire [   TW-1:0] admin_base;
  wire [   CW-1:0] admin_cycle;
  wire [   CW-1:0] admin_ext;
  wire [     CW:0] admin_span;
  wire [LEN_W-1:0] admin_len;
  wire             admin_enable;
  wire             change_usable;
  wire             commit_wait;
  wire [   TW-1:0] current_time;
  wire [   EW-1:0] change_epoch;
  wire             step_open;
  wire             post_valid;
  wire             post_set;
  wire [   EW-1:0] post_epoch;
  wire [   TW-1:0] post_from;
  wire             post_swap;
  wire             post_run;
  wire             post_future;
  wire [   TW-1:0] post_start;
  wire             seq_ready;
  wire             cur_valid;
  wire [   TW-1:0] cur_end;
  wire             cur_forever;
  wire [   EW-1:0] run_epoch;
  wire             run_valid;
  wire [   TW-1:0] run_base;
  wire [   CW-1:0] run_cycle;
  wire             took_swap;
  wire             took_step;
  wire [   TW-1:0] took_from;
  wire [   EW-1:0] took_epoch;
  wire             land_match;
  wire             lock_req;
  wire             lock_grant;
  wire             act_drop;
  wire             act_cut;
  wire             act_next;
  wire             act_set;
  wire             act_step;
  wire [   TW-1:0] act_time;
  wire [   EW-1:0] act_epoch;

  alk_list_timer_view u_view (
      .clk         (clk),
      .rst         (rst),
      .sched_now   (sched_now),
      .sched_epoch (sched_epoch),
      .step_pending(step_pending),
      .step_at     (step_at),
      .step_offset (step_offset),
      .step_epoch  (step_epoch),
      .lookahead   (lookahead),
      .view_time   (view_time),
      .view_epoch  (view_epoch),
      .view_ready  (view_ready)
  );

  alk_list_timer_change #(
      .LEN_W(LEN_W)
  ) u_change (
      .clk             (clk),
      .rst             (rst),
      .view_time       (view_time),
      .view_epoch      (view_epoch),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .commit_valid    (commit_valid),
      .commit_time     (commit_time),
      .adm_base        (adm_base),
      .adm_cycle       (adm_cycle),
      .adm_ext         (adm_ext),
      .adm_len         (adm_len),
      .adm_enable      (adm_enable),
      .pending         (pending),
      .commit_taken    (commit_taken),
      .change_error    (evt_change_error),
      .admin_base      (admin_base),
      .admin_cycle     (admin_cycle),
      .admin_ext       (admin_ext),
      .admin_span      (admin_span),
      .admin_len       (admin_len),
      .admin_enable    (admin_enable),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .change_usable   (change_usable),
      .commit_wait     (commit_wait),
      .current_time    (current_time),
      .change_time     (change_time),
      .change_epoch    (change_epoch),
      .step_open       (step_open),
      .post_valid      (post_valid),
      .post_set        (post_set),
      .post_epoch      (post_epoch),
      .post_from       (post_from),
      .post_swap       (post_swap),
      .post_run        (post_run),
      .post_future     (post_future),
      .post_start      (post_start),
      .seq_ready       (seq_ready),
      .cur_valid       (cur_valid),
      .cur_end         (cur_end),
      .cur_forever     (cur_forever),
      .run_epoch       (run_epoch),
      .run_valid       (run_valid),
      .run_base        (run_base),
      .run_cycle       (run_cycle),
      .took_swap       (took_swap),
      .took_step       (took_step),
      .took_epoch      (took_epoch),
      .land_match      (land_match),
      .lock_req        (lock_req),
      .lock_grant      (lock_grant),
      .act_drop        (act_drop),
      .act_cut         (act_cut),
      .act_next        (act_next),
      .act_set         (act_set),
      .act_step        (act_step),
      .act_time        (act_time),
      .act_epoch       (act_epoch)
  );

  alk_list_timer_seq #(
      .LEN_W(LEN_W),
      .LAND (LAND)
  ) u_seq (
      .clk          (clk),
      .rst          (rst),
      .view_time    (view_time),
      .view_epoch   (view_epoch),
      .view_ready   (view_ready),
      .step_at      (step_at),
      .admin_base   (admin_base),
      .admin_cycle  (admin_cycle),
      .admin_span   (admin_span),
      .admin_len    (admin_len),
      .admin_enable (admin_enable),
      .change_usable(change_usable),
      .commit_wait  (commit_wait),
      .current_time (current_time),
      .change_time  (change_time),
      .change_epoch (change_epoch),
      .step_open    (step_open),
      .post_valid   (post_valid),
      .post_set     (post_set),
      .post_epoch   (post_epoch),
      .post_from    (post_from),
      .post_swap    (post_swap),
      .post_run     (post_run),
      .post_future  (post_future),
      .post_start   (post_start),
      .lock_req     (lock_req),
      .lock_grant   (lock_grant),
      .act_drop     (act_drop),
      .act_cut      (act_cut),
      .act_next     (act_next),
      .act_set      (act_set),
      .act_step     (act_step),
      .act_time     (act_time),
      .act_epoch    (act_epoch),
      .seq_ready    (seq_ready),
      .cur_valid    (cur_valid),
      .cur_end      (cur_end),
      .cur_forever  (cur_forever),
      .run_epoch    (run_epoch),
      .run_valid    (run_valid),
      .run_base     (run_base),
      .run_cycle    (run_cycle),
      .took_swap    (took_swap),
      .took_step    (took_step),
      .took_from    (took_from),
      .took_epoch   (took_epoch),
      .land_match   (land_match),
      .cycle_valid  (cycle_valid),
      .cycle_ready  (cycle_ready),
      .cycle_start  (cycle_start),
      .cycle_end    (cycle_end),
      .cycle_from   (cycle_from),
      .cycle_bank   (cycle_bank),
      .cycle_len    (cycle_len),
      .cycle_idle   (cycle_idle),
      .cycle_epoch  (cycle_epoch),
      .cut_valid    (cut_valid),
      .cut_end      (cut_end),
      .cut_epoch    (cut_epoch),
      .restart      (restart),
      .land_valid   (land_valid),
      .land_ready   (land_ready),
      .land_start   (land_start),
      .land_end     (land_end),
      .land_from    (land_from),
      .land_bank    (land_bank),
      .land_len     (land_len),
      .land_idle    (land_idle),
      .land_epoch   (land_epoch)
  );

  alk_list_timer_status #(
      .LEN_W(LEN_W)
  ) u_status (
      .clk         (clk),
      .rst         (rst),
      .sched_now   (sched_now),
      .sched_epoch (sched_epoch),
      .commit_taken(commit_taken),
      .change_error(evt_change_error),
      .took_swap   (took_swap),
      .took_from   (took_from),
      .took_epoch  (took_epoch),
      .adm_base    (admin_base),
      .adm_cycle   (admin_cycle),
      .adm_ext     (admin_ext),
      .adm_len     (admin_len),
      .adm_enable  (admin_enable),
      .pending     (pending),
      .oper_base   (oper_base),
      .oper_cycle  (oper_cycle),
      .oper_ext    (oper_ext),
      .oper_len    (oper_len),
      .oper_valid  (oper_valid),
      .bank_swap   (bank_swap)
  );

endmodule
