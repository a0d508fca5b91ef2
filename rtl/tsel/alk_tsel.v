`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel #(
    parameter PORT_ID = 0
) (
    // core domain
    input  wire                                   clk_core,
    input  wire                                   rst_core,
    input  wire                                   port_rst_core,
    input  wire [               `ALK_STIME_W-1:0] sched_now,
    input  wire [               `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                                   step_pending,
    input  wire [               `ALK_STIME_W-1:0] step_at,
    input  wire [               `ALK_STIME_W-1:0] step_offset,
    input  wire [               `ALK_EPOCH_W-1:0] step_epoch,
    input  wire                                   step_apply,
    input  wire                                   commit_valid,
    input  wire [               `ALK_STIME_W-1:0] commit_time,
    input  wire [               `ALK_STIME_W-1:0] adm_base,
    input  wire [               `ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [               `ALK_CYCLE_W-1:0] adm_ext,
    input  wire [                 `ALK_LEN_W-1:0] adm_len,
    input  wire [         `ALK_SCH_ADMCTRL_W-1:0] adm_ctrl,
    output wire                                   calc_req_valid,
    input  wire                                   calc_req_ready,
    output wire [               `ALK_STIME_W-1:0] calc_req_base,
    output wire [               `ALK_CYCLE_W-1:0] calc_req_cycle,
    output wire [               `ALK_STIME_W-1:0] calc_req_now,
    input  wire                                   calc_resp_valid,
    input  wire                                   calc_resp_future,
    input  wire [               `ALK_STIME_W-1:0] calc_resp_start,
    input  wire                                   tbl_cmd_valid,
    input  wire [              `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [              `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [           `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [            `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                                   tbl_done,
    output wire [              `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [           `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [            `ALK_TBL_DATA_W-1:0] tbl_rdata,
    output wire                                   sch_pending,
    output wire [               `ALK_STIME_W-1:0] sch_change_time,
    output wire [               `ALK_STIME_W-1:0] sch_oper_base,
    output wire [               `ALK_CYCLE_W-1:0] sch_oper_cycle,
    output wire [               `ALK_CYCLE_W-1:0] sch_oper_ext,
    output wire [                 `ALK_LEN_W-1:0] sch_oper_len,
    output wire                                   sch_oper_valid,
    output wire                                   evt_change_error,
    input  wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    input  wire [                            3:0] head_count,
    output wire                                   m_fetch_valid,
    input  wire                                   m_fetch_ready,
    output wire [               `ALK_CLASS_W-1:0] m_fetch_class,
    output wire                                   m_fetch_channel,
    input  wire [       `ALK_TS_CFG_WORDS*32-1:0] cfg_tsel,
    output wire [                           31:0] tsel_status,
    output wire                                   tsel_evt_hold,
    output wire [               `ALK_CLASS_W-1:0] tsel_evt_hold_class,
    output wire                                   tsel_evt_forced,
    // MAC domain
    input  wire                                   mac_clk,
    input  wire                                   port_rst_mac,
    input  wire [               `ALK_STIME_W-1:0] mac_sched_ns,
    input  wire [               `ALK_EPOCH_W-1:0] mac_epoch,
    input  wire                                   mac_step_pending,
    input  wire [               `ALK_STIME_W-1:0] mac_step_at,
    input  wire                                   mac_time_valid,
    input  wire [              `ALK_MACCFG_W-1:0] mac_cfg,
    input  wire [           `ALK_NUM_CLASSES-1:0] mac_pause_req,
    output wire [           `ALK_NUM_CLASSES-1:0] pfc_req,
    output wire [                            1:0] launch,
    output wire [               2*`ALK_LEN_W-1:0] launch_len,
    output wire [                            1:0] flush,
    output wire [                            3:0] flush_frames,
    input  wire [                            1:0] chan_head_ready,
    input  wire [                            1:0] chan_frame_done,
    input  wire [                            1:0] chan_busy,
    input  wire [                            1:0] chan_first_waiting,
    output wire                                   tx_hold
);

  // reset stages
  wire rst_core_local;
  wire port_rst_core_local;
  wire port_rst_mac_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk_core),
      .rst_in (rst_core),
      .rst_out(rst_core_local)
  );

  alk_reset_stage u_port_reset_stage (
      .clk    (clk_core),
      .rst_in (port_rst_core),
      .rst_out(port_rst_core_local)
  );

  alk_reset_stage u_mac_reset_stage (
      .clk    (mac_clk),
      .rst_in (port_rst_mac),
      .rst_out(port_rst_mac_local)
  );

  wire                  gev_valid;
  wire                  gev_ready;
  wire [`ALK_GEV_W-1:0] gev_data;

  // gate list walker, core domain
  alk_tsel_walker #(
      .PORT_ID(PORT_ID)
  ) u_walker (
      .clk             (clk_core),
      .rst             (rst_core_local),
      .port_rst        (port_rst_core_local),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .step_apply      (step_apply),
      .commit_valid    (commit_valid),
      .commit_time     (commit_time),
      .adm_base        (adm_base),
      .adm_cycle       (adm_cycle),
      .adm_ext         (adm_ext),
      .adm_len         (adm_len),
      .adm_ctrl        (adm_ctrl),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .tbl_cmd_valid   (tbl_cmd_valid),
      .tbl_cmd_table   (tbl_cmd_table),
      .tbl_cmd_op      (tbl_cmd_op),
      .tbl_cmd_index   (tbl_cmd_index),
      .tbl_cmd_data    (tbl_cmd_data),
      .tbl_done        (tbl_done),
      .tbl_status      (tbl_status),
      .tbl_index       (tbl_index),
      .tbl_rdata       (tbl_rdata),
      .m_gev_valid     (gev_valid),
      .m_gev_ready     (gev_ready),
      .m_gev_data      (gev_data),
      .sch_pending     (sch_pending),
      .sch_change_time (sch_change_time),
      .sch_oper_base   (sch_oper_base),
      .sch_oper_cycle  (sch_oper_cycle),
      .sch_oper_ext    (sch_oper_ext),
      .sch_oper_len    (sch_oper_len),
      .sch_oper_valid  (sch_oper_valid),
      .evt_change_error(evt_change_error)
  );

  // crossings, gate window and launchers
  alk_tsel_egress u_egress (
      .clk_core           (clk_core),
      .port_rst_core      (port_rst_core_local),
      .head_valid         (head_valid),
      .head_len           (head_len),
      .head_count         (head_count),
      .m_fetch_valid      (m_fetch_valid),
      .m_fetch_ready      (m_fetch_ready),
      .m_fetch_class      (m_fetch_class),
      .m_fetch_channel    (m_fetch_channel),
      .s_gev_valid        (gev_valid),
      .s_gev_ready        (gev_ready),
      .s_gev_data         (gev_data),
      .cfg_tsel           (cfg_tsel),
      .tsel_status        (tsel_status),
      .tsel_evt_hold      (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .tsel_evt_forced    (tsel_evt_forced),
      .mac_clk            (mac_clk),
      .port_rst_mac       (port_rst_mac_local),
      .mac_sched_ns       (mac_sched_ns),
      .mac_epoch          (mac_epoch),
      .mac_step_pending   (mac_step_pending),
      .mac_step_at        (mac_step_at),
      .mac_time_valid     (mac_time_valid),
      .mac_cfg            (mac_cfg),
      .mac_pause_req      (mac_pause_req),
      .pfc_req            (pfc_req),
      .launch             (launch),
      .launch_len         (launch_len),
      .flush              (flush),
      .flush_frames       (flush_frames),
      .chan_head_ready    (chan_head_ready),
      .chan_frame_done    (chan_frame_done),
      .chan_busy          (chan_busy),
      .chan_first_waiting (chan_first_waiting),
      .tx_hold            (tx_hold)
  );

endmodule
