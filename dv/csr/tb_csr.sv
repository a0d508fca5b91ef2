`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_csr #(
    parameter int NUM_PORTS = 4
);

  localparam int N = NUM_PORTS;
  localparam int NC = 8;
  // largest frame length the receive counters report (interface specification, Counters)
  localparam int RX_LEN_MAX = 65535;

  // register offsets, typed in from the register manual
  localparam bit [15:0] ID = 16'h0000, VERSION = 16'h0004, CTRL = 16'h0008, SCRATCH = 16'h000C;
  localparam bit [15:0] AGE_PERIOD = 16'h0010, MGMT_MASK = 16'h0014, LOSSLESS_MASK = 16'h0018;
  localparam bit [15:0] IBUF_SHARED = 16'h001C, IRQ_STATUS = 16'h0020, IRQ_ENABLE = 16'h0024;
  localparam bit [15:0] TS_PENDING = 16'h0028, TS_PENDING_EN = 16'h002C, TS_OVERFLOW = 16'h0030;
  localparam bit [15:0] TS_OVERFLOW_EN = 16'h0034, COUNTER_CTRL = 16'h0038;
  localparam bit [15:0] TIME_INCR_FRAC = 16'h0040, TIME_INCR_NS = 16'h0044;
  localparam bit [15:0] TIME_SET_FRAC = 16'h0048, TIME_SET_NS = 16'h004C;
  localparam bit [15:0] TIME_SET_SEC_LO = 16'h0050, TIME_SET_SEC_HI = 16'h0054, TIME_CTRL = 16'h0058;
  localparam bit [15:0] TIME_NOW_NS = 16'h0060, TIME_NOW_SEC_LO = 16'h0064;
  localparam bit [15:0] TIME_NOW_SEC_HI = 16'h0068, TIME_NOW_FRAC = 16'h006C;
  localparam bit [15:0] TS_NS = 16'h0070, TS_SEC_LO = 16'h0074, TS_SEC_HI = 16'h0078;
  localparam bit [15:0] TS_POP = 16'h0080, PORT_BASE = 16'h0100, CLASS_BASE = 16'h0300;
  localparam bit [15:0] OBUF_MIN = 16'h0380, TBL_DATA0 = 16'h0400, TBL_INDEX = 16'h0410;
  localparam bit [15:0] TBL_CMD = 16'h0414, TBL_STATUS = 16'h0418;
  localparam bit [15:0] CNT_BASE = 16'h1000, CNT_GLOBAL = 16'h1800;
  localparam bit [15:0] COMMIT_MASK = 16'h0500, COMMIT_CTRL = 16'h0504, COMMIT_STATUS = 16'h0508;
  localparam bit [15:0] COMMIT_TIME_LO = 16'h050C, COMMIT_TIME_HI = 16'h0510;
  localparam bit [15:0] STEP_OFFSET_LO = 16'h0520, STEP_OFFSET_HI = 16'h0524, STEP_CTRL = 16'h0528;
  localparam bit [15:0] STEP_STATUS = 16'h052C, STEP_TIME_LO = 16'h0530, STEP_TIME_HI = 16'h0534;
  localparam bit [15:0] SCHED_TIME_LO = 16'h0540, SCHED_TIME_HI = 16'h0544;
  localparam bit [15:0] REPLICA_UNLOCK = 16'h0548, REPLICA_UNLOCK_EN = 16'h054C;
  localparam bit [15:0] REPLICA_LOCKED = 16'h0550;
  localparam bit [15:0] CNT_SEL = 16'h2000, CNT_LO = 16'h2004, CNT_HI = 16'h2008, CNT_STATUS = 16'h200C;
  localparam bit [15:0] SCH_BASE = 16'h4000, TSEL_BASE = 16'h4800;
  localparam int S = N + 2;

  // clocks and resets
  logic           clk_core = 1'b0;
  logic   [N-1:0] mac_clk = '0;
  logic           rst_core;
  logic   [N-1:0] mac_rst;
  logic   [N-1:0] port_rst_core;
  logic   [N-1:0] port_rst_mac;
  logic           init_done;
  longint         cycle;

  always #0.9375 clk_core = ~clk_core;

  for (genvar p = 0; p < N; p++) begin : g_clock
    initial begin
      #(0.3 + 0.77 * p);
      forever #(3.2 + 0.011 * p) mac_clk[p] = ~mac_clk[p];
    end

    alk_port_reset u_port_reset (
        .clk_core     (clk_core),
        .rst_core     (rst_core),
        .mac_clk      (mac_clk[p]),
        .mac_rst      (mac_rst[p]),
        .port_rst_core(port_rst_core[p]),
        .port_rst_mac (port_rst_mac[p])
    );
  end

  always @(posedge clk_core) cycle <= cycle + 1;

  // dut
  logic awvalid, awready, wvalid, wready, bvalid, bready, arvalid, arready, rvalid, rready;
  logic [15:0] awaddr, araddr;
  logic [31:0] wdata, rdata;
  logic [3:0] wstrb;
  logic [1:0] bresp, rresp;
  logic            irq;

  logic [N*32-1:0] mac_cfg;
  logic [N*12-1:0] cfg_default_vid;
  logic [ N*3-1:0] cfg_default_pcp;
  logic [N*11-1:0] cfg_max_len;
  logic [N*24-1:0] cfg_pcp_map;
  logic            cfg_age_enable;
  logic [    31:0] cfg_age_period;
  logic [    15:0] cfg_mgmt_mask;
  logic [     7:0] cfg_lossless_mask;
  logic            cfg_pause_mode;
  logic [NC*11-1:0] cfg_cell_min, cfg_cell_max, cfg_cell_xoff, cfg_cell_xon;
  logic [NC*12-1:0] cfg_desc_min, cfg_desc_max, cfg_desc_xoff, cfg_desc_xon;
  logic [     10:0] cfg_de_limit;
  logic [      3:0] cfg_voq_alpha;
  logic [NC*10-1:0] cfg_obuf_min;
  logic [     39:0] cfg_time_incr;
  logic             time_set_valid;
  logic [    111:0] time_set_value;
  logic [    111:0] time_now;
  logic             ts_rd_req;
  logic [      3:0] ts_rd_port;
  logic             ts_rd_dir;
  logic             ts_rd_valid;
  logic [    127:0] ts_rd_data;
  logic [  2*N-1:0] ts_pending;
  logic [  2*N-1:0] ts_overflow;
  logic             tbl_cmd_valid;
  logic [      3:0] tbl_cmd_table;
  logic [      2:0] tbl_cmd_op;
  logic [     15:0] tbl_cmd_index;
  logic [    127:0] tbl_cmd_data;
  logic fdb_tbl_done, psfp_tbl_done;
  logic [1:0] fdb_tbl_status, psfp_tbl_status;
  logic [15:0] fdb_tbl_index, psfp_tbl_index;
  logic [127:0] fdb_tbl_rdata, psfp_tbl_rdata;
  logic [           N-1:0] verdict_valid;
  logic [N*`ALK_VER_W-1:0] verdict_data;
  logic [N-1:0] rx_runt, rx_runt_error;
  logic [N-1:0] ibuf_evt_drop, obuf_evt_discard, commit_valid;
  logic fdb_evt_learn, fdb_evt_learn_drop, fdb_evt_age;
  logic [N*3-1:0] ibuf_evt_class, obuf_evt_class, commit_class, tsel_evt_hold_class;
  logic [N-1:0] ibuf_evt_pfc, ibuf_evt_pause, tsel_evt_hold;
  logic [N*11-1:0] commit_len;
  logic pst_valid;
  logic [`ALK_PST_W-1:0] pst_data;
  logic psfp_evt_blocked, pps;
  logic sched_tbl_done, tsel_tbl_done;
  logic [1:0] sched_tbl_status, tsel_tbl_status;
  logic [15:0] sched_tbl_index, tsel_tbl_index;
  logic [127:0] sched_tbl_rdata, tsel_tbl_rdata;
  logic [63:0] sched_now;
  logic [3:0] sched_epoch;
  logic step_pending;
  logic [63:0] step_at;
  logic evt_step_applied, evt_step_refused;
  logic time_set_busy;
  logic [N-1:0] replica_locked;
  logic step_req;
  logic [63:0] step_req_offset;
  logic sch_commit_valid;
  logic [S-1:0] sch_commit_mask;
  logic [63:0] sch_commit_time;
  logic [S-1:0] sch_pending, sch_oper_valid, evt_change_error;
  logic [S*64-1:0] sch_change_time, sch_oper_base;
  logic [S*32-1:0] sch_oper_cycle, sch_oper_ext;
  logic [S*11-1:0] sch_oper_len;
  logic [S*64-1:0] adm_base;
  logic [S*32-1:0] adm_cycle, adm_ext;
  logic [S*11-1:0] adm_len;
  logic [S*9-1:0] adm_ctrl;
  logic [N*12*32-1:0] cfg_tsel;
  logic [N*32-1:0] tsel_status;
  logic [N-1:0] tsel_evt_forced = '0;

  alk_csr #(
      .NUM_PORTS(N)
  ) dut (
      .clk_core          (clk_core),
      .rst_core          (rst_core),
      .init_done         (init_done),
      .mac_clk           (mac_clk),
      .port_rst_mac      (port_rst_mac),
      .port_rst_core     (port_rst_core),
      .s_axil_awvalid    (awvalid),
      .s_axil_awready    (awready),
      .s_axil_awaddr     (awaddr),
      .s_axil_awprot     (3'b000),
      .s_axil_wvalid     (wvalid),
      .s_axil_wready     (wready),
      .s_axil_wdata      (wdata),
      .s_axil_wstrb      (wstrb),
      .s_axil_bvalid     (bvalid),
      .s_axil_bready     (bready),
      .s_axil_bresp      (bresp),
      .s_axil_arvalid    (arvalid),
      .s_axil_arready    (arready),
      .s_axil_araddr     (araddr),
      .s_axil_arprot     (3'b000),
      .s_axil_rvalid     (rvalid),
      .s_axil_rready     (rready),
      .s_axil_rdata      (rdata),
      .s_axil_rresp      (rresp),
      .irq               (irq),
      .mac_cfg           (mac_cfg),
      .cfg_default_vid   (cfg_default_vid),
      .cfg_default_pcp   (cfg_default_pcp),
      .cfg_max_len       (cfg_max_len),
      .cfg_pcp_map       (cfg_pcp_map),
      .cfg_age_enable    (cfg_age_enable),
      .cfg_age_period    (cfg_age_period),
      .cfg_mgmt_mask     (cfg_mgmt_mask),
      .cfg_lossless_mask (cfg_lossless_mask),
      .cfg_pause_mode    (cfg_pause_mode),
      .cfg_cell_min      (cfg_cell_min),
      .cfg_cell_max      (cfg_cell_max),
      .cfg_cell_xoff     (cfg_cell_xoff),
      .cfg_cell_xon      (cfg_cell_xon),
      .cfg_desc_min      (cfg_desc_min),
      .cfg_desc_max      (cfg_desc_max),
      .cfg_desc_xoff     (cfg_desc_xoff),
      .cfg_desc_xon      (cfg_desc_xon),
      .cfg_de_limit      (cfg_de_limit),
      .cfg_voq_alpha     (cfg_voq_alpha),
      .cfg_obuf_min      (cfg_obuf_min),
      .cfg_time_incr     (cfg_time_incr),
      .time_set_valid    (time_set_valid),
      .time_set_value    (time_set_value),
      .time_now          (time_now),
      .ts_rd_req         (ts_rd_req),
      .ts_rd_port        (ts_rd_port),
      .ts_rd_dir         (ts_rd_dir),
      .ts_rd_valid       (ts_rd_valid),
      .ts_rd_data        (ts_rd_data),
      .ts_pending        (ts_pending),
      .ts_overflow       (ts_overflow),
      .tbl_cmd_valid     (tbl_cmd_valid),
      .tbl_cmd_table     (tbl_cmd_table),
      .tbl_cmd_op        (tbl_cmd_op),
      .tbl_cmd_index     (tbl_cmd_index),
      .tbl_cmd_data      (tbl_cmd_data),
      .fdb_tbl_done      (fdb_tbl_done),
      .fdb_tbl_status    (fdb_tbl_status),
      .fdb_tbl_index     (fdb_tbl_index),
      .fdb_tbl_rdata     (fdb_tbl_rdata),
      .psfp_tbl_done     (psfp_tbl_done),
      .psfp_tbl_status   (psfp_tbl_status),
      .psfp_tbl_index    (psfp_tbl_index),
      .psfp_tbl_rdata    (psfp_tbl_rdata),
      .verdict_valid     (verdict_valid),
      .verdict_data      (verdict_data),
      .rx_runt           (rx_runt),
      .rx_runt_error     (rx_runt_error),
      .ibuf_evt_drop     (ibuf_evt_drop),
      .obuf_evt_discard  (obuf_evt_discard),
      .commit_valid      (commit_valid),
      .fdb_evt_learn     (fdb_evt_learn),
      .fdb_evt_learn_drop(fdb_evt_learn_drop),
      .fdb_evt_age       (fdb_evt_age),
      .ibuf_evt_class    (ibuf_evt_class),
      .ibuf_evt_pfc      (ibuf_evt_pfc),
      .ibuf_evt_pause    (ibuf_evt_pause),
      .obuf_evt_class    (obuf_evt_class),
      .commit_class      (commit_class),
      .commit_len        (commit_len),
      .tsel_evt_hold     (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .pst_valid         (pst_valid),
      .pst_data          (pst_data),
      .psfp_evt_blocked  (psfp_evt_blocked),
      .pps               (pps),
      .sched_tbl_done    (sched_tbl_done),
      .sched_tbl_status  (sched_tbl_status),
      .sched_tbl_index   (sched_tbl_index),
      .sched_tbl_rdata   (sched_tbl_rdata),
      .tsel_tbl_done     (tsel_tbl_done),
      .tsel_tbl_status   (tsel_tbl_status),
      .tsel_tbl_index    (tsel_tbl_index),
      .tsel_tbl_rdata    (tsel_tbl_rdata),
      .sched_now         (sched_now),
      .sched_epoch       (sched_epoch),
      .step_pending      (step_pending),
      .step_at           (step_at),
      .evt_step_applied  (evt_step_applied),
      .evt_step_refused  (evt_step_refused),
      .time_set_busy     (time_set_busy),
      .replica_locked    (replica_locked),
      .step_req          (step_req),
      .step_req_offset   (step_req_offset),
      .sch_commit_valid  (sch_commit_valid),
      .sch_commit_mask   (sch_commit_mask),
      .sch_commit_time   (sch_commit_time),
      .sch_pending       (sch_pending),
      .sch_change_time   (sch_change_time),
      .sch_oper_base     (sch_oper_base),
      .sch_oper_cycle    (sch_oper_cycle),
      .sch_oper_ext      (sch_oper_ext),
      .sch_oper_len      (sch_oper_len),
      .sch_oper_valid    (sch_oper_valid),
      .evt_change_error  (evt_change_error),
      .adm_base          (adm_base),
      .adm_cycle         (adm_cycle),
      .adm_ext           (adm_ext),
      .adm_len           (adm_len),
      .adm_ctrl          (adm_ctrl),
      .cfg_tsel          (cfg_tsel),
      .tsel_status       (tsel_status),
      .tsel_evt_forced   (tsel_evt_forced)
  );

  int errors;
  int checks;

  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $error("%s", what);
    end
  endtask

  `include "tb_csr_axi.svh"
  `include "tb_csr_env.svh"
  `include "tb_csr_tests.svh"

endmodule
