`include "alk_defs.vh"

module alk_port_rx_chk (
    input logic         clk_core,
    input logic         rst_core,
    input logic         port_rst_core,
    input logic         mac_clk,
    input logic         port_rst_mac,
    input logic         core_ready_mac,
    input logic         s_rx_tvalid,
    input logic         s_rx_tready,
    input logic [  7:0] s_rx_tkeep,
    input logic         s_rx_tlast,
    input logic         cross_wr_ready,
    input logic         m_beat_valid,
    input logic [  7:0] m_beat_keep,
    input logic         m_beat_last,
    input logic         m_beat_error,
    input logic         m_hdr_valid,
    input logic         m_hdr_ready,
    input logic [274:0] m_hdr_data,
    input logic         m_tail_valid,
    input logic         m_tail_ready,
    input logic [`ALK_TAIL_W-1:0] m_tail_data,
    input logic         hdr_issue,
    input logic         hdr_fifo_ready,
    input logic         hdr_done_reg,
    input logic         end_reg,
    input logic         end_runt_reg,
    input logic         tail_push,
    input logic         evt_runt,
    input logic         tail_fifo_ready
);

  // headers sent less tails written, never more than the frame in progress; runts have neither
  logic [1:0] hdr_ahead_reg;

  always_ff @(posedge clk_core) begin
    if (rst_core) begin
      hdr_ahead_reg <= 2'd0;
    end else begin
      hdr_ahead_reg <= hdr_ahead_reg + hdr_issue - tail_push;
    end
  end

  a_one_header_per_frame :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      (hdr_ahead_reg + hdr_issue - tail_push) inside {2'd0, 2'd1});

  // mac side
  a_no_ready_in_reset :
  assert property (@(posedge mac_clk) port_rst_mac |-> !s_rx_tready);

  // the MAC keeps the byte order the parser relies on
  a_mac_keep_full_inside :
  assert property (@(posedge mac_clk) s_rx_tvalid && s_rx_tready && !s_rx_tlast |-> s_rx_tkeep == 8'hff);

  a_mac_keep_contiguous :
  assert property (@(posedge mac_clk) s_rx_tvalid && s_rx_tready |->
      s_rx_tkeep != 8'h00 && ((s_rx_tkeep + 8'h01) & s_rx_tkeep) == 8'h00);

  // the crossing drains faster than the MAC fills it
  a_never_backpressure :
  assert property (@(posedge mac_clk) !port_rst_mac && core_ready_mac |-> cross_wr_ready);

  // core side
  a_hdr_fifo_no_overflow :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) hdr_issue |-> hdr_fifo_ready);

  a_tail_fifo_no_overflow :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) tail_push |-> tail_fifo_ready);

  // a runt ends with its own event and leaves no tail
  a_runt_no_tail :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      end_reg && end_runt_reg |-> !tail_push ##1 evt_runt);

  a_runt_event_only_for_runts :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      evt_runt |-> $past(end_reg && end_runt_reg));

  a_hdr_stable :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      m_hdr_valid && !m_hdr_ready |=> m_hdr_valid && $stable(
      m_hdr_data
  ));

  a_tail_stable :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      m_tail_valid && !m_tail_ready |=> m_tail_valid && $stable(
      m_tail_data
  ));

  a_error_on_last :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      m_beat_valid && m_beat_error |-> m_beat_last);

  a_full_keep_inside :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      m_beat_valid && !m_beat_last |-> m_beat_keep == 8'hff);

  // a frame cut by a port reset is closed within three cycles, then the port stays quiet
  a_quiet_in_reset :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      port_rst_core [* 4] |-> !m_beat_valid);

endmodule

bind alk_port_rx alk_port_rx_chk u_port_rx_chk (
    .clk_core       (clk_core),
    .rst_core       (rst_core_local),
    .port_rst_core  (port_rst_core_local),
    .mac_clk        (mac_clk),
    .port_rst_mac   (port_rst_mac_local),
    .core_ready_mac (core_ready_mac),
    .s_rx_tvalid    (s_rx_tvalid),
    .s_rx_tready    (s_rx_tready),
    .s_rx_tkeep     (s_rx_tkeep),
    .s_rx_tlast     (s_rx_tlast),
    .cross_wr_ready (cross_wr_ready),
    .m_beat_valid   (m_beat_valid),
    .m_beat_keep    (m_beat_keep),
    .m_beat_last    (m_beat_last),
    .m_beat_error   (m_beat_error),
    .m_hdr_valid    (m_hdr_valid),
    .m_hdr_ready    (m_hdr_ready),
    .m_hdr_data     (m_hdr_data),
    .m_tail_valid   (m_tail_valid),
    .m_tail_ready   (m_tail_ready),
    .m_tail_data    (m_tail_data),
    .hdr_issue      (hdr_issue),
    .hdr_fifo_ready (hdr_fifo_ready),
    .hdr_done_reg   (hdr_done_reg),
    .end_reg        (end_reg),
    .end_runt_reg   (end_runt_reg),
    .tail_push      (tail_push),
    .evt_runt       (evt_runt),
    .tail_fifo_ready(tail_fifo_ready)
);

bind alk_port_rx alk_drain_chk u_drain_chk (
    .clk_core(clk_core),
    .core_rst(port_rst_core_local),
    .mac_clk (mac_clk),
    .mac_rst (port_rst_mac_local),
    .push    (cross_push),
    .take    (take_word)
);
