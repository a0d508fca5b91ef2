`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_sched #(
    parameter NUM_PORTS = 16
) (
    input  wire                                            clk,
    input  wire                                            rst,
    output wire [                         `ALK_SLOT_W-1:0] slot_phase,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    output wire [                           NUM_PORTS-1:0] grant_valid,
    output wire [               NUM_PORTS*`ALK_PORT_W-1:0] grant_out,
    output wire [              NUM_PORTS*`ALK_CLASS_W-1:0] grant_class,
    output wire [                           NUM_PORTS-1:0] xbar_sel_valid,
    output wire [               NUM_PORTS*`ALK_PORT_W-1:0] xbar_sel_in,
    input  wire                                            tbl_cmd_valid,
    input  wire [                       `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [                       `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [                    `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [                     `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                                            tbl_done,
    output wire [                       `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [                    `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [                     `ALK_TBL_DATA_W-1:0] tbl_rdata,
    input  wire [                        `ALK_STIME_W-1:0] sched_now,
    input  wire [                        `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                                            step_pending,
    input  wire [                        `ALK_STIME_W-1:0] step_at,
    input  wire [                        `ALK_STIME_W-1:0] step_offset,
    input  wire [                        `ALK_EPOCH_W-1:0] step_epoch,
    input  wire                                            commit_valid,
    input  wire [                           NUM_PORTS+1:0] commit_mask,
    input  wire [                        `ALK_STIME_W-1:0] commit_time,
    input  wire [                        `ALK_STIME_W-1:0] adm_base,
    input  wire [                        `ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [                        `ALK_CYCLE_W-1:0] adm_ext,
    input  wire [                          `ALK_LEN_W-1:0] adm_len,
    input  wire [                  `ALK_SCH_ADMCTRL_W-1:0] adm_ctrl,
    output wire                                            calc_req_valid,
    input  wire                                            calc_req_ready,
    output wire [                        `ALK_STIME_W-1:0] calc_req_base,
    output wire [                        `ALK_CYCLE_W-1:0] calc_req_cycle,
    output wire [                        `ALK_STIME_W-1:0] calc_req_now,
    input  wire                                            calc_resp_valid,
    input  wire                                            calc_resp_future,
    input  wire [                        `ALK_STIME_W-1:0] calc_resp_start,
    output wire                                            sch_pending,
    output wire [                        `ALK_STIME_W-1:0] sch_change_time,
    output wire [                        `ALK_STIME_W-1:0] sch_oper_base,
    output wire [                        `ALK_CYCLE_W-1:0] sch_oper_cycle,
    output wire [                        `ALK_CYCLE_W-1:0] sch_oper_ext,
    output wire [                          `ALK_LEN_W-1:0] sch_oper_len,
    output wire                                            sch_oper_valid,
    output wire                                            evt_change_error
);

  // reset stage
  wire rst_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  localparam N = NUM_PORTS;
  localparam EW = `ALK_RSV_PAIR_LSB + N * `ALK_RSV_PAIR_W;
  localparam TW = `ALK_STIME_W;
  localparam [`ALK_CYCLE_W-1:0] LOOKAHEAD = `ALK_SCHED_LOOKAHEAD_NS;

  // list timer
  wire                    cycle_valid;
  wire                    cycle_ready;
  wire [          TW-1:0] cycle_start;
  wire [          TW-1:0] cycle_end;
  wire [          TW-1:0] cycle_from;
  wire                    cycle_bank;
  wire [  `ALK_LEN_W-1:0] cycle_len;
  wire                    cycle_idle;
  wire [`ALK_EPOCH_W-1:0] cycle_epoch;
  wire                    cut_valid;
  wire [          TW-1:0] cut_end;
  wire [`ALK_EPOCH_W-1:0] cut_epoch;
  wire                    land_valid;
  wire                    land_ready;
  wire [          TW-1:0] land_start;
  wire [          TW-1:0] land_end;
  wire [          TW-1:0] land_from;
  wire                    land_bank;
  wire [  `ALK_LEN_W-1:0] land_len;
  wire                    land_idle;
  wire [`ALK_EPOCH_W-1:0] land_epoch;
  wire                    restart;
  wire                    bank_swap;
  wire [          TW-1:0] view_time;
  wire [`ALK_EPOCH_W-1:0] view_epoch;
  wire                    unused_mask = &{1'b0, commit_mask};
  wire                    unused_states = &{1'b0, adm_ctrl[`ALK_SCH_GATE_STATES]};

  alk_list_timer #(
      .LEN_W(`ALK_LEN_W),
      .LAND (1)
  ) u_timer (
      .clk             (clk),
      .rst             (rst_local),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .lookahead       (LOOKAHEAD),
      .view_time       (view_time),
      .view_epoch      (view_epoch),
      .commit_valid    (commit_valid && commit_mask[`ALK_SCH_RESV]),
      .commit_time     (commit_time),
      .adm_base        (adm_base),
      .adm_cycle       (adm_cycle),
      .adm_ext         (adm_ext),
      .adm_len         (adm_len),
      .adm_enable      (adm_ctrl[`ALK_SCH_ENABLE]),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .cycle_valid     (cycle_valid),
      .cycle_ready     (cycle_ready),
      .cycle_start     (cycle_start),
      .cycle_end       (cycle_end),
      .cycle_from      (cycle_from),
      .cycle_bank      (cycle_bank),
      .cycle_len       (cycle_len),
      .cycle_idle      (cycle_idle),
      .cycle_epoch     (cycle_epoch),
      .cut_valid       (cut_valid),
      .cut_end         (cut_end),
      .cut_epoch       (cut_epoch),
      .restart         (restart),
      .land_valid      (land_valid),
      .land_ready      (land_ready),
      .land_start      (land_start),
      .land_end        (land_end),
      .land_from       (land_from),
      .land_bank       (land_bank),
      .land_len        (land_len),
      .land_idle       (land_idle),
      .land_epoch      (land_epoch),
      .pending         (sch_pending),
      .change_time     (sch_change_time),
      .oper_base       (sch_oper_base),
      .oper_cycle      (sch_oper_cycle),
      .oper_ext        (sch_oper_ext),
      .oper_len        (sch_oper_len),
      .oper_valid      (sch_oper_valid),
      .evt_change_error(evt_change_error),
      .bank_swap       (bank_swap)
  );

  // reservation table
  wire                          walk_req;
  wire                          walk_bank;
  wire [`ALK_SCHED_INDEX_W-1:0] walk_index;
  wire                          walk_grant;
  wire [                EW-1:0] walk_rdata;
  wire                          admin_bank;
  wire                          init_done;
  wire                          unused_table = &{1'b0, admin_bank, init_done};

  alk_sched_table #(
      .NUM_PORTS(N)
  ) u_table (
      .clk          (clk),
      .rst          (rst_local),
      .tbl_cmd_valid(tbl_cmd_valid),
      .tbl_cmd_table(tbl_cmd_table),
      .tbl_cmd_op   (tbl_cmd_op),
      .tbl_cmd_index(tbl_cmd_index),
      .tbl_cmd_data (tbl_cmd_data),
      .tbl_done     (tbl_done),
      .tbl_status   (tbl_status),
      .tbl_index    (tbl_index),
      .tbl_rdata    (tbl_rdata),
      .pending      (sch_pending),
      .bank_swap    (bank_swap),
      .walk_req     (walk_req),
      .walk_bank    (walk_bank),
      .walk_index   (walk_index),
      .walk_grant   (walk_grant),
      .walk_rdata   (walk_rdata),
      .admin_bank   (admin_bank),
      .init_done    (init_done)
  );

  // window of each slot
  wire                        resv_valid;
  wire [`ALK_NUM_CLASSES-1:0] resv_classes;
  wire [             N*N-1:0] resv_map;

  alk_sched_walk #(
      .NUM_PORTS(N)
  ) u_walk (
      .clk         (clk),
      .rst         (rst_local),
      .slot_phase  (slot_phase),
      .sched_now   (sched_now),
      .sched_epoch (sched_epoch),
      .step_pending(step_pending),
      .step_at     (step_at),
      .step_offset (step_offset),
      .step_epoch  (step_epoch),
      .view_time   (view_time),
      .view_epoch  (view_epoch),
      .cycle_valid (cycle_valid),
      .cycle_ready (cycle_ready),
      .cycle_start (cycle_start),
      .cycle_end   (cycle_end),
      .cycle_from  (cycle_from),
      .cycle_bank  (cycle_bank),
      .cycle_len   (cycle_len),
      .cycle_idle  (cycle_idle),
      .cycle_epoch (cycle_epoch),
      .land_valid  (land_valid),
      .land_ready  (land_ready),
      .land_start  (land_start),
      .land_end    (land_end),
      .land_from   (land_from),
      .land_bank   (land_bank),
      .land_len    (land_len),
      .land_idle   (land_idle),
      .land_epoch  (land_epoch),
      .cut_valid   (cut_valid),
      .cut_end     (cut_end),
      .cut_epoch   (cut_epoch),
      .restart     (restart),
      .walk_req    (walk_req),
      .walk_bank   (walk_bank),
      .walk_index  (walk_index),
      .walk_grant  (walk_grant),
      .walk_rdata  (walk_rdata),
      .resv_valid  (resv_valid),
      .resv_classes(resv_classes),
      .resv_map    (resv_map)
  );

  // pre-match and iSLIP
  alk_sched_match #(
      .NUM_PORTS(N)
  ) u_match (
      .clk           (clk),
      .rst           (rst_local),
      .slot_phase    (slot_phase),
      .elig          (elig),
      .head_last     (head_last),
      .elig_after    (elig_after),
      .head_first    (head_first),
      .resv_valid    (resv_valid),
      .resv_classes  (resv_classes),
      .resv_map      (resv_map),
      .grant_valid   (grant_valid),
      .grant_out     (grant_out),
      .grant_class   (grant_class),
      .xbar_sel_valid(xbar_sel_valid),
      .xbar_sel_in   (xbar_sel_in)
  );

endmodule
