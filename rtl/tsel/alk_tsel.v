`include "alk_defs.vh"

module alk_tsel (
    input  wire                                   clk_core,
    /* verilator lint_off UNUSEDSIGNAL */
    // the core reset arrives through port_rst_core
    input  wire                                   rst_core,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                   port_rst_core,
    input  wire                                   mac_clk,
    input  wire                                   port_rst_mac,
    input  wire [                `ALK_TIME_W-1:0] mac_time,
    input  wire                                   mac_time_valid,
    input  wire [              `ALK_MACCFG_W-1:0] mac_cfg,
    input  wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    input  wire [                            3:0] head_count,
    output wire                                   m_fetch_valid,
    input  wire                                   m_fetch_ready,
    output wire [               `ALK_CLASS_W-1:0] m_fetch_class,
    output wire                                   m_fetch_channel,
    output wire [                            1:0] launch,
    input  wire [                            1:0] chan_head_ready,
    input  wire [                            1:0] chan_frame_done,
    input  wire [                            1:0] chan_busy,
    output wire                                   tx_hold
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam STATUS_W = 4 + NC + NC * LW;
  localparam FETCH_W = CW + 1;

  // core half: head status crosses repeatedly, fetches come back through a small queue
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

  // nothing leaves the crossing while its read half is in reset
  assign m_fetch_valid   = fetch_rd_valid && !port_rst_core;
  assign m_fetch_channel = fetch_rd_data[CW];
  assign m_fetch_class   = fetch_rd_data[CW-1:0];

  // MAC half
  alk_tsel_launch u_launch (
      .clk            (mac_clk),
      .rst            (port_rst_mac),
      .mac_time       (mac_time),
      .mac_time_valid (mac_time_valid),
      .mac_cfg        (mac_cfg),
      .status_valid   (status_valid),
      .status_data    (status_data),
      .fetch_valid    (fetch_wr_valid),
      .fetch_ready    (fetch_wr_ready),
      .fetch_data     (fetch_wr_data),
      .launch         (launch),
      .chan_head_ready(chan_head_ready),
      .chan_frame_done(chan_frame_done),
      .chan_busy      (chan_busy)
  );

  // hold and release operations come with the gate lists
  assign tx_hold = 1'b0;


endmodule
