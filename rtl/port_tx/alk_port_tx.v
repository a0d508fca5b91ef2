`include "alk_defs.vh"

module alk_port_tx (
    input  wire                    clk_core,
    input  wire                    port_rst_core,
    input  wire                    mac_clk,
    input  wire                    port_rst_mac,
    input  wire                    mac_reset_busy,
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
    output wire                    m_commit_channel,
    output wire [  `ALK_LEN_W-1:0] m_commit_len,
    output wire                    m_flush_valid,
    output wire                    m_flush_channel,
    output wire [             1:0] m_flush_frames,
    input  wire [             1:0] launch,
    input  wire [2*`ALK_LEN_W-1:0] launch_len,
    input  wire [             1:0] flush,
    input  wire [             3:0] flush_frames,
    output wire [             1:0] chan_head_ready,
    output wire [             1:0] chan_frame_done,
    output wire [             1:0] chan_busy,
    output wire [             1:0] chan_first_waiting,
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

  // reset stages
  wire port_rst_core_local;
  wire port_rst_mac_local;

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

  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam RW = `ALK_TSREC_W;
  localparam XW = 2 + CW + LW;

  wire [              1:0] tvalid;
  wire [              1:0] tready;
  wire [              1:0] tlast;
  wire [2*`ALK_DATA_W-1:0] tdata;
  wire [2*`ALK_KEEP_W-1:0] tkeep;
  wire [              1:0] first_accept;
  wire [              1:0] first_waiting;

  assign chan_first_waiting = first_waiting;
  wire [         2*CW-1:0] frame_class;
  wire [              1:0] frame_ptp;
  wire [              1:0] rec_valid;
  wire [         2*RW-1:0] rec_data;

  // Both channels offer nothing from the first cycle of a reset, before it reaches the logic. The
  // channels see tready through the same mask, so a beat counts as accepted only where the port
  // transferred it.
  wire mac_hold;

  assign mac_hold = mac_reset_busy || port_rst_mac || port_rst_mac_local;
  assign tready   = {m_txp_tready, m_txe_tready} & {2{!mac_hold}};

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_chan
      alk_port_tx_chan u_chan (
          .clk_core     (clk_core),
          .port_rst_core(port_rst_core_local),
          .s_valid      (s_tx_valid && (s_tx_channel == ch)),
          .s_ready      (s_tx_ready[ch]),
          .s_data       (s_tx_data),
          .s_keep       (s_tx_keep),
          .s_last       (s_tx_last),
          .s_user       (s_tx_user),
          .mac_clk      (mac_clk),
          .port_rst_mac (port_rst_mac_local),
          .launch       (launch[ch]),
          .flush        (flush[ch]),
          .flush_frames (flush_frames[ch*2+:2]),
          .head_ready   (chan_head_ready[ch]),
          .frame_done   (chan_frame_done[ch]),
          .busy         (chan_busy[ch]),
          .m_tvalid     (tvalid[ch]),
          .m_tready     (tready[ch]),
          .m_tdata      (tdata[ch*`ALK_DATA_W+:`ALK_DATA_W]),
          .m_tkeep      (tkeep[ch*`ALK_KEEP_W+:`ALK_KEEP_W]),
          .m_tlast      (tlast[ch]),
          .first_accept (first_accept[ch]),
          .first_waiting(first_waiting[ch]),
          .frame_class  (frame_class[ch*CW+:CW]),
          .frame_ptp    (frame_ptp[ch])
      );

      alk_port_tx_parse u_parse (
          .clk      (mac_clk),
          .rst      (port_rst_mac_local),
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

  assign m_txe_tvalid = tvalid[0] && !mac_hold;
  assign m_txe_tdata  = tdata[0+:`ALK_DATA_W];
  assign m_txe_tkeep  = tkeep[0+:`ALK_KEEP_W];
  assign m_txe_tlast  = tlast[0];
  assign m_txp_tvalid = tvalid[1] && !mac_hold;
  assign m_txp_tdata  = tdata[`ALK_DATA_W+:`ALK_DATA_W];
  assign m_txp_tkeep  = tkeep[`ALK_KEEP_W+:`ALK_KEEP_W];
  assign m_txp_tlast  = tlast[1];

  // commits and flushes: both channels may start a frame in the same MAC cycle, so each keeps
  // its commit until the single write port of the crossing takes it. A flush waits behind every
  // commit, so obuf sees the commits of launched frames before it returns the rest. A flush can
  // come while its channel still has a launched frame whose first beat the MAC has not taken, so
  // it also waits for that frame's commit.
  reg  [     1:0] commit_pend_reg;
  reg  [2*CW-1:0] commit_class_reg;
  reg  [2*LW-1:0] commit_len_reg;
  reg  [2*LW-1:0] frame_len_reg;
  reg  [     1:0] flush_pend_reg;
  reg  [     3:0] flush_frames_reg;
  wire            commit_wr_ready;
  wire            commit_take_0;
  wire            commit_take_1;
  wire            flush_take_0;
  wire            flush_take_1;
  reg  [  XW-1:0] cross_data;

  assign commit_take_0 = commit_pend_reg[0] && commit_wr_ready;
  assign commit_take_1 = commit_pend_reg[1] && !commit_pend_reg[0] && commit_wr_ready;
  wire flush_ok_0 = flush_pend_reg[0] && !first_waiting[0];
  wire flush_ok_1 = flush_pend_reg[1] && !first_waiting[1];

  assign flush_take_0 = flush_ok_0 && (commit_pend_reg == 2'b00) && commit_wr_ready;
  assign flush_take_1 = flush_ok_1 && !flush_ok_0 && (commit_pend_reg == 2'b00) && commit_wr_ready;

  always @(posedge mac_clk) begin
    if (port_rst_mac_local) begin
      commit_pend_reg <= 2'b00;
      flush_pend_reg  <= 2'b00;
    end else begin
      commit_pend_reg[0] <= first_accept[0] || (commit_pend_reg[0] && !commit_take_0);
      commit_pend_reg[1] <= first_accept[1] || (commit_pend_reg[1] && !commit_take_1);
      flush_pend_reg[0]  <= flush[0] || (flush_pend_reg[0] && !flush_take_0);
      flush_pend_reg[1]  <= flush[1] || (flush_pend_reg[1] && !flush_take_1);
    end
  end

  always @(posedge mac_clk) begin
    if (flush[0]) begin
      flush_frames_reg[0+:2] <= flush_frames[0+:2];
    end
    if (flush[1]) begin
      flush_frames_reg[2+:2] <= flush_frames[2+:2];
    end
    if (launch[0]) begin
      frame_len_reg[0+:LW] <= launch_len[0+:LW];
    end
    if (launch[1]) begin
      frame_len_reg[LW+:LW] <= launch_len[LW+:LW];
    end
    if (first_accept[0]) begin
      commit_class_reg[0+:CW] <= frame_class[0+:CW];
      commit_len_reg[0+:LW]   <= frame_len_reg[0+:LW];
    end
    if (first_accept[1]) begin
      commit_class_reg[CW+:CW] <= frame_class[CW+:CW];
      commit_len_reg[LW+:LW]   <= frame_len_reg[LW+:LW];
    end
  end

  // entry {flush, channel, class, length}
  always @(*) begin
    if (commit_pend_reg[0]) begin
      cross_data = {1'b0, 1'b0, commit_class_reg[0+:CW], commit_len_reg[0+:LW]};
    end else if (commit_pend_reg[1]) begin
      cross_data = {1'b0, 1'b1, commit_class_reg[CW+:CW], commit_len_reg[LW+:LW]};
    end else begin
      cross_data = {
        1'b1,
        !flush_ok_0,
        {CW{1'b0}},
        {(LW - 2) {1'b0}},
        flush_ok_0 ? flush_frames_reg[0+:2] : flush_frames_reg[2+:2]
      };
    end
  end

  // The read side of the crossing is registered, because its pointer compare and word select
  // would otherwise share a cycle with the rewind records of the output buffer. Nothing leaves a
  // crossing while its read half is in reset.
  wire          cross_rd_valid;
  wire [XW-1:0] cross_rd_data;
  reg           cross_valid_reg;
  reg  [XW-1:0] cross_data_reg;

  always @(posedge clk_core) begin
    if (port_rst_core_local) begin
      cross_valid_reg <= 1'b0;
    end else begin
      cross_valid_reg <= cross_rd_valid;
    end
    cross_data_reg <= cross_rd_data;
  end

  assign m_commit_valid   = cross_valid_reg && !cross_data_reg[XW-1] && !port_rst_core_local;
  assign m_commit_channel = cross_data_reg[XW-2];
  assign m_commit_class   = cross_data_reg[LW+:CW];
  assign m_commit_len     = cross_data_reg[LW-1:0];
  assign m_flush_valid    = cross_valid_reg && cross_data_reg[XW-1] && !port_rst_core_local;
  assign m_flush_channel  = cross_data_reg[XW-2];
  assign m_flush_frames   = cross_data_reg[1:0];

  alk_async_fifo #(
      .WIDTH (XW),
      .ADDR_W(2)
  ) u_commit_cross (
      .wr_clk  (mac_clk),
      .wr_rst  (port_rst_mac_local),
      .wr_valid((commit_pend_reg != 2'b00) || flush_ok_0 || flush_ok_1),
      .wr_ready(commit_wr_ready),
      .wr_data (cross_data),
      .rd_clk  (clk_core),
      .rd_rst  (port_rst_core_local),
      .rd_valid(cross_rd_valid),
      .rd_ready(1'b1),
      .rd_data (cross_rd_data)
  );

  // egress time stamps, one record per cycle, express first
  reg  [     1:0] rec_pend_reg;
  reg  [2*RW-1:0] rec_hold_reg;
  wire            rec_take_0;
  wire            rec_take_1;

  assign rec_take_0 = rec_pend_reg[0];
  assign rec_take_1 = rec_pend_reg[1] && !rec_pend_reg[0];

  always @(posedge mac_clk) begin
    if (port_rst_mac_local) begin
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
