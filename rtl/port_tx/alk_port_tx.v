`include "alk_defs.vh"

module alk_port_tx (
    input  wire                    clk_core,
    input  wire                    port_rst_core,
    input  wire                    mac_clk,
    input  wire                    port_rst_mac,
    input  wire [ `ALK_TIME_W-1:0] mac_time,
    input  wire                    s_tx_valid,
    output wire [             1:0] s_tx_ready,
    input  wire                    s_tx_channel,
    input  wire [ `ALK_DATA_W-1:0] s_tx_data,
    input  wire [ `ALK_KEEP_W-1:0] s_tx_keep,
    input  wire                    s_tx_last,
    input  wire [  `ALK_TXU_W-1:0] s_tx_user,
    output wire                    m_commit_valid,
    output wire [`ALK_CLASS_W-1:0] m_commit_class,
    input  wire [             1:0] launch,
    output wire [             1:0] chan_head_ready,
    output wire [             1:0] chan_frame_done,
    output wire [             1:0] chan_busy,
    output wire                    m_txe_tvalid,
    input  wire                    m_txe_tready,
    output wire [ `ALK_DATA_W-1:0] m_txe_tdata,
    output wire [ `ALK_KEEP_W-1:0] m_txe_tkeep,
    output wire                    m_txe_tlast,
    output wire                    m_txp_tvalid,
    input  wire                    m_txp_tready,
    output wire [ `ALK_DATA_W-1:0] m_txp_tdata,
    output wire [ `ALK_KEEP_W-1:0] m_txp_tkeep,
    output wire                    m_txp_tlast,
    output wire                    m_txts_valid,
    output wire [`ALK_TSREC_W-1:0] m_txts_data
);

  localparam CW = `ALK_CLASS_W;
  localparam RW = `ALK_TSREC_W;

  wire [              1:0] tvalid;
  wire [              1:0] tready;
  wire [              1:0] tlast;
  wire [2*`ALK_DATA_W-1:0] tdata;
  wire [2*`ALK_KEEP_W-1:0] tkeep;
  wire [              1:0] first_accept;
  wire [         2*CW-1:0] frame_class;
  wire [              1:0] frame_ptp;
  wire [              1:0] rec_valid;
  wire [         2*RW-1:0] rec_data;

  assign tready = {m_txp_tready, m_txe_tready};

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_chan
      alk_port_tx_chan u_chan (
          .clk_core     (clk_core),
          .port_rst_core(port_rst_core),
          .s_valid      (s_tx_valid && (s_tx_channel == ch)),
          .s_ready      (s_tx_ready[ch]),
          .s_data       (s_tx_data),
          .s_keep       (s_tx_keep),
          .s_last       (s_tx_last),
          .s_user       (s_tx_user),
          .mac_clk      (mac_clk),
          .port_rst_mac (port_rst_mac),
          .launch       (launch[ch]),
          .head_ready   (chan_head_ready[ch]),
          .frame_done   (chan_frame_done[ch]),
          .busy         (chan_busy[ch]),
          .m_tvalid     (tvalid[ch]),
          .m_tready     (tready[ch]),
          .m_tdata      (tdata[ch*`ALK_DATA_W+:`ALK_DATA_W]),
          .m_tkeep      (tkeep[ch*`ALK_KEEP_W+:`ALK_KEEP_W]),
          .m_tlast      (tlast[ch]),
          .first_accept (first_accept[ch]),
          .frame_class  (frame_class[ch*CW+:CW]),
          .frame_ptp    (frame_ptp[ch])
      );

      alk_port_tx_parse u_parse (
          .clk      (mac_clk),
          .rst      (port_rst_mac),
          .accept   (tvalid[ch] && tready[ch]),
          .first    (first_accept[ch]),
          .last     (tlast[ch]),
          .data     (tdata[ch*`ALK_DATA_W+:`ALK_DATA_W]),
          .keep     (tkeep[ch*`ALK_KEEP_W+:`ALK_KEEP_W]),
          .ptp      (frame_ptp[ch]),
          .mac_time (mac_time),
          .rec_valid(rec_valid[ch]),
          .rec_data (rec_data[ch*RW+:RW])
      );
    end
  endgenerate

  assign m_txe_tvalid = tvalid[0];
  assign m_txe_tdata  = tdata[0+:`ALK_DATA_W];
  assign m_txe_tkeep  = tkeep[0+:`ALK_KEEP_W];
  assign m_txe_tlast  = tlast[0];
  assign m_txp_tvalid = tvalid[1];
  assign m_txp_tdata  = tdata[`ALK_DATA_W+:`ALK_DATA_W];
  assign m_txp_tkeep  = tkeep[`ALK_KEEP_W+:`ALK_KEEP_W];
  assign m_txp_tlast  = tlast[1];

  // commits: both channels may start a frame in the same MAC cycle, so each keeps its commit
  // until the single write port of the crossing takes it
  reg  [     1:0] commit_pend_reg;
  reg  [2*CW-1:0] commit_class_reg;
  wire            commit_wr_ready;
  wire            commit_take_0;
  wire            commit_take_1;

  assign commit_take_0 = commit_pend_reg[0] && commit_wr_ready;
  assign commit_take_1 = commit_pend_reg[1] && !commit_pend_reg[0] && commit_wr_ready;

  always @(posedge mac_clk) begin
    if (port_rst_mac) begin
      commit_pend_reg <= 2'b00;
    end else begin
      commit_pend_reg[0] <= first_accept[0] || (commit_pend_reg[0] && !commit_take_0);
      commit_pend_reg[1] <= first_accept[1] || (commit_pend_reg[1] && !commit_take_1);
    end
  end

  always @(posedge mac_clk) begin
    if (first_accept[0]) begin
      commit_class_reg[0+:CW] <= frame_class[0+:CW];
    end
    if (first_accept[1]) begin
      commit_class_reg[CW+:CW] <= frame_class[CW+:CW];
    end
  end

  // nothing leaves a crossing while its read half is in reset
  wire commit_rd_valid;

  assign m_commit_valid = commit_rd_valid && !port_rst_core;

  alk_async_fifo #(
      .WIDTH (CW),
      .ADDR_W(2)
  ) u_commit_cross (
      .wr_clk  (mac_clk),
      .wr_rst  (port_rst_mac),
      .wr_valid(|commit_pend_reg),
      .wr_ready(commit_wr_ready),
      .wr_data (commit_pend_reg[0] ? commit_class_reg[0+:CW] : commit_class_reg[CW+:CW]),
      .rd_clk  (clk_core),
      .rd_rst  (port_rst_core),
      .rd_valid(commit_rd_valid),
      .rd_ready(1'b1),
      .rd_data (m_commit_class)
  );

  // egress time stamps, one record per cycle, express first
  reg  [     1:0] rec_pend_reg;
  reg  [2*RW-1:0] rec_hold_reg;
  wire            rec_take_0;
  wire            rec_take_1;

  assign rec_take_0 = rec_pend_reg[0];
  assign rec_take_1 = rec_pend_reg[1] && !rec_pend_reg[0];

  always @(posedge mac_clk) begin
    if (port_rst_mac) begin
      rec_pend_reg <= 2'b00;
    end else begin
      rec_pend_reg[0] <= rec_valid[0] || (rec_pend_reg[0] && !rec_take_0);
      rec_pend_reg[1] <= rec_valid[1] || (rec_pend_reg[1] && !rec_take_1);
    end
  end

  always @(posedge mac_clk) begin
    if (rec_valid[0]) begin
      rec_hold_reg[0+:RW] <= rec_data[0+:RW];
    end
    if (rec_valid[1]) begin
      rec_hold_reg[RW+:RW] <= rec_data[RW+:RW];
    end
  end

  assign m_txts_valid = |rec_pend_reg;
  assign m_txts_data  = rec_pend_reg[0] ? rec_hold_reg[0+:RW] : rec_hold_reg[RW+:RW];

endmodule
