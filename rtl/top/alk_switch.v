`include "alk_defs.vh"

module alk_switch #(
    parameter NUM_PORTS = 16
) (
    input  wire                                clk_core,
    input  wire                                rst_core,
    input  wire [NUM_PORTS-1:0]                mac_clk,
    input  wire [NUM_PORTS-1:0]                mac_rst,

    // receive, one stream per port in its MAC domain
    input  wire [NUM_PORTS-1:0]                s_rx_tvalid,
    output wire [NUM_PORTS-1:0]                s_rx_tready,
    input  wire [NUM_PORTS*`ALK_DATA_W-1:0]    s_rx_tdata,
    input  wire [NUM_PORTS*`ALK_KEEP_W-1:0]    s_rx_tkeep,
    input  wire [NUM_PORTS-1:0]                s_rx_tlast,
    input  wire [NUM_PORTS*`ALK_RX_TUSER_W-1:0] s_rx_tuser,

    // transmit, express channel
    output wire [NUM_PORTS-1:0]                m_txe_tvalid,
    input  wire [NUM_PORTS-1:0]                m_txe_tready,
    output wire [NUM_PORTS*`ALK_DATA_W-1:0]    m_txe_tdata,
    output wire [NUM_PORTS*`ALK_KEEP_W-1:0]    m_txe_tkeep,
    output wire [NUM_PORTS-1:0]                m_txe_tlast,

    // transmit, preemptable channel
    output wire [NUM_PORTS-1:0]                m_txp_tvalid,
    input  wire [NUM_PORTS-1:0]                m_txp_tready,
    output wire [NUM_PORTS*`ALK_DATA_W-1:0]    m_txp_tdata,
    output wire [NUM_PORTS*`ALK_KEEP_W-1:0]    m_txp_tkeep,
    output wire [NUM_PORTS-1:0]                m_txp_tlast,

    output wire [NUM_PORTS-1:0]                tx_hold,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] pfc_req,

    // management
    input  wire                                s_axil_awvalid,
    output wire                                s_axil_awready,
    input  wire [15:0]                         s_axil_awaddr,
    input  wire [2:0]                          s_axil_awprot,
    input  wire                                s_axil_wvalid,
    output wire                                s_axil_wready,
    input  wire [31:0]                         s_axil_wdata,
    input  wire [3:0]                          s_axil_wstrb,
    output wire                                s_axil_bvalid,
    input  wire                                s_axil_bready,
    output wire [1:0]                          s_axil_bresp,
    input  wire                                s_axil_arvalid,
    output wire                                s_axil_arready,
    input  wire [15:0]                         s_axil_araddr,
    input  wire [2:0]                          s_axil_arprot,
    output wire                                s_axil_rvalid,
    input  wire                                s_axil_rready,
    output wire [31:0]                         s_axil_rdata,
    output wire [1:0]                          s_axil_rresp,

    output wire                                irq,
    output wire                                pps
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;
  localparam DW = `ALK_DATA_W;
  localparam KW = `ALK_KEEP_W;
  localparam TW = `ALK_TIME_W;

  // reset trees
  // Every reset passes this stage and one more in each unit, or in each port slice of a unit. The
  // outputs that carry transfers are held off from the reset input on, through the cycles in
  // which the reset is still on its way to the units, by a copy of the unit stage kept here.
  wire         rst_core_stage;
  wire         rst_core_shadow;
  wire         core_reset_busy;
  wire [N-1:0] port_rst_core;
  wire [N-1:0] port_rst_mac_in;
  wire [N-1:0] port_rst_mac;
  wire [N-1:0] port_rst_mac_shadow;
  wire [N-1:0] mac_reset_busy;

  alk_reset_stage u_core_reset_stage (
      .clk    (clk_core),
      .rst_in (rst_core),
      .rst_out(rst_core_stage)
  );

  alk_reset_stage u_core_reset_shadow (
      .clk    (clk_core),
      .rst_in (rst_core_stage),
      .rst_out(rst_core_shadow)
  );

  assign core_reset_busy = rst_core || rst_core_stage || rst_core_shadow;

  // outputs held off in reset
  wire [   N-1:0] tsel_tx_hold;
  wire [N*NC-1:0] tsel_pfc_req;
  wire            axil_awready;
  wire            axil_wready;
  wire            axil_bvalid;
  wire            axil_arready;
  wire            axil_rvalid;
  wire            csr_irq;
  wire            time_pps;

  assign s_axil_awready = axil_awready && !core_reset_busy;
  assign s_axil_wready  = axil_wready && !core_reset_busy;
  assign s_axil_bvalid  = axil_bvalid && !core_reset_busy;
  assign s_axil_arready = axil_arready && !core_reset_busy;
  assign s_axil_rvalid  = axil_rvalid && !core_reset_busy;
  assign irq            = csr_irq && !core_reset_busy;
  assign pps            = time_pps && !core_reset_busy;

  // init sweeps
  wire         fdb_init_done;
  wire         psfp_init_done;
  wire [N-1:0] ibuf_init_done;
  wire [N-1:0] obuf_init_done;
  wire         init_done;

  // time
  wire [`ALK_TIME_FULL_W-1:0] time_now;
  wire [N*TW-1:0]             mac_time;
  wire [N-1:0]                mac_time_valid;
  wire [`ALK_INCR_W-1:0]      cfg_time_incr;
  wire                        time_set_valid;
  wire [`ALK_TIME_FULL_W-1:0] time_set_value;
  wire                        ts_rd_req;
  wire [PW-1:0]               ts_rd_port;
  wire                        ts_rd_dir;
  wire                        ts_rd_valid;
  wire [`ALK_TBL_DATA_W-1:0]  ts_rd_data;
  wire [2*N-1:0]              ts_pending;
  wire [2*N-1:0]              ts_overflow;
  wire [`ALK_STIME_W-1:0]     sched_now;
  wire [`ALK_EPOCH_W-1:0]     sched_epoch;
  wire                        step_req;
  wire [`ALK_STIME_W-1:0]     step_req_offset;
  wire                        step_pending;
  wire [`ALK_STIME_W-1:0]     step_at;
  wire [`ALK_STIME_W-1:0]     step_offset;
  wire [`ALK_EPOCH_W-1:0]     step_epoch;
  wire                        step_apply;
  wire                        evt_step_applied;
  wire                        evt_step_refused;
  wire                        time_set_busy;
  wire [N-1:0]                replica_locked;
  wire [N*`ALK_STIME_W-1:0]   mac_sched_ns;
  wire [N*`ALK_EPOCH_W-1:0]   mac_epoch;
  wire [N-1:0]                mac_step_pending;
  wire [N*`ALK_STIME_W-1:0]   mac_step_at;

  // schedules: index s is the reservation table, the stream gates, then the gate list of each port
  wire [N+1:0]                calc_req_valid;
  wire [N+1:0]                calc_req_ready;
  wire [(N+2)*`ALK_STIME_W-1:0] calc_req_base;
  wire [(N+2)*`ALK_CYCLE_W-1:0] calc_req_cycle;
  wire [(N+2)*`ALK_STIME_W-1:0] calc_req_now;
  wire [N+1:0]                calc_resp_valid;
  wire                        calc_resp_future;
  wire [`ALK_STIME_W-1:0]     calc_resp_start;
  wire                        sch_commit_valid;
  wire [N+1:0]                sch_commit_mask;
  wire [`ALK_STIME_W-1:0]     sch_commit_time;
  wire [N+1:0]                sch_pending;
  wire [(N+2)*`ALK_STIME_W-1:0] sch_change_time;
  wire [(N+2)*`ALK_STIME_W-1:0] sch_oper_base;
  wire [(N+2)*`ALK_CYCLE_W-1:0] sch_oper_cycle;
  wire [(N+2)*`ALK_CYCLE_W-1:0] sch_oper_ext;
  wire [(N+2)*`ALK_LEN_W-1:0] sch_oper_len;
  wire [N+1:0]                sch_oper_valid;
  wire [N+1:0]                evt_change_error;
  /* verilator lint_off UNUSEDSIGNAL */
  // block 1 carries no admin words, every stream gate keeps its own in the policer's table
  wire [(N+2)*`ALK_STIME_W-1:0] adm_base;
  wire [(N+2)*`ALK_CYCLE_W-1:0] adm_cycle;
  wire [(N+2)*`ALK_CYCLE_W-1:0] adm_ext;
  wire [(N+2)*`ALK_LEN_W-1:0] adm_len;
  wire [(N+2)*`ALK_SCH_ADMCTRL_W-1:0] adm_ctrl;
  /* verilator lint_on UNUSEDSIGNAL */

  // ingress
  wire [N-1:0]                  beat_valid;
  wire [N*DW-1:0]               beat_data;
  wire [N*KW-1:0]               beat_keep;
  wire [N-1:0]                  beat_last;
  wire [N-1:0]                  beat_error;
  wire [N-1:0]                  hdr_valid;
  wire [N-1:0]                  hdr_ready;
  wire [N*`ALK_HDR_W-1:0]       hdr_data;
  wire [N-1:0]                  tail_valid;
  wire [N-1:0]                  tail_ready;
  wire [N*`ALK_TAIL_W-1:0]      tail_data;
  wire [N-1:0]                  rxts_valid;
  wire [N*`ALK_TSREC_W-1:0]     rxts_data;
  wire                          res_valid;
  wire [`ALK_RES_W-1:0]         res_data;
  wire                          learn_valid;
  wire                          learn_ready;
  wire [`ALK_LEARN_W-1:0]       learn_data;
  wire [N-1:0]                  verdict_valid;
  wire [N*`ALK_VER_W-1:0]       verdict_data;
  wire                          fdb_evt_learn;
  wire                          fdb_evt_learn_drop;
  wire                          fdb_evt_age;
  wire [N-1:0]                  rx_runt;
  wire [N-1:0]                  rx_runt_error;
  wire                          pst_valid;
  wire [`ALK_PST_W-1:0]         pst_data;
  wire                          psfp_evt_blocked;

  // fabric
  wire [`ALK_SLOT_W-1:0]        slot_phase;
  wire [N*N*NC-1:0]             elig;
  wire [N*N*NC-1:0]             head_last;
  wire [N*N*NC-1:0]             elig_after;
  wire [N*N*NC-1:0]             head_first;
  wire [N*NC-1:0]               obuf_ready;
  wire [N-1:0]                  grant_valid;
  wire [N*PW-1:0]               grant_out;
  wire [N*CW-1:0]               grant_class;
  wire [N-1:0]                  xbar_sel_valid;
  wire [N*PW-1:0]               xbar_sel_in;
  wire [N-1:0]                  icell_valid;
  wire [N-1:0]                  icell_first;
  wire [N*DW-1:0]               icell_data;
  wire [N*`ALK_CH_W-1:0]        icell_hdr;
  wire [N-1:0]                  ocell_valid;
  wire [N-1:0]                  ocell_first;
  wire [N*DW-1:0]               ocell_data;
  wire [N*`ALK_CH_W-1:0]        ocell_hdr;
  wire [N-1:0]                  ibuf_evt_drop;
  wire [N*CW-1:0]               ibuf_evt_class;
  wire [N-1:0]                  ibuf_evt_pfc;
  wire [N-1:0]                  ibuf_evt_pause;

  // egress
  wire [N-1:0]                  fetch_valid;
  wire [N-1:0]                  fetch_ready;
  wire [N*CW-1:0]               fetch_class;
  wire [N-1:0]                  fetch_channel;
  wire [N-1:0]                  commit_valid;
  wire [N*CW-1:0]               commit_class;
  wire [N-1:0]                  etx_valid;
  wire [2*N-1:0]                etx_ready;
  wire [N-1:0]                  etx_channel;
  wire [N*DW-1:0]               etx_data;
  wire [N*KW-1:0]               etx_keep;
  wire [N-1:0]                  etx_last;
  wire [N*`ALK_TXU_W-1:0]       etx_user;
  wire [N*NC-1:0]               head_valid;
  wire [N*NC*`ALK_LEN_W-1:0]    head_len;
  wire [N*4-1:0]                head_count;
  wire [2*N-1:0]                launch;
  wire [2*N-1:0]                chan_head_ready;
  wire [2*N-1:0]                chan_frame_done;
  wire [2*N-1:0]                chan_busy;
  wire [2*N-1:0]                chan_first_waiting;
  wire [N*NC-1:0]               pause_req;
  wire [N-1:0]                  txts_valid;
  wire [N*`ALK_TSREC_W-1:0]     txts_data;
  wire [N-1:0]                  obuf_evt_discard;
  wire [N*CW-1:0]               obuf_evt_class;
  wire [N-1:0]                  commit_channel;
  wire [N*`ALK_LEN_W-1:0]       commit_len;
  wire [N-1:0]                  flush_valid;
  wire [N-1:0]                  flush_channel;
  wire [N*2-1:0]                flush_count;
  wire [N*2*`ALK_LEN_W-1:0]     launch_len;
  wire [N*2-1:0]                flush;
  wire [N*4-1:0]                flush_frames;
  wire [N-1:0]                  tsel_evt_hold;
  wire [N*CW-1:0]               tsel_evt_hold_class;
  wire [N-1:0]                  tsel_evt_forced;
  wire [N*`ALK_TSEL_CFG_WORDS*32-1:0] cfg_tsel;
  wire [N*32-1:0]               tsel_status;
  wire [N-1:0]                  tsel_tbl_done_port;
  wire [N*`ALK_TBL_ST_W-1:0]    tsel_tbl_status_port;
  wire [N*`ALK_TBL_INDEX_W-1:0] tsel_tbl_index_port;
  wire [N*`ALK_TBL_DATA_W-1:0]  tsel_tbl_rdata_port;
  reg                           tsel_tbl_done;
  reg  [`ALK_TBL_ST_W-1:0]      tsel_tbl_status;
  reg  [`ALK_TBL_INDEX_W-1:0]   tsel_tbl_index;
  reg  [`ALK_TBL_DATA_W-1:0]    tsel_tbl_rdata;
  wire [N*`ALK_MACCFG_W-1:0]    mac_cfg;

  // configuration
  wire [N*12-1:0]               cfg_default_vid;
  wire [N*3-1:0]                cfg_default_pcp;
  wire [N*`ALK_LEN_W-1:0]       cfg_max_len;
  wire [N*NC*CW-1:0]            cfg_pcp_map;
  wire                          cfg_age_enable;
  wire [31:0]                   cfg_age_period;
  wire [`ALK_MAX_PORTS-1:0]     cfg_mgmt_mask;
  wire [NC-1:0]                 cfg_lossless_mask;
  wire                          cfg_pause_mode;
  wire [NC*11-1:0]              cfg_cell_min;
  wire [NC*11-1:0]              cfg_cell_max;
  wire [NC*11-1:0]              cfg_cell_xoff;
  wire [NC*11-1:0]              cfg_cell_xon;
  wire [NC*12-1:0]              cfg_desc_min;
  wire [NC*12-1:0]              cfg_desc_max;
  wire [NC*12-1:0]              cfg_desc_xoff;
  wire [NC*12-1:0]              cfg_desc_xon;
  wire [10:0]                   cfg_de_limit;
  wire [3:0]                    cfg_voq_alpha;
  wire [NC*10-1:0]              cfg_obuf_min;

  // table access
  wire                          tbl_cmd_valid;
  wire [`ALK_TBL_ID_W-1:0]      tbl_cmd_table;
  wire [`ALK_TBL_OP_W-1:0]      tbl_cmd_op;
  wire [`ALK_TBL_INDEX_W-1:0]   tbl_cmd_index;
  wire [`ALK_TBL_DATA_W-1:0]    tbl_cmd_data;
  wire                          fdb_tbl_done;
  wire [`ALK_TBL_ST_W-1:0]      fdb_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0]   fdb_tbl_index;
  wire [`ALK_TBL_DATA_W-1:0]    fdb_tbl_rdata;
  wire                          psfp_tbl_done;
  wire [`ALK_TBL_ST_W-1:0]      psfp_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0]   psfp_tbl_index;
  wire [`ALK_TBL_DATA_W-1:0]    psfp_tbl_rdata;
  wire                          sched_tbl_done;
  wire [`ALK_TBL_ST_W-1:0]      sched_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0]   sched_tbl_index;
  wire [`ALK_TBL_DATA_W-1:0]    sched_tbl_rdata;

  assign init_done = fdb_init_done & psfp_init_done & (&ibuf_init_done) & (&obuf_init_done);

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_port

      alk_port_reset u_port_reset (
          .clk_core     (clk_core),
          .rst_core     (rst_core_stage),
          .mac_clk      (mac_clk[p]),
          .mac_rst      (mac_rst[p]),
          .port_rst_core(port_rst_core[p]),
          .port_rst_mac (port_rst_mac_in[p])
      );

      alk_reset_stage u_mac_reset_stage (
          .clk    (mac_clk[p]),
          .rst_in (port_rst_mac_in[p]),
          .rst_out(port_rst_mac[p])
      );

      alk_reset_stage u_mac_reset_shadow (
          .clk    (mac_clk[p]),
          .rst_in (port_rst_mac[p]),
          .rst_out(port_rst_mac_shadow[p])
      );

      assign mac_reset_busy[p] = port_rst_mac_in[p] || port_rst_mac[p] || port_rst_mac_shadow[p];
      assign tx_hold[p] = tsel_tx_hold[p] && !mac_reset_busy[p];
      // the pause request reads all ones from the reset input on, so a port reset never lets the
      // partner resume
      assign pfc_req[p*NC+:NC] = tsel_pfc_req[p*NC+:NC] | {NC{mac_reset_busy[p]}};

      alk_port_rx u_port_rx (
          .clk_core       (clk_core),
          .rst_core       (rst_core_stage),
          .port_rst_core  (port_rst_core[p]),
          .mac_clk        (mac_clk[p]),
          .port_rst_mac   (port_rst_mac[p]),
          .mac_reset_busy (mac_reset_busy[p]),
          .mac_time       (mac_time[p*TW+:TW]),
          .mac_time_valid (mac_time_valid[p]),
          .mac_sched_ns   (mac_sched_ns[p*`ALK_STIME_W+:`ALK_STIME_W]),
          .mac_epoch      (mac_epoch[p*`ALK_EPOCH_W+:`ALK_EPOCH_W]),
          .core_ready     (init_done),
          .s_rx_tvalid    (s_rx_tvalid[p]),
          .s_rx_tready    (s_rx_tready[p]),
          .s_rx_tdata     (s_rx_tdata[p*DW+:DW]),
          .s_rx_tkeep     (s_rx_tkeep[p*KW+:KW]),
          .s_rx_tlast     (s_rx_tlast[p]),
          .s_rx_tuser     (s_rx_tuser[p*`ALK_RX_TUSER_W+:`ALK_RX_TUSER_W]),
          .cfg_default_vid(cfg_default_vid[p*12+:12]),
          .cfg_default_pcp(cfg_default_pcp[p*3+:3]),
          .cfg_max_len    (cfg_max_len[p*`ALK_LEN_W+:`ALK_LEN_W]),
          .m_beat_valid   (beat_valid[p]),
          .m_beat_data    (beat_data[p*DW+:DW]),
          .m_beat_keep    (beat_keep[p*KW+:KW]),
          .m_beat_last    (beat_last[p]),
          .m_beat_error   (beat_error[p]),
          .m_hdr_valid    (hdr_valid[p]),
          .m_hdr_ready    (hdr_ready[p]),
          .m_hdr_data     (hdr_data[p*`ALK_HDR_W+:`ALK_HDR_W]),
          .m_tail_valid   (tail_valid[p]),
          .m_tail_ready   (tail_ready[p]),
          .m_tail_data    (tail_data[p*`ALK_TAIL_W+:`ALK_TAIL_W]),
          .m_rxts_valid   (rxts_valid[p]),
          .m_rxts_data    (rxts_data[p*`ALK_TSREC_W+:`ALK_TSREC_W]),
          .evt_runt       (rx_runt[p]),
          .evt_runt_error (rx_runt_error[p])
      );

      alk_ibuf #(
          .NUM_PORTS(N),
          .PORT_ID  (p)
      ) u_ibuf (
          .clk              (clk_core),
          .rst              (rst_core_stage),
          .mac_clk          (mac_clk[p]),
          .port_rst_mac     (port_rst_mac[p]),
          .slot_phase       (slot_phase),
          .s_beat_valid     (beat_valid[p]),
          .s_beat_data      (beat_data[p*DW+:DW]),
          .s_beat_keep      (beat_keep[p*KW+:KW]),
          .s_beat_last      (beat_last[p]),
          .s_beat_error     (beat_error[p]),
          .s_verdict_valid  (verdict_valid[p]),
          .s_verdict_data   (verdict_data[p*`ALK_VER_W+:`ALK_VER_W]),
          .obuf_ready       (obuf_ready),
          .elig             (elig[p*N*NC+:N*NC]),
          .head_last        (head_last[p*N*NC+:N*NC]),
          .elig_after       (elig_after[p*N*NC+:N*NC]),
          .head_first       (head_first[p*N*NC+:N*NC]),
          .grant_valid      (grant_valid[p]),
          .grant_out        (grant_out[p*PW+:PW]),
          .grant_class      (grant_class[p*CW+:CW]),
          .m_cell_valid     (icell_valid[p]),
          .m_cell_first     (icell_first[p]),
          .m_cell_data      (icell_data[p*DW+:DW]),
          .m_cell_hdr       (icell_hdr[p*`ALK_CH_W+:`ALK_CH_W]),
          .pause_req        (pause_req[p*NC+:NC]),
          .cfg_lossless_mask(cfg_lossless_mask),
          .cfg_pause_mode   (cfg_pause_mode),
          .cfg_cell_min     (cfg_cell_min),
          .cfg_cell_max     (cfg_cell_max),
          .cfg_cell_xoff    (cfg_cell_xoff),
          .cfg_cell_xon     (cfg_cell_xon),
          .cfg_desc_min     (cfg_desc_min),
          .cfg_desc_max     (cfg_desc_max),
          .cfg_desc_xoff    (cfg_desc_xoff),
          .cfg_desc_xon     (cfg_desc_xon),
          .cfg_de_limit     (cfg_de_limit),
          .cfg_voq_alpha    (cfg_voq_alpha),
          .evt_drop         (ibuf_evt_drop[p]),
          .evt_drop_class   (ibuf_evt_class[p*CW+:CW]),
          .evt_pfc          (ibuf_evt_pfc[p]),
          .evt_pause        (ibuf_evt_pause[p]),
          .init_done        (ibuf_init_done[p])
      );

      alk_obuf #(
          .NUM_PORTS(N)
      ) u_obuf (
          .clk           (clk_core),
          .rst           (rst_core_stage),
          .port_rst      (port_rst_core[p]),
          .slot_phase    (slot_phase),
          .s_cell_valid  (ocell_valid[p]),
          .s_cell_first  (ocell_first[p]),
          .s_cell_data   (ocell_data[p*DW+:DW]),
          .s_cell_hdr    (ocell_hdr[p*`ALK_CH_W+:`ALK_CH_W]),
          .ready         (obuf_ready[p*NC+:NC]),
          .s_fetch_valid (fetch_valid[p]),
          .s_fetch_ready (fetch_ready[p]),
          .s_fetch_class (fetch_class[p*CW+:CW]),
          .s_fetch_channel(fetch_channel[p]),
          .s_commit_valid(commit_valid[p]),
          .s_commit_class(commit_class[p*CW+:CW]),
          .s_commit_channel(commit_channel[p]),
          .s_flush_valid (flush_valid[p]),
          .s_flush_channel(flush_channel[p]),
          .s_flush_frames(flush_count[p*2+:2]),
          .m_tx_valid    (etx_valid[p]),
          .m_tx_ready    (etx_ready[p*2+:2]),
          .m_tx_channel  (etx_channel[p]),
          .m_tx_data     (etx_data[p*DW+:DW]),
          .m_tx_keep     (etx_keep[p*KW+:KW]),
          .m_tx_last     (etx_last[p]),
          .m_tx_user     (etx_user[p*`ALK_TXU_W+:`ALK_TXU_W]),
          .head_valid    (head_valid[p*NC+:NC]),
          .head_len      (head_len[p*NC*`ALK_LEN_W+:NC*`ALK_LEN_W]),
          .head_count    (head_count[p*4+:4]),
          .cfg_class_min (cfg_obuf_min),
          .evt_discard   (obuf_evt_discard[p]),
          .evt_discard_class(obuf_evt_class[p*CW+:CW]),
          .init_done     (obuf_init_done[p])
      );

      alk_tsel #(
          .PORT_ID(p)
      ) u_tsel (
          .clk_core           (clk_core),
          .rst_core           (rst_core_stage),
          .port_rst_core      (port_rst_core[p]),
          .sched_now          (sched_now),
          .sched_epoch        (sched_epoch),
          .step_pending       (step_pending),
          .step_at            (step_at),
          .step_offset        (step_offset),
          .step_epoch         (step_epoch),
          .step_apply         (step_apply),
          .commit_valid       (sch_commit_valid && sch_commit_mask[`ALK_SCH_GCL0+p]),
          .commit_time        (sch_commit_time),
          .adm_base           (adm_base[(`ALK_SCH_GCL0+p)*`ALK_STIME_W+:`ALK_STIME_W]),
          .adm_cycle          (adm_cycle[(`ALK_SCH_GCL0+p)*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
          .adm_ext            (adm_ext[(`ALK_SCH_GCL0+p)*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
          .adm_len            (adm_len[(`ALK_SCH_GCL0+p)*`ALK_LEN_W+:`ALK_LEN_W]),
          .adm_ctrl           (adm_ctrl[(`ALK_SCH_GCL0+p)*`ALK_SCH_ADMCTRL_W+:`ALK_SCH_ADMCTRL_W]),
          .calc_req_valid     (calc_req_valid[`ALK_SCH_GCL0+p]),
          .calc_req_ready     (calc_req_ready[`ALK_SCH_GCL0+p]),
          .calc_req_base      (calc_req_base[(`ALK_SCH_GCL0+p)*`ALK_STIME_W+:`ALK_STIME_W]),
          .calc_req_cycle     (calc_req_cycle[(`ALK_SCH_GCL0+p)*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
          .calc_req_now       (calc_req_now[(`ALK_SCH_GCL0+p)*`ALK_STIME_W+:`ALK_STIME_W]),
          .calc_resp_valid    (calc_resp_valid[`ALK_SCH_GCL0+p]),
          .calc_resp_future   (calc_resp_future),
          .calc_resp_start    (calc_resp_start),
          .tbl_cmd_valid      (tbl_cmd_valid),
          .tbl_cmd_table      (tbl_cmd_table),
          .tbl_cmd_op         (tbl_cmd_op),
          .tbl_cmd_index      (tbl_cmd_index),
          .tbl_cmd_data       (tbl_cmd_data),
          .tbl_done           (tsel_tbl_done_port[p]),
          .tbl_status         (tsel_tbl_status_port[p*`ALK_TBL_ST_W+:`ALK_TBL_ST_W]),
          .tbl_index          (tsel_tbl_index_port[p*`ALK_TBL_INDEX_W+:`ALK_TBL_INDEX_W]),
          .tbl_rdata          (tsel_tbl_rdata_port[p*`ALK_TBL_DATA_W+:`ALK_TBL_DATA_W]),
          .sch_pending        (sch_pending[`ALK_SCH_GCL0+p]),
          .sch_change_time    (sch_change_time[(`ALK_SCH_GCL0+p)*`ALK_STIME_W+:`ALK_STIME_W]),
          .sch_oper_base      (sch_oper_base[(`ALK_SCH_GCL0+p)*`ALK_STIME_W+:`ALK_STIME_W]),
          .sch_oper_cycle     (sch_oper_cycle[(`ALK_SCH_GCL0+p)*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
          .sch_oper_ext       (sch_oper_ext[(`ALK_SCH_GCL0+p)*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
          .sch_oper_len       (sch_oper_len[(`ALK_SCH_GCL0+p)*`ALK_LEN_W+:`ALK_LEN_W]),
          .sch_oper_valid     (sch_oper_valid[`ALK_SCH_GCL0+p]),
          .evt_change_error   (evt_change_error[`ALK_SCH_GCL0+p]),
          .head_valid         (head_valid[p*NC+:NC]),
          .head_len           (head_len[p*NC*`ALK_LEN_W+:NC*`ALK_LEN_W]),
          .head_count         (head_count[p*4+:4]),
          .m_fetch_valid      (fetch_valid[p]),
          .m_fetch_ready      (fetch_ready[p]),
          .m_fetch_class      (fetch_class[p*CW+:CW]),
          .m_fetch_channel    (fetch_channel[p]),
          .cfg_tsel           (cfg_tsel[p*`ALK_TSEL_CFG_WORDS*32+:`ALK_TSEL_CFG_WORDS*32]),
          .tsel_status        (tsel_status[p*32+:32]),
          .tsel_evt_hold      (tsel_evt_hold[p]),
          .tsel_evt_hold_class(tsel_evt_hold_class[p*CW+:CW]),
          .tsel_evt_forced    (tsel_evt_forced[p]),
          .mac_clk            (mac_clk[p]),
          .port_rst_mac       (port_rst_mac[p]),
          .mac_sched_ns       (mac_sched_ns[p*`ALK_STIME_W+:`ALK_STIME_W]),
          .mac_epoch          (mac_epoch[p*`ALK_EPOCH_W+:`ALK_EPOCH_W]),
          .mac_step_pending   (mac_step_pending[p]),
          .mac_step_at        (mac_step_at[p*`ALK_STIME_W+:`ALK_STIME_W]),
          .mac_time_valid     (mac_time_valid[p]),
          .mac_cfg            (mac_cfg[p*`ALK_MACCFG_W+:`ALK_MACCFG_W]),
          .mac_pause_req      (pause_req[p*NC+:NC]),
          .pfc_req            (tsel_pfc_req[p*NC+:NC]),
          .launch             (launch[p*2+:2]),
          .launch_len         (launch_len[p*2*`ALK_LEN_W+:2*`ALK_LEN_W]),
          .flush              (flush[p*2+:2]),
          .flush_frames       (flush_frames[p*4+:4]),
          .chan_head_ready    (chan_head_ready[p*2+:2]),
          .chan_frame_done    (chan_frame_done[p*2+:2]),
          .chan_busy          (chan_busy[p*2+:2]),
          .chan_first_waiting (chan_first_waiting[p*2+:2]),
          .tx_hold            (tsel_tx_hold[p])
      );

      alk_port_tx u_port_tx (
          .clk_core       (clk_core),
          .port_rst_core  (port_rst_core[p]),
          .mac_clk        (mac_clk[p]),
          .port_rst_mac   (port_rst_mac[p]),
          .mac_reset_busy (mac_reset_busy[p]),
          .mac_time       (mac_time[p*TW+:TW]),
          .s_tx_valid     (etx_valid[p]),
          .s_tx_ready     (etx_ready[p*2+:2]),
          .s_tx_channel   (etx_channel[p]),
          .s_tx_data      (etx_data[p*DW+:DW]),
          .s_tx_keep      (etx_keep[p*KW+:KW]),
          .s_tx_last      (etx_last[p]),
          .s_tx_user      (etx_user[p*`ALK_TXU_W+:`ALK_TXU_W]),
          .m_commit_valid (commit_valid[p]),
          .m_commit_class (commit_class[p*CW+:CW]),
          .m_commit_channel(commit_channel[p]),
          .m_commit_len   (commit_len[p*`ALK_LEN_W+:`ALK_LEN_W]),
          .m_flush_valid  (flush_valid[p]),
          .m_flush_channel(flush_channel[p]),
          .m_flush_frames (flush_count[p*2+:2]),
          .launch         (launch[p*2+:2]),
          .launch_len     (launch_len[p*2*`ALK_LEN_W+:2*`ALK_LEN_W]),
          .flush          (flush[p*2+:2]),
          .flush_frames   (flush_frames[p*4+:4]),
          .chan_head_ready(chan_head_ready[p*2+:2]),
          .chan_frame_done(chan_frame_done[p*2+:2]),
          .chan_busy      (chan_busy[p*2+:2]),
          .chan_first_waiting(chan_first_waiting[p*2+:2]),
          .m_txe_tvalid   (m_txe_tvalid[p]),
          .m_txe_tready   (m_txe_tready[p]),
          .m_txe_tdata    (m_txe_tdata[p*DW+:DW]),
          .m_txe_tkeep    (m_txe_tkeep[p*KW+:KW]),
          .m_txe_tlast    (m_txe_tlast[p]),
          .m_txp_tvalid   (m_txp_tvalid[p]),
          .m_txp_tready   (m_txp_tready[p]),
          .m_txp_tdata    (m_txp_tdata[p*DW+:DW]),
          .m_txp_tkeep    (m_txp_tkeep[p*KW+:KW]),
          .m_txp_tlast    (m_txp_tlast[p]),
          .m_txts_valid   (txts_valid[p]),
          .m_txts_data    (txts_data[p*`ALK_TSREC_W+:`ALK_TSREC_W])
      );
    end
  endgenerate

  // table 7 answers: only the addressed port answers, and idle answers are zero
  integer t;

  always @(*) begin
    tsel_tbl_done   = 1'b0;
    tsel_tbl_status = {`ALK_TBL_ST_W{1'b0}};
    tsel_tbl_index  = {`ALK_TBL_INDEX_W{1'b0}};
    tsel_tbl_rdata  = {`ALK_TBL_DATA_W{1'b0}};
    for (t = 0; t < N; t = t + 1) begin
      tsel_tbl_done   = tsel_tbl_done | tsel_tbl_done_port[t];
      tsel_tbl_status = tsel_tbl_status | tsel_tbl_status_port[t*`ALK_TBL_ST_W+:`ALK_TBL_ST_W];
      tsel_tbl_index  = tsel_tbl_index | tsel_tbl_index_port[t*`ALK_TBL_INDEX_W+:`ALK_TBL_INDEX_W];
      tsel_tbl_rdata  = tsel_tbl_rdata | tsel_tbl_rdata_port[t*`ALK_TBL_DATA_W+:`ALK_TBL_DATA_W];
    end
  end

  alk_fdb #(
      .NUM_PORTS(N)
  ) u_fdb (
      .clk           (clk_core),
      .rst           (rst_core_stage),
      .s_hdr_valid   (hdr_valid),
      .s_hdr_ready   (hdr_ready),
      .s_hdr_data    (hdr_data),
      .m_res_valid   (res_valid),
      .m_res_data    (res_data),
      .s_learn_valid (learn_valid),
      .s_learn_ready (learn_ready),
      .s_learn_data  (learn_data),
      .cfg_age_enable(cfg_age_enable),
      .cfg_age_period(cfg_age_period),
      .cfg_mgmt_mask (cfg_mgmt_mask),
      .tbl_cmd_valid (tbl_cmd_valid),
      .tbl_cmd_table (tbl_cmd_table),
      .tbl_cmd_op    (tbl_cmd_op),
      .tbl_cmd_index (tbl_cmd_index),
      .tbl_cmd_data  (tbl_cmd_data),
      .tbl_done      (fdb_tbl_done),
      .tbl_status    (fdb_tbl_status),
      .tbl_index     (fdb_tbl_index),
      .tbl_rdata     (fdb_tbl_rdata),
      .evt_learn     (fdb_evt_learn),
      .evt_learn_drop(fdb_evt_learn_drop),
      .evt_age       (fdb_evt_age),
      .init_done     (fdb_init_done)
  );

  alk_psfp #(
      .NUM_PORTS(N)
  ) u_psfp (
      .clk            (clk_core),
      .rst            (rst_core_stage),
      .s_res_valid    (res_valid),
      .s_res_data     (res_data),
      .s_tail_valid   (tail_valid),
      .s_tail_ready   (tail_ready),
      .s_tail_data    (tail_data),
      .m_verdict_valid(verdict_valid),
      .m_verdict_data (verdict_data),
      .m_learn_valid  (learn_valid),
      .m_learn_ready  (learn_ready),
      .m_learn_data   (learn_data),
      .cfg_pcp_map    (cfg_pcp_map),
      .tbl_cmd_valid  (tbl_cmd_valid),
      .tbl_cmd_table  (tbl_cmd_table),
      .tbl_cmd_op     (tbl_cmd_op),
      .tbl_cmd_index  (tbl_cmd_index),
      .tbl_cmd_data   (tbl_cmd_data),
      .tbl_done       (psfp_tbl_done),
      .tbl_status     (psfp_tbl_status),
      .tbl_index      (psfp_tbl_index),
      .tbl_rdata      (psfp_tbl_rdata),
      .init_done      (psfp_init_done),
      .sched_now       (sched_now),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_apply      (step_apply),
      .step_offset     (step_offset),
      .sched_epoch     (sched_epoch),
      .step_epoch      (step_epoch),
      .commit_valid    (sch_commit_valid),
      .commit_mask     (sch_commit_mask),
      .commit_time     (sch_commit_time),
      .calc_req_valid  (calc_req_valid[`ALK_SCH_SGATE]),
      .calc_req_ready  (calc_req_ready[`ALK_SCH_SGATE]),
      .calc_req_base   (calc_req_base[`ALK_SCH_SGATE*`ALK_STIME_W+:`ALK_STIME_W]),
      .calc_req_cycle  (calc_req_cycle[`ALK_SCH_SGATE*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .calc_req_now    (calc_req_now[`ALK_SCH_SGATE*`ALK_STIME_W+:`ALK_STIME_W]),
      .calc_resp_valid (calc_resp_valid[`ALK_SCH_SGATE]),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .sch_pending     (sch_pending[`ALK_SCH_SGATE]),
      .evt_change_error(evt_change_error[`ALK_SCH_SGATE]),
      .pst_valid       (pst_valid),
      .pst_data        (pst_data),
      .psfp_evt_blocked(psfp_evt_blocked)
  );

  // the stream gates report their values per gate through their table
  assign sch_change_time[`ALK_SCH_SGATE*`ALK_STIME_W+:`ALK_STIME_W] = {`ALK_STIME_W{1'b0}};
  assign sch_oper_base[`ALK_SCH_SGATE*`ALK_STIME_W+:`ALK_STIME_W]   = {`ALK_STIME_W{1'b0}};
  assign sch_oper_cycle[`ALK_SCH_SGATE*`ALK_CYCLE_W+:`ALK_CYCLE_W]  = {`ALK_CYCLE_W{1'b0}};
  assign sch_oper_ext[`ALK_SCH_SGATE*`ALK_CYCLE_W+:`ALK_CYCLE_W]    = {`ALK_CYCLE_W{1'b0}};
  assign sch_oper_len[`ALK_SCH_SGATE*`ALK_LEN_W+:`ALK_LEN_W]        = {`ALK_LEN_W{1'b0}};
  assign sch_oper_valid[`ALK_SCH_SGATE]                              = 1'b0;

  alk_sched #(
      .NUM_PORTS(N)
  ) u_sched (
      .clk           (clk_core),
      .rst           (rst_core_stage),
      .slot_phase    (slot_phase),
      .elig          (elig),
      .head_last     (head_last),
      .elig_after    (elig_after),
      .head_first    (head_first),
      .grant_valid   (grant_valid),
      .grant_out     (grant_out),
      .grant_class   (grant_class),
      .xbar_sel_valid(xbar_sel_valid),
      .xbar_sel_in   (xbar_sel_in),
      .tbl_cmd_valid   (tbl_cmd_valid),
      .tbl_cmd_table   (tbl_cmd_table),
      .tbl_cmd_op      (tbl_cmd_op),
      .tbl_cmd_index   (tbl_cmd_index),
      .tbl_cmd_data    (tbl_cmd_data),
      .tbl_done        (sched_tbl_done),
      .tbl_status      (sched_tbl_status),
      .tbl_index       (sched_tbl_index),
      .tbl_rdata       (sched_tbl_rdata),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .commit_valid    (sch_commit_valid),
      .commit_mask     (sch_commit_mask),
      .commit_time     (sch_commit_time),
      .adm_base        (adm_base[`ALK_SCH_RESV*`ALK_STIME_W+:`ALK_STIME_W]),
      .adm_cycle       (adm_cycle[`ALK_SCH_RESV*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .adm_ext         (adm_ext[`ALK_SCH_RESV*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .adm_len         (adm_len[`ALK_SCH_RESV*`ALK_LEN_W+:`ALK_LEN_W]),
      .adm_ctrl        (adm_ctrl[`ALK_SCH_RESV*`ALK_SCH_ADMCTRL_W+:`ALK_SCH_ADMCTRL_W]),
      .calc_req_valid  (calc_req_valid[`ALK_SCH_RESV]),
      .calc_req_ready  (calc_req_ready[`ALK_SCH_RESV]),
      .calc_req_base   (calc_req_base[`ALK_SCH_RESV*`ALK_STIME_W+:`ALK_STIME_W]),
      .calc_req_cycle  (calc_req_cycle[`ALK_SCH_RESV*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .calc_req_now    (calc_req_now[`ALK_SCH_RESV*`ALK_STIME_W+:`ALK_STIME_W]),
      .calc_resp_valid (calc_resp_valid[`ALK_SCH_RESV]),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .sch_pending     (sch_pending[`ALK_SCH_RESV]),
      .sch_change_time (sch_change_time[`ALK_SCH_RESV*`ALK_STIME_W+:`ALK_STIME_W]),
      .sch_oper_base   (sch_oper_base[`ALK_SCH_RESV*`ALK_STIME_W+:`ALK_STIME_W]),
      .sch_oper_cycle  (sch_oper_cycle[`ALK_SCH_RESV*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .sch_oper_ext    (sch_oper_ext[`ALK_SCH_RESV*`ALK_CYCLE_W+:`ALK_CYCLE_W]),
      .sch_oper_len    (sch_oper_len[`ALK_SCH_RESV*`ALK_LEN_W+:`ALK_LEN_W]),
      .sch_oper_valid  (sch_oper_valid[`ALK_SCH_RESV]),
      .evt_change_error(evt_change_error[`ALK_SCH_RESV])
  );

  alk_xbar #(
      .NUM_PORTS(N)
  ) u_xbar (
      .clk         (clk_core),
      .rst         (rst_core_stage),
      .s_cell_valid(icell_valid),
      .s_cell_first(icell_first),
      .s_cell_data (icell_data),
      .s_cell_hdr  (icell_hdr),
      .sel_valid   (xbar_sel_valid),
      .sel_in      (xbar_sel_in),
      .m_cell_valid(ocell_valid),
      .m_cell_first(ocell_first),
      .m_cell_data (ocell_data),
      .m_cell_hdr  (ocell_hdr)
  );

  alk_time #(
      .NUM_PORTS(N)
  ) u_time (
      .clk_core      (clk_core),
      .rst_core      (rst_core_stage),
      .mac_clk       (mac_clk),
      .port_rst_mac  (port_rst_mac),
      .port_rst_core (port_rst_core),
      .cfg_incr      (cfg_time_incr),
      .set_valid     (time_set_valid),
      .set_value     (time_set_value),
      .time_now      (time_now),
      .step_req        (step_req),
      .step_req_offset (step_req_offset),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .step_apply      (step_apply),
      .evt_step_applied(evt_step_applied),
      .evt_step_refused(evt_step_refused),
      .set_busy        (time_set_busy),
      .replica_locked  (replica_locked),
      .mac_sched_ns    (mac_sched_ns),
      .mac_epoch       (mac_epoch),
      .mac_step_pending(mac_step_pending),
      .mac_step_at     (mac_step_at),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .mac_time      (mac_time),
      .mac_time_valid(mac_time_valid),
      .s_rxts_valid  (rxts_valid),
      .s_rxts_data   (rxts_data),
      .s_txts_valid  (txts_valid),
      .s_txts_data   (txts_data),
      .ts_rd_req     (ts_rd_req),
      .ts_rd_port    (ts_rd_port),
      .ts_rd_dir     (ts_rd_dir),
      .ts_rd_valid   (ts_rd_valid),
      .ts_rd_data    (ts_rd_data),
      .ts_pending    (ts_pending),
      .ts_overflow   (ts_overflow),
      .pps           (time_pps)
  );

  alk_csr #(
      .NUM_PORTS(N)
  ) u_csr (
      .clk_core         (clk_core),
      .rst_core         (rst_core_stage),
      .init_done        (init_done),
      .mac_clk          (mac_clk),
      .port_rst_mac     (port_rst_mac),
      .port_rst_core    (port_rst_core),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (axil_awready),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (axil_wready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_bvalid    (axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (axil_arready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_rvalid    (axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .irq              (csr_irq),
      .mac_cfg          (mac_cfg),
      .cfg_default_vid  (cfg_default_vid),
      .cfg_default_pcp  (cfg_default_pcp),
      .cfg_max_len      (cfg_max_len),
      .cfg_pcp_map      (cfg_pcp_map),
      .cfg_age_enable   (cfg_age_enable),
      .cfg_age_period   (cfg_age_period),
      .cfg_mgmt_mask    (cfg_mgmt_mask),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_pause_mode   (cfg_pause_mode),
      .cfg_cell_min     (cfg_cell_min),
      .cfg_cell_max     (cfg_cell_max),
      .cfg_cell_xoff    (cfg_cell_xoff),
      .cfg_cell_xon     (cfg_cell_xon),
      .cfg_desc_min     (cfg_desc_min),
      .cfg_desc_max     (cfg_desc_max),
      .cfg_desc_xoff    (cfg_desc_xoff),
      .cfg_desc_xon     (cfg_desc_xon),
      .cfg_de_limit     (cfg_de_limit),
      .cfg_voq_alpha    (cfg_voq_alpha),
      .cfg_obuf_min     (cfg_obuf_min),
      .cfg_time_incr    (cfg_time_incr),
      .time_set_valid   (time_set_valid),
      .time_set_value   (time_set_value),
      .time_now         (time_now),
      .ts_rd_req        (ts_rd_req),
      .ts_rd_port       (ts_rd_port),
      .ts_rd_dir        (ts_rd_dir),
      .ts_rd_valid      (ts_rd_valid),
      .ts_rd_data       (ts_rd_data),
      .ts_pending       (ts_pending),
      .ts_overflow      (ts_overflow),
      .tbl_cmd_valid    (tbl_cmd_valid),
      .tbl_cmd_table    (tbl_cmd_table),
      .tbl_cmd_op       (tbl_cmd_op),
      .tbl_cmd_index    (tbl_cmd_index),
      .tbl_cmd_data     (tbl_cmd_data),
      .fdb_tbl_done     (fdb_tbl_done),
      .fdb_tbl_status   (fdb_tbl_status),
      .fdb_tbl_index    (fdb_tbl_index),
      .fdb_tbl_rdata    (fdb_tbl_rdata),
      .psfp_tbl_done    (psfp_tbl_done),
      .psfp_tbl_status  (psfp_tbl_status),
      .psfp_tbl_index   (psfp_tbl_index),
      .psfp_tbl_rdata   (psfp_tbl_rdata),
      .verdict_valid    (verdict_valid),
      .verdict_data     (verdict_data),
      .ibuf_evt_drop    (ibuf_evt_drop),
      .obuf_evt_discard (obuf_evt_discard),
      .commit_valid     (commit_valid),
      .fdb_evt_learn    (fdb_evt_learn),
      .fdb_evt_learn_drop(fdb_evt_learn_drop),
      .fdb_evt_age      (fdb_evt_age),
      .rx_runt          (rx_runt),
      .rx_runt_error    (rx_runt_error),
      .ibuf_evt_class   (ibuf_evt_class),
      .ibuf_evt_pfc     (ibuf_evt_pfc),
      .ibuf_evt_pause   (ibuf_evt_pause),
      .obuf_evt_class   (obuf_evt_class),
      .commit_class     (commit_class),
      .commit_len       (commit_len),
      .tsel_evt_hold    (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .tsel_evt_forced  (tsel_evt_forced),
      .pst_valid        (pst_valid),
      .pst_data         (pst_data),
      .psfp_evt_blocked (psfp_evt_blocked),
      .pps              (time_pps),
      .sched_tbl_done   (sched_tbl_done),
      .sched_tbl_status (sched_tbl_status),
      .sched_tbl_index  (sched_tbl_index),
      .sched_tbl_rdata  (sched_tbl_rdata),
      .tsel_tbl_done    (tsel_tbl_done),
      .tsel_tbl_status  (tsel_tbl_status),
      .tsel_tbl_index   (tsel_tbl_index),
      .tsel_tbl_rdata   (tsel_tbl_rdata),
      .sched_now        (sched_now),
      .sched_epoch      (sched_epoch),
      .step_pending     (step_pending),
      .step_at          (step_at),
      .evt_step_applied (evt_step_applied),
      .evt_step_refused (evt_step_refused),
      .time_set_busy    (time_set_busy),
      .replica_locked   (replica_locked),
      .step_req         (step_req),
      .step_req_offset  (step_req_offset),
      .sch_commit_valid (sch_commit_valid),
      .sch_commit_mask  (sch_commit_mask),
      .sch_commit_time  (sch_commit_time),
      .sch_pending      (sch_pending),
      .sch_change_time  (sch_change_time),
      .sch_oper_base    (sch_oper_base),
      .sch_oper_cycle   (sch_oper_cycle),
      .sch_oper_ext     (sch_oper_ext),
      .sch_oper_len     (sch_oper_len),
      .sch_oper_valid   (sch_oper_valid),
      .evt_change_error (evt_change_error),
      .adm_base         (adm_base),
      .adm_cycle        (adm_cycle),
      .adm_ext          (adm_ext),
      .adm_len          (adm_len),
      .adm_ctrl         (adm_ctrl),
      .cfg_tsel         (cfg_tsel),
      .tsel_status      (tsel_status)
  );

endmodule
