`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_egress (
    // core domain
    input  wire                                   clk_core,
    input  wire                                   port_rst_core,
    input  wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    input  wire [                            3:0] head_count,
    output wire                                   m_fetch_valid,
    input  wire                                   m_fetch_ready,
    output wire [               `ALK_CLASS_W-1:0] m_fetch_class,
    output wire                                   m_fetch_channel,
    input  wire                                   s_gev_valid,
    output wire                                   s_gev_ready,
    input  wire [                 `ALK_GEV_W-1:0] s_gev_data,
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

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam STATUS_W = 4 + NC + NC * LW;
  localparam FETCH_W = CW + 1;
  localparam MW = `ALK_TS_MC_W;
  localparam SHW = `ALK_TS_MC_CBS_W;
  localparam RW = `ALK_TS_ST_W;

  // head status crosses repeatedly, fetches come back through a small queue
  /* verilator lint_off UNUSEDSIGNAL */
  // a new status is offered in every cycle, so the crossing's ready is not needed
  wire                status_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                status_valid;
  wire [STATUS_W-1:0] status_data;
  wire                fetch_wr_valid;
  wire                fetch_wr_ready;
  wire [ FETCH_W-1:0] fetch_wr_data;
  wire [ FETCH_W-1:0] fetch_rd_data;
  wire                fetch_rd_valid;

  alk_cdc_bundle #(
      .WIDTH(STATUS_W)
  ) u_status_cross (
      .src_clk  (clk_core),
      .src_rst  (port_rst_core),
      .src_valid(1'b1),
      .src_ready(status_ready),
      .src_data ({head_count, head_valid, head_len}),
      .dst_clk  (mac_clk),
      .dst_rst  (port_rst_mac),
      .dst_valid(status_valid),
      .dst_data (status_data)
  );

  alk_async_fifo #(
      .WIDTH (FETCH_W),
      .ADDR_W(2)
  ) u_fetch_cross (
      .wr_clk  (mac_clk),
      .wr_rst  (port_rst_mac),
      .wr_valid(fetch_wr_valid),
      .wr_ready(fetch_wr_ready),
      .wr_data (fetch_wr_data),
      .rd_clk  (clk_core),
      .rd_rst  (port_rst_core),
      .rd_valid(fetch_rd_valid),
      .rd_ready(m_fetch_ready),
      .rd_data (fetch_rd_data)
  );

  // nothing leaves a crossing while its read half is in reset
  assign m_fetch_valid   = fetch_rd_valid && !port_rst_core;
  assign m_fetch_channel = fetch_rd_data[CW];
  assign m_fetch_class   = fetch_rd_data[CW-1:0];

  // gate events
  wire                  gev_valid;
  wire                  gev_ready;
  wire [`ALK_GEV_W-1:0] gev_data;
  wire                  gev_wr_ready;

  assign s_gev_ready = gev_wr_ready && !port_rst_core;

  alk_async_fifo #(
      .WIDTH (`ALK_GEV_W),
      .ADDR_W(2)
  ) u_gev_cross (
      .wr_clk  (clk_core),
      .wr_rst  (port_rst_core),
      .wr_valid(s_gev_valid && s_gev_ready),
      .wr_ready(gev_wr_ready),
      .wr_data (s_gev_data),
      .rd_clk  (mac_clk),
      .rd_rst  (port_rst_mac),
      .rd_valid(gev_valid),
      .rd_ready(gev_ready),
      .rd_data (gev_data)
  );

  // configuration bundle, sent on every change and again after a port reset
  wire [MW-2:0] cfg_image;

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_cfg_shaper
      localparam integer BASE = (`ALK_TS_CBS_WORD0 + s * `ALK_TS_CBS_WORDS) * 32;
      assign cfg_image[`ALK_TS_MC_CBS_LSB+s*SHW+:SHW] = {
        cfg_tsel[BASE+4*32+:`ALK_TS_CREDIT_W],
        cfg_tsel[BASE+3*32+:`ALK_TS_CREDIT_W],
        cfg_tsel[BASE+2*32+:`ALK_TS_SLOPE_W],
        cfg_tsel[BASE+1*32+:`ALK_TS_SLOPE_W],
        cfg_tsel[BASE+4+:CW],
        cfg_tsel[BASE+`ALK_TS_CBS_ENABLE]
      };
    end
  endgenerate

  assign cfg_image[`ALK_TS_MC_GUARD_SKIP] = cfg_tsel[`ALK_TS_CTRL_WORD*32+`ALK_TS_CTRL_GUARD_SKIP];
  assign cfg_image[`ALK_TS_MC_HOLD_ADV] = cfg_tsel[`ALK_TS_ADV_WORD*32+:16];
  assign cfg_image[`ALK_TS_MC_RELEASE_ADV] = cfg_tsel[`ALK_TS_ADV_WORD*32+16+:16];

  reg  [MW-2:0] cfg_sent_reg;
  reg           cfg_pending_reg;
  reg           port_rst_seen_reg;
  wire          cfg_ready_core;
  wire          cfg_arrived;
  wire [MW-1:0] mac_tsel_cfg;

  always @(posedge clk_core) begin
    port_rst_seen_reg <= port_rst_core;
    if (port_rst_core) begin
      cfg_pending_reg <= 1'b0;
    end else if (cfg_ready_core && cfg_pending_reg) begin
      cfg_pending_reg <= 1'b0;
      cfg_sent_reg    <= cfg_image;
    end else if (port_rst_seen_reg || (cfg_image != cfg_sent_reg)) begin
      cfg_pending_reg <= 1'b1;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the delivered flag in the held copy marks arrival, its pulse is not needed
  wire cfg_pulse;
  /* verilator lint_on UNUSEDSIGNAL */

  alk_cdc_bundle #(
      .WIDTH(MW)
  ) u_cfg_cross (
      .src_clk  (clk_core),
      .src_rst  (port_rst_core),
      .src_valid(cfg_pending_reg),
      .src_ready(cfg_ready_core),
      .src_data ({1'b1, cfg_image}),
      .dst_clk  (mac_clk),
      .dst_rst  (port_rst_mac),
      .dst_valid(cfg_pulse),
      .dst_data (mac_tsel_cfg)
  );

  assign cfg_arrived = mac_tsel_cfg[`ALK_TS_MC_DELIVERED];

  // MAC half
  wire [                   NC-1:0] gate_state;
  wire                             gate_ready;
  wire [                   NC-1:0] close_valid;
  wire [NC*`ALK_TS_TIME_SAT_W-1:0] close_in;
  wire [                   NC-1:0] close_held;
  wire [                   NC-1:0] open_valid;
  wire [NC*`ALK_TS_TIME_SAT_W-1:0] open_in;
  wire [     `ALK_TS_WINDOW_W-1:0] event_count;
  wire                             step_valid;
  wire [     `ALK_TS_TIME_SAT_W-1:0] step_in;
  wire [    `ALK_TS_ELAPSED_W-1:0] elapsed;
  wire                             time_jump;
  wire                             hold_evt_valid;
  wire                             hold_evt_ready;
  wire [                   CW-1:0] hold_evt_class;
  wire [                      7:0] flush_count;
  wire [                      2:0] forced_count;
  wire [                      1:0] credit_negative;

  alk_tsel_gate u_gate (
      .clk            (mac_clk),
      .rst            (port_rst_mac),
      .sched_ns       (mac_sched_ns),
      .epoch          (mac_epoch),
      .step_pending   (mac_step_pending),
      .step_at        (mac_step_at),
      .s_gev_valid    (gev_valid),
      .s_gev_ready    (gev_ready),
      .s_gev_data     (gev_data),
      .hold_advance   (mac_tsel_cfg[`ALK_TS_MC_HOLD_ADV]),
      .release_advance(mac_tsel_cfg[`ALK_TS_MC_RELEASE_ADV]),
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
      .clk            (mac_clk),
      .rst            (port_rst_mac),
      .mac_cfg        (mac_cfg),
      .mac_time_valid (mac_time_valid),
      .cfg_ready      (cfg_arrived),
      .guard_skip     (mac_tsel_cfg[`ALK_TS_MC_GUARD_SKIP]),
      .shaper_cfg     (mac_tsel_cfg[`ALK_TS_MC_CBS_LSB+:2*SHW]),
      .pause_req      (mac_pause_req),
      .pfc_req        (pfc_req),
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
      .status_valid   (status_valid),
      .status_data    (status_data),
      .fetch_valid    (fetch_wr_valid),
      .fetch_ready    (fetch_wr_ready),
      .fetch_data     (fetch_wr_data),
      .launch         (launch),
      .launch_len     (launch_len),
      .flush          (flush),
      .flush_frames   (flush_frames),
      .chan_head_ready(chan_head_ready),
      .chan_frame_done(chan_frame_done),
      .chan_busy      (chan_busy),
      .chan_first_waiting(chan_first_waiting),
      .hold_evt_valid (hold_evt_valid),
      .hold_evt_ready (hold_evt_ready),
      .hold_evt_class (hold_evt_class),
      .flush_count    (flush_count),
      .forced_count   (forced_count),
      .credit_negative(credit_negative)
  );

  // hold events into the core
  wire          hold_rd_valid;
  wire [CW-1:0] hold_rd_class;

  alk_async_fifo #(
      .WIDTH (CW),
      .ADDR_W(2)
  ) u_hold_cross (
      .wr_clk  (mac_clk),
      .wr_rst  (port_rst_mac),
      .wr_valid(hold_evt_valid),
      .wr_ready(hold_evt_ready),
      .wr_data (hold_evt_class),
      .rd_clk  (clk_core),
      .rd_rst  (port_rst_core),
      .rd_valid(hold_rd_valid),
      .rd_ready(1'b1),
      .rd_data (hold_rd_class)
  );

  assign tsel_evt_hold       = hold_rd_valid && !port_rst_core;
  assign tsel_evt_hold_class = hold_rd_class;

  // status word into the core, offered in every MAC cycle
  /* verilator lint_off UNUSEDSIGNAL */
  // the held copy is read directly, so neither handshake output is needed
  wire          report_ready;
  wire          report_pulse;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RW-1:0] report;
  wire [RW-1:0] report_core;

  assign report[`ALK_TS_ST_GATES] = gate_state;
  assign report[`ALK_TS_ST_HOLD] = tx_hold;
  assign report[`ALK_TS_ST_READY] = gate_ready && cfg_arrived && mac_time_valid;
  assign report[`ALK_TS_ST_CREDIT_NEG] = credit_negative;
  assign report[`ALK_TS_ST_EPOCH] = mac_epoch;
  assign report[`ALK_TS_ST_FLUSHES] = flush_count;
  assign report[`ALK_TS_ST_EVENTS] = event_count;
  assign report[`ALK_TS_ST_FORCED] = forced_count;

  alk_cdc_bundle #(
      .WIDTH(RW)
  ) u_report_cross (
      .src_clk  (mac_clk),
      .src_rst  (port_rst_mac),
      .src_valid(1'b1),
      .src_ready(report_ready),
      .src_data (report),
      .dst_clk  (clk_core),
      .dst_rst  (port_rst_core),
      .dst_valid(report_pulse),
      .dst_data (report_core)
  );

  assign tsel_status = report_core;

  // one event per forced release; a port reset clears the count with the ready bit, so only
  // changes between two ready reports count
  reg [2:0] forced_seen_reg;
  reg       forced_ready_reg;
  reg       evt_forced_reg;

  always @(posedge clk_core) begin
    if (port_rst_core) begin
      forced_seen_reg  <= 3'd0;
      forced_ready_reg <= 1'b0;
      evt_forced_reg   <= 1'b0;
    end else begin
      forced_seen_reg <= report_core[`ALK_TS_ST_FORCED];
      forced_ready_reg <= report_core[`ALK_TS_ST_READY];
      evt_forced_reg   <= report_core[`ALK_TS_ST_READY] && forced_ready_reg
          && (report_core[`ALK_TS_ST_FORCED] != forced_seen_reg);
    end
  end

  assign tsel_evt_forced = evt_forced_reg;

endmodule
