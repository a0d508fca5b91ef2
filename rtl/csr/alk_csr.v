`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk_core,
    input  wire                                               rst_core,
    input  wire                                               init_done,
    input  wire [                              NUM_PORTS-1:0] mac_clk,
    input  wire [                              NUM_PORTS-1:0] port_rst_mac,
    input  wire [                              NUM_PORTS-1:0] port_rst_core,
    input  wire                                               s_axil_awvalid,
    output wire                                               s_axil_awready,
    input  wire [                                       15:0] s_axil_awaddr,
    /* verilator lint_off UNUSEDSIGNAL */
    // protection bits are ignored
    input  wire [                                        2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                               s_axil_wvalid,
    output wire                                               s_axil_wready,
    input  wire [                                       31:0] s_axil_wdata,
    input  wire [                                        3:0] s_axil_wstrb,
    output wire                                               s_axil_bvalid,
    input  wire                                               s_axil_bready,
    output wire [                                        1:0] s_axil_bresp,
    input  wire                                               s_axil_arvalid,
    output wire                                               s_axil_arready,
    input  wire [                                       15:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                        2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                               s_axil_rvalid,
    input  wire                                               s_axil_rready,
    output wire [                                       31:0] s_axil_rdata,
    output wire [                                        1:0] s_axil_rresp,
    output wire                                               irq,
    output wire [                NUM_PORTS*`ALK_MACCFG_W-1:0] mac_cfg,
    output wire [                           NUM_PORTS*12-1:0] cfg_default_vid,
    output wire [                            NUM_PORTS*3-1:0] cfg_default_pcp,
    output wire [                   NUM_PORTS*`ALK_LEN_W-1:0] cfg_max_len,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    output wire                                               cfg_age_enable,
    output wire [                                       31:0] cfg_age_period,
    output wire [                         `ALK_MAX_PORTS-1:0] cfg_mgmt_mask,
    output wire [                       `ALK_NUM_CLASSES-1:0] cfg_lossless_mask,
    output wire                                               cfg_pause_mode,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_min,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_max,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xoff,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xon,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_min,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_max,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xoff,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xon,
    output wire [                                       10:0] cfg_de_limit,
    output wire [                                        3:0] cfg_voq_alpha,
    output wire [                    `ALK_NUM_CLASSES*10-1:0] cfg_obuf_min,
    output wire [                            `ALK_INCR_W-1:0] cfg_time_incr,
    output wire                                               time_set_valid,
    output wire [                       `ALK_TIME_FULL_W-1:0] time_set_value,
    input  wire [                       `ALK_TIME_FULL_W-1:0] time_now,
    output wire                                               ts_rd_req,
    output wire [                            `ALK_PORT_W-1:0] ts_rd_port,
    output wire                                               ts_rd_dir,
    input  wire                                               ts_rd_valid,
    input  wire [                        `ALK_TBL_DATA_W-1:0] ts_rd_data,
    input  wire [                            2*NUM_PORTS-1:0] ts_pending,
    input  wire [                            2*NUM_PORTS-1:0] ts_overflow,
    output wire                                               tbl_cmd_valid,
    output wire [                          `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    output wire [                          `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    output wire [                       `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    output wire [                        `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input  wire                                               fdb_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] fdb_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] fdb_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] fdb_tbl_rdata,
    input  wire                                               psfp_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] psfp_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] psfp_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] psfp_tbl_rdata,
    input  wire [                              NUM_PORTS-1:0] verdict_valid,
    input  wire [                   NUM_PORTS*`ALK_VER_W-1:0] verdict_data,
    input  wire [                              NUM_PORTS-1:0] rx_runt,
    input  wire [                              NUM_PORTS-1:0] rx_runt_error,
    input  wire [                              NUM_PORTS-1:0] ibuf_evt_drop,
    input  wire [                              NUM_PORTS-1:0] obuf_evt_discard,
    input  wire [                              NUM_PORTS-1:0] commit_valid,
    input  wire                                               fdb_evt_learn,
    input  wire                                               fdb_evt_learn_drop,
    input  wire                                               fdb_evt_age,
    input  wire [                            NUM_PORTS*3-1:0] ibuf_evt_class,
    input  wire [                              NUM_PORTS-1:0] ibuf_evt_pfc,
    input  wire [                              NUM_PORTS-1:0] ibuf_evt_pause,
    input  wire [                            NUM_PORTS*3-1:0] obuf_evt_class,
    input  wire [                            NUM_PORTS*3-1:0] commit_class,
    input  wire [                   NUM_PORTS*`ALK_LEN_W-1:0] commit_len,
    input  wire [                              NUM_PORTS-1:0] tsel_evt_hold,
    input  wire [                            NUM_PORTS*3-1:0] tsel_evt_hold_class,
    input  wire                                               pst_valid,
    input  wire [                             `ALK_PST_W-1:0] pst_data,
    input  wire                                               psfp_evt_blocked,
    input  wire                                               pps,
    input  wire                                               sched_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] sched_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] sched_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] sched_tbl_rdata,
    input  wire                                               tsel_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] tsel_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] tsel_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] tsel_tbl_rdata,
    input  wire [                           `ALK_STIME_W-1:0] sched_now,
    input  wire [                           `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                                               step_pending,
    input  wire [                           `ALK_STIME_W-1:0] step_at,
    input  wire                                               evt_step_applied,
    input  wire                                               evt_step_refused,
    input  wire                                               time_set_busy,
    input  wire [                              NUM_PORTS-1:0] replica_locked,
    output wire                                               step_req,
    output wire [                           `ALK_STIME_W-1:0] step_req_offset,
    output wire                                               sch_commit_valid,
    output wire [                            NUM_PORTS+2-1:0] sch_commit_mask,
    output wire [                           `ALK_STIME_W-1:0] sch_commit_time,
    input  wire [                            NUM_PORTS+2-1:0] sch_pending,
    input  wire [             (NUM_PORTS+2)*`ALK_STIME_W-1:0] sch_change_time,
    input  wire [             (NUM_PORTS+2)*`ALK_STIME_W-1:0] sch_oper_base,
    input  wire [             (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] sch_oper_cycle,
    input  wire [             (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] sch_oper_ext,
    input  wire [               (NUM_PORTS+2)*`ALK_LEN_W-1:0] sch_oper_len,
    input  wire [                            NUM_PORTS+2-1:0] sch_oper_valid,
    input  wire [                            NUM_PORTS+2-1:0] evt_change_error,
    output wire [             (NUM_PORTS+2)*`ALK_STIME_W-1:0] adm_base,
    output wire [             (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] adm_cycle,
    output wire [             (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] adm_ext,
    output wire [               (NUM_PORTS+2)*`ALK_LEN_W-1:0] adm_len,
    output wire [       (NUM_PORTS+2)*`ALK_SCH_ADMCTRL_W-1:0] adm_ctrl,
    output wire [       NUM_PORTS*`ALK_CSR_TSEL_WORDS*32-1:0] cfg_tsel,
    input  wire [                           NUM_PORTS*32-1:0] tsel_status,
    input  wire [                              NUM_PORTS-1:0] tsel_evt_forced
);

  // reset stages, one per port for the port resets
  wire                 rst_core_local;
  wire [NUM_PORTS-1:0] port_rst_core_local;
  wire [NUM_PORTS-1:0] port_rst_mac_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk_core),
      .rst_in (rst_core),
      .rst_out(rst_core_local)
  );

  genvar r;
  generate
    for (r = 0; r < NUM_PORTS; r = r + 1) begin : g_port_reset
      alk_reset_stage u_port_reset_stage (
          .clk    (clk_core),
          .rst_in (port_rst_core[r]),
          .rst_out(port_rst_core_local[r])
      );

      alk_reset_stage u_mac_reset_stage (
          .clk    (mac_clk[r]),
          .rst_in (port_rst_mac[r]),
          .rst_out(port_rst_mac_local[r])
      );
    end
  endgenerate

  localparam N = NUM_PORTS;

  // write and read sides of the slave
  wire                             wr_en;
  wire [                     15:0] wr_addr;
  wire [                     31:0] wr_data;
  wire [                     31:0] wr_mask;
  wire [                     31:0] wr_set;
  wire                             wr_port;
  wire                             wr_class;
  wire                             wr_obuf_min;
  wire [                     15:0] rd_addr;
  wire                             rd_sample;

  // register image
  wire [`ALK_CSR_IMG_WORDS*32-1:0] image;
  wire [                32*32-1:0] regs_image;
  wire [                32*32-1:0] time_image;
  wire [                 8*32-1:0] tbl_image;
  wire [              16*8*32-1:0] port_image;
  wire [                40*32-1:0] class_image;
  wire [  `ALK_CSR_IMG_CNT*32-1:0] wr_image;

  // counters
  wire [                     31:0] cnt_sel;
  wire [                     31:0] cnt_hi;
  wire                             cnt_rd_start;
  wire [                      2:0] cnt_rd_group;
  wire [                      9:0] cnt_rd_addr;
  wire [                      2:0] cnt_rd_lane;
  wire                             cnt_rd_valid;
  wire [                     63:0] cnt_rd_data;
  wire                             cnt_clearing;
  wire                             counter_clear;

  // table engine
  wire                             tbl_start;
  wire [     `ALK_TBL_INDEX_W-1:0] tbl_index;
  wire [      `ALK_TBL_DATA_W-1:0] tbl_data;
  wire                             tbl_busy;
  wire                             tbl_finish;
  wire [        `ALK_TBL_ST_W-1:0] tbl_finish_status;
  wire [     `ALK_TBL_INDEX_W-1:0] tbl_finish_index;
  wire [      `ALK_TBL_DATA_W-1:0] tbl_finish_rdata;
  wire                             tbl_finish_load;
  wire                             tbl_finish_timeout;

  // schedules and interrupts
  wire                             sched_wr_hit;
  wire                             sched_rd_hit;
  wire [                     31:0] sched_rdata;
  wire                             change_error_flag;
  wire                             evt_commit_done;
  wire                             evt_commit_refused;
  wire                             evt_step_blocked;
  wire                             set_refuse;
  wire                             replica_irq;
  wire                             irq_ts_pending;
  wire                             irq_ts_overflow;

  assign image[`ALK_CSR_IMG_WORDS*32-1:`ALK_CSR_IMG_ZERO*32] =
      {((`ALK_CSR_IMG_WORDS - `ALK_CSR_IMG_ZERO) * 32) {1'b0}};
  assign image[`ALK_CSR_IMG_GLOBAL*32+:32*32] = regs_image | time_image;
  assign image[`ALK_CSR_IMG_PORT*32+:16*8*32] = port_image;
  assign image[`ALK_CSR_IMG_CLASS*32+:40*32] = class_image;
  assign image[`ALK_CSR_IMG_TBL*32+:8*32] = tbl_image;
  assign image[`ALK_CSR_IMG_CNT*32+:4*32] = {{31'd0, cnt_clearing}, cnt_hi, 32'd0, cnt_sel};

  // a partial write keeps the unstrobed bytes of each word from that word alone, so that the
  // write address selects no word of the image in front of the registers
  generate
    genvar g;
    for (g = 0; g < `ALK_CSR_IMG_CNT; g = g + 1) begin : g_wr_image
      assign wr_image[g*32+:32] = (image[g*32+:32] & ~wr_mask) | wr_set;
    end
  endgenerate

  alk_csr_axil #(
      .NUM_PORTS(N)
  ) u_axil (
      .clk           (clk_core),
      .rst           (rst_core_local),
      .init_done     (init_done),
      .cnt_clearing  (cnt_clearing),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .image         (image),
      .sched_wr_hit  (sched_wr_hit),
      .sched_rd_hit  (sched_rd_hit),
      .sched_rdata   (sched_rdata),
      .wr_en         (wr_en),
      .wr_addr       (wr_addr),
      .wr_data       (wr_data),
      .wr_mask       (wr_mask),
      .wr_set        (wr_set),
      .wr_port       (wr_port),
      .wr_class      (wr_class),
      .wr_obuf_min   (wr_obuf_min),
      .rd_addr       (rd_addr),
      .rd_sample     (rd_sample),
      .cnt_sel       (cnt_sel),
      .cnt_hi        (cnt_hi),
      .cnt_rd_start  (cnt_rd_start),
      .cnt_rd_group  (cnt_rd_group),
      .cnt_rd_addr   (cnt_rd_addr),
      .cnt_rd_lane   (cnt_rd_lane),
      .cnt_rd_valid  (cnt_rd_valid),
      .cnt_rd_data   (cnt_rd_data),
      .ts_rd_req     (ts_rd_req),
      .ts_rd_port    (ts_rd_port),
      .ts_rd_dir     (ts_rd_dir),
      .ts_rd_valid   (ts_rd_valid),
      .ts_rd_data    (ts_rd_data)
  );

  alk_csr_regs #(
      .NUM_PORTS(N)
  ) u_regs (
      .clk               (clk_core),
      .rst               (rst_core_local),
      .wr_en             (wr_en),
      .wr_addr           (wr_addr),
      .wr_low_byte       (wr_mask[0]),
      .wr_image          (wr_image[`ALK_CSR_IMG_GLOBAL*32+:32*32]),
      .wr_tbl_image      (wr_image[`ALK_CSR_IMG_TBL*32+:8*32]),
      .wr_set            (wr_set),
      .tbl_start         (tbl_start),
      .tbl_index         (tbl_index),
      .tbl_data          (tbl_data),
      .tbl_busy          (tbl_busy),
      .tbl_finish        (tbl_finish),
      .tbl_finish_status (tbl_finish_status),
      .tbl_finish_index  (tbl_finish_index),
      .tbl_finish_rdata  (tbl_finish_rdata),
      .tbl_finish_load   (tbl_finish_load),
      .tbl_finish_timeout(tbl_finish_timeout),
      .irq_ts_pending    (irq_ts_pending),
      .irq_ts_overflow   (irq_ts_overflow),
      .evt_commit_done   (evt_commit_done),
      .evt_commit_refused(evt_commit_refused),
      .evt_change_error  (evt_change_error),
      .evt_step_applied  (evt_step_applied),
      .evt_step_refused  (evt_step_refused || evt_step_blocked),
      .replica_irq       (replica_irq),
      .psfp_evt_blocked  (psfp_evt_blocked),
      .fdb_evt_learn_drop(fdb_evt_learn_drop),
      .pps               (pps),
      .tsel_evt_forced   (|tsel_evt_forced),
      .change_error_flag (change_error_flag),
      .irq               (irq),
      .counter_clear     (counter_clear),
      .image             (regs_image),
      .tbl_image         (tbl_image),
      .cfg_age_enable    (cfg_age_enable),
      .cfg_age_period    (cfg_age_period),
      .cfg_mgmt_mask     (cfg_mgmt_mask),
      .cfg_lossless_mask (cfg_lossless_mask),
      .cfg_pause_mode    (cfg_pause_mode),
      .cfg_de_limit      (cfg_de_limit),
      .cfg_voq_alpha     (cfg_voq_alpha)
  );

  alk_csr_time #(
      .NUM_PORTS(N)
  ) u_time (
      .clk            (clk_core),
      .rst            (rst_core_local),
      .wr_en          (wr_en),
      .wr_addr        (wr_addr),
      .wr_set         (wr_set),
      .wr_image       (wr_image[`ALK_CSR_IMG_GLOBAL*32+:32*32]),
      .set_refuse     (set_refuse),
      .rd_addr        (rd_addr),
      .rd_sample      (rd_sample),
      .time_now       (time_now),
      .ts_rd_valid    (ts_rd_valid),
      .ts_rd_data     (ts_rd_data),
      .ts_pending     (ts_pending),
      .ts_overflow    (ts_overflow),
      .cfg_time_incr  (cfg_time_incr),
      .time_set_valid (time_set_valid),
      .time_set_value (time_set_value),
      .image          (time_image),
      .irq_ts_pending (irq_ts_pending),
      .irq_ts_overflow(irq_ts_overflow)
  );

  alk_csr_counters #(
      .NUM_PORTS(N)
  ) u_counters (
      .clk                (clk_core),
      .rst                (rst_core_local),
      .clear              (counter_clear),
      .verdict_valid      (verdict_valid),
      .verdict_data       (verdict_data),
      .rx_runt            (rx_runt),
      .rx_runt_error      (rx_runt_error),
      .ibuf_evt_drop      (ibuf_evt_drop),
      .ibuf_evt_class     (ibuf_evt_class),
      .ibuf_evt_pfc       (ibuf_evt_pfc),
      .ibuf_evt_pause     (ibuf_evt_pause),
      .obuf_evt_discard   (obuf_evt_discard),
      .obuf_evt_class     (obuf_evt_class),
      .commit_valid       (commit_valid),
      .commit_class       (commit_class),
      .commit_len         (commit_len),
      .tsel_evt_hold      (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .tsel_evt_forced    (tsel_evt_forced),
      .pst_valid          (pst_valid),
      .pst_data           (pst_data),
      .fdb_evt_learn      (fdb_evt_learn),
      .fdb_evt_learn_drop (fdb_evt_learn_drop),
      .fdb_evt_age        (fdb_evt_age),
      .rd_start           (cnt_rd_start),
      .rd_group           (cnt_rd_group),
      .rd_addr            (cnt_rd_addr),
      .rd_lane            (cnt_rd_lane),
      .rd_valid           (cnt_rd_valid),
      .rd_data            (cnt_rd_data),
      .clearing           (cnt_clearing)
  );

  alk_csr_sched #(
      .NUM_PORTS(N)
  ) u_sched (
      .clk               (clk_core),
      .rst               (rst_core_local),
      .wr_en             (wr_en),
      .wr_addr           (wr_addr),
      .wr_data           (wr_data),
      .wr_mask           (wr_mask),
      .rd_addr           (rd_addr),
      .rd_sample         (rd_sample),
      .wr_hit            (sched_wr_hit),
      .rd_hit            (sched_rd_hit),
      .rd_data           (sched_rdata),
      .change_error_flag (change_error_flag),
      .sched_now         (sched_now),
      .sched_epoch       (sched_epoch),
      .step_pending      (step_pending),
      .step_at           (step_at),
      .evt_step_refused  (evt_step_refused),
      .set_busy          (time_set_busy),
      .replica_locked    (replica_locked),
      .sch_pending       (sch_pending),
      .sch_change_time   (sch_change_time),
      .sch_oper_base     (sch_oper_base),
      .sch_oper_cycle    (sch_oper_cycle),
      .sch_oper_ext      (sch_oper_ext),
      .sch_oper_len      (sch_oper_len),
      .sch_oper_valid    (sch_oper_valid),
      .tsel_status       (tsel_status),
      .sch_commit_valid  (sch_commit_valid),
      .sch_commit_mask   (sch_commit_mask),
      .sch_commit_time   (sch_commit_time),
      .step_req          (step_req),
      .step_req_offset   (step_req_offset),
      .adm_base          (adm_base),
      .adm_cycle         (adm_cycle),
      .adm_ext           (adm_ext),
      .adm_len           (adm_len),
      .adm_ctrl          (adm_ctrl),
      .cfg_tsel          (cfg_tsel),
      .evt_commit_done   (evt_commit_done),
      .evt_commit_refused(evt_commit_refused),
      .evt_step_blocked  (evt_step_blocked),
      .set_refuse        (set_refuse),
      .replica_irq       (replica_irq)
  );

  alk_csr_tbl u_tbl (
      .clk             (clk_core),
      .rst             (rst_core_local),
      .start           (tbl_start),
      .start_table     (wr_set[`ALK_TBL_ID_W-1:0]),
      .start_op        (wr_set[`ALK_TBL_ID_W+:`ALK_TBL_OP_W]),
      .start_index     (tbl_index),
      .start_data      (tbl_data),
      .busy            (tbl_busy),
      .finish          (tbl_finish),
      .finish_status   (tbl_finish_status),
      .finish_index    (tbl_finish_index),
      .finish_rdata    (tbl_finish_rdata),
      .finish_load     (tbl_finish_load),
      .finish_timeout  (tbl_finish_timeout),
      .tbl_cmd_valid   (tbl_cmd_valid),
      .tbl_cmd_table   (tbl_cmd_table),
      .tbl_cmd_op      (tbl_cmd_op),
      .tbl_cmd_index   (tbl_cmd_index),
      .tbl_cmd_data    (tbl_cmd_data),
      .fdb_tbl_done    (fdb_tbl_done),
      .fdb_tbl_status  (fdb_tbl_status),
      .fdb_tbl_index   (fdb_tbl_index),
      .fdb_tbl_rdata   (fdb_tbl_rdata),
      .psfp_tbl_done   (psfp_tbl_done),
      .psfp_tbl_status (psfp_tbl_status),
      .psfp_tbl_index  (psfp_tbl_index),
      .psfp_tbl_rdata  (psfp_tbl_rdata),
      .sched_tbl_done  (sched_tbl_done),
      .sched_tbl_status(sched_tbl_status),
      .sched_tbl_index (sched_tbl_index),
      .sched_tbl_rdata (sched_tbl_rdata),
      .tsel_tbl_done   (tsel_tbl_done),
      .tsel_tbl_status (tsel_tbl_status),
      .tsel_tbl_index  (tsel_tbl_index),
      .tsel_tbl_rdata  (tsel_tbl_rdata)
  );

  alk_csr_cfg #(
      .NUM_PORTS(N)
  ) u_cfg (
      .clk            (clk_core),
      .rst            (rst_core_local),
      .mac_clk        (mac_clk),
      .port_rst_core  (port_rst_core_local),
      .port_rst_mac   (port_rst_mac_local),
      .wr_port        (wr_port),
      .wr_class       (wr_class),
      .wr_obuf_min    (wr_obuf_min),
      .wr_word        (wr_addr[8:2]),
      .wr_port_image  (wr_image[`ALK_CSR_IMG_PORT*32+:16*8*32]),
      .wr_class_image (wr_image[`ALK_CSR_IMG_CLASS*32+:40*32]),
      .port_image     (port_image),
      .class_image    (class_image),
      .mac_cfg        (mac_cfg),
      .cfg_default_vid(cfg_default_vid),
      .cfg_default_pcp(cfg_default_pcp),
      .cfg_max_len    (cfg_max_len),
      .cfg_pcp_map    (cfg_pcp_map),
      .cfg_cell_min   (cfg_cell_min),
      .cfg_cell_max   (cfg_cell_max),
      .cfg_cell_xoff  (cfg_cell_xoff),
      .cfg_cell_xon   (cfg_cell_xon),
      .cfg_desc_min   (cfg_desc_min),
      .cfg_desc_max   (cfg_desc_max),
      .cfg_desc_xoff  (cfg_desc_xoff),
      .cfg_desc_xon   (cfg_desc_xon),
      .cfg_obuf_min   (cfg_obuf_min)
  );

endmodule
