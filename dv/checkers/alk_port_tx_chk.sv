module alk_port_tx_chan_chk (
    input logic        clk_core,
    input logic        port_rst_core,
    input logic        s_ready,
    input logic        mac_clk,
    input logic        port_rst_mac,
    input logic        launch,
    input logic        head_ready,
    input logic        busy,
    input logic        frame_done,
    input logic        m_tvalid,
    input logic        m_tready,
    input logic [63:0] m_tdata,
    input logic [7:0]  m_tkeep,
    input logic        m_tlast,
    input logic        first_accept,
    input logic        user_first,
    input logic        token_wr_valid,
    input logic        token_wr_ready,
    input logic        flush,
    input logic        drop_beat,
    input logic [2:0]  drop_frames_reg,
    input logic [2:0]  drop_tokens_reg,
    input logic [1:0]  flush_frames,
    input logic        s_valid,
    input logic        in_valid,
    input logic        in_ready,
    input logic        in_last,
    input logic        intake_full,
    input logic        discard,
    input logic        last_pend_reg,
    input logic        data_wr_ready,
    input logic [4:0]  write_frame_reg,
    input logic        range_send,
    input logic        range_load,
    input logic        range_sent_clear,
    input logic        range_clear,
    input logic [4:0]  drop_low,
    input logic [4:0]  drop_next
);

  // frame numbers the MAC side flushed; a number is cleared when a launch reuses it
  logic [15:0] flushed_frames;
  logic [3:0]  frame_count;

  always_ff @(posedge mac_clk) begin
    if (port_rst_mac) begin
      flushed_frames <= '0;
      frame_count    <= '0;
    end else if (launch) begin
      flushed_frames[frame_count] <= 1'b0;
      frame_count <= frame_count + 4'd1;
    end else if (flush) begin
      for (int i = 0; i < 3; i++) if (i < flush_frames) flushed_frames[4'(frame_count + i)] <= 1'b1;
      frame_count <= frame_count + 4'(flush_frames);
    end
  end

  // the core side discards only beats of flushed frames, and keeps their last beat
  a_discard_flushed :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      in_valid && in_ready && discard |-> flushed_frames[write_frame_reg[3:0]])
  else $error("beat of a frame that was not flushed discarded at the core side");

  a_pend_blocks_intake :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0) last_pend_reg |-> !in_ready)
  else $error("beat taken while the last beat of a discarded frame waits");

  a_pend_pushed :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      last_pend_reg && data_wr_ready |=> !last_pend_reg)
  else $error("last beat of a discarded frame not pushed with room in the queue");

  a_discard_last_kept :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      in_valid && in_ready && discard && in_last |=> last_pend_reg)
  else $error("last beat of a discarded frame lost");

  // Frame numbers without wrap: the MAC side's launched and flushed frames, the range as the bundle
  // holds it at each end, and the frames the core has taken. The copies load and clear on the
  // bundle's own conditions, which are not its ports' resets. low_count keeps the newest 8 frames
  // of the range, as the channel does, and full_low_count the whole range.
  localparam int FlushSpan = 8;

  logic [31:0] low_count;
  logic [31:0] full_low_count;
  logic [31:0] next_count;
  logic [31:0] sent_low_count;
  logic [31:0] sent_full_low_count;
  logic [31:0] sent_next_count;
  logic [31:0] core_low_count;
  logic [31:0] core_full_low_count;
  logic [31:0] core_next_count;
  logic [31:0] write_count;
  logic [31:0] flush_next_count;

  assign flush_next_count = next_count + 32'(flush_frames);

  always_ff @(posedge mac_clk) begin
    if (port_rst_mac) begin
      low_count      <= '0;
      full_low_count <= '0;
      next_count     <= '0;
    end else if (launch) begin
      low_count      <= next_count + 32'd1;
      full_low_count <= next_count + 32'd1;
      next_count     <= next_count + 32'd1;
    end else if (flush) begin
      if (flush_next_count - low_count > FlushSpan) low_count <= flush_next_count - FlushSpan;
      next_count <= flush_next_count;
    end
    if (port_rst_mac && range_sent_clear) begin
      sent_low_count      <= '0;
      sent_full_low_count <= '0;
      sent_next_count     <= '0;
    end else if (range_send) begin
      sent_low_count      <= low_count;
      sent_full_low_count <= full_low_count;
      sent_next_count     <= next_count;
    end
  end

  always_ff @(posedge clk_core) begin
    if (port_rst_core) begin
      write_count <= '0;
    end else if (in_valid && in_ready && in_last) begin
      write_count <= write_count + 32'd1;
    end
    if (port_rst_core && range_clear) begin
      core_low_count      <= '0;
      core_full_low_count <= '0;
      core_next_count     <= '0;
    end else if (!port_rst_core && range_load) begin
      core_low_count      <= sent_low_count;
      core_full_low_count <= sent_full_low_count;
      core_next_count     <= sent_next_count;
    end
  end

  // the discard uses the range a core cycle after it arrives
  logic [31:0] used_low_count;
  logic [31:0] used_full_low_count;
  logic [31:0] used_next_count;

  always_ff @(posedge clk_core) begin
    used_low_count      <= core_low_count;
    used_full_low_count <= core_full_low_count;
    used_next_count     <= core_next_count;
  end

  a_range_numbers :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      drop_low == core_low_count[4:0] && drop_next == core_next_count[4:0]
      && write_frame_reg == write_count[4:0])
  else $error("frame numbers of the discard differ from their unwrapped count");

  // The discard compares 5-bit frame numbers, which is exact only while the range holds fewer than
  // 32 frames and the frame taken lies less than 32 frames after its start and at most 32 before
  // its end.
  a_range_window :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      core_next_count != core_low_count |->
      int'(core_next_count - core_low_count) < 32
      && int'(write_count - core_low_count) < 32
      && int'(core_next_count - write_count) <= 32)
  else $error("32 or more frames passed while a flushed range was in flight");

  // Every beat taken of a frame in the whole range is discarded, and no other. This holds only if
  // the frames that the span cut off had passed the core side before the range arrived.
  a_discard_exact :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      in_valid && in_ready |->
      discard == (write_count >= used_full_low_count && write_count < used_next_count))
  else $error("discard differs from the whole flushed range");

  c_range_cut :
  cover property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      core_low_count != core_full_low_count);

  c_range_discard :
  cover property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      in_valid && in_ready && discard && used_next_count != used_low_count);

  logic in_frame;

  always_ff @(posedge mac_clk) begin
    if (port_rst_mac) in_frame <= 1'b0;
    else if (m_tvalid && m_tready) in_frame <= !m_tlast;
  end

  // AXI4-Stream master
  a_tvalid_held :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) m_tvalid && !m_tready |=> m_tvalid)
  else $error("tvalid dropped before tready");

  a_payload_stable :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      m_tvalid && !m_tready |=> $stable(m_tdata) && $stable(m_tkeep) && $stable(m_tlast))
  else $error("payload changed while waiting for tready");

  a_no_gap :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) in_frame |-> m_tvalid)
  else $error("gap inside a frame");

  a_keep_full :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) m_tvalid && !m_tlast |-> m_tkeep == 8'hff)
  else $error("partial keep before the last beat");

  a_keep_contiguous :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      m_tvalid && m_tlast |-> m_tkeep != 8'h00 && ((m_tkeep + 8'h01) & m_tkeep) == 8'h00)
  else $error("last keep not contiguous from byte 0");

  a_quiet_in_reset :
  assert property (@(posedge mac_clk) port_rst_mac |=> !m_tvalid)
  else $error("beat offered during port reset");

  // framing against the launcher
  a_launch_head_ready :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) launch |-> head_ready && !in_frame)
  else $error("launch without a frame ready, or inside a frame");

  a_first_is_frame_start :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) first_accept |-> user_first && !in_frame)
  else $error("first beat after launch is not the start of a frame");

  a_done_while_busy :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) frame_done |-> busy)
  else $error("frame done outside a busy channel");

  // flushed frames are dropped whole, and nothing launches before they are gone
  a_drop_bound :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      drop_frames_reg <= 3'd4 && drop_tokens_reg <= 3'd4)
  else $error("more flushed frames pending than the channel can hold");

  // a flush may come while a frame is on the wire, and its beats are dropped only after that
  // frame's last beat has left
  a_flush_not_launch :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) flush |-> !launch)
  else $error("flush and launch in one cycle");

  a_drop_after_frame :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      drop_beat |-> !in_frame || (m_tvalid && m_tlast))
  else $error("flushed beat dropped before the frame on the wire left the queue");

  a_no_launch_dropping :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      launch |-> drop_frames_reg == 3'd0 && drop_tokens_reg == 3'd0)
  else $error("launch while flushed frames are still in the channel");

  // intake queue of two registers: the port's ready is low while both are full, and a held beat
  // stays until it moves on
  a_intake_full_not_ready :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0) intake_full |-> !s_ready)
  else $error("beat offered room while both intake registers are full");

  a_held_beat_stays :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      in_valid && !in_ready |=> in_valid)
  else $error("beat in the intake queue lost before it was taken");

  c_intake_full :
  cover property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0) intake_full && s_valid);

  a_no_intake_in_reset :
  assert property (@(posedge clk_core) port_rst_core |-> !s_ready)
  else $error("beat accepted from obuf during port reset");

  // crossing: a token is never dropped
  a_token_room :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0) token_wr_valid |-> token_wr_ready)
  else $error("channel token queue full");

endmodule

module alk_port_tx_chk (
    input logic       mac_clk,
    input logic       port_rst_mac,
    input logic [1:0] first_accept,
    input logic [1:0] commit_pend_reg,
    input logic       commit_take_0,
    input logic       commit_take_1,
    input logic [1:0] rec_valid,
    input logic [1:0] rec_pend_reg,
    input logic       rec_take_0,
    input logic       rec_take_1,
    input logic [1:0] flush,
    input logic [1:0] flush_pend_reg,
    input logic       flush_take_0,
    input logic       flush_take_1,
    input logic [1:0] first_waiting,
    input logic [1:0] launch
);

  // commits and records are held until taken, never overwritten
  a_commit_0_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      first_accept[0] |-> !commit_pend_reg[0] || commit_take_0)
  else $error("express commit overwritten before it crossed");

  a_commit_1_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      first_accept[1] |-> !commit_pend_reg[1] || commit_take_1)
  else $error("preemptable commit overwritten before it crossed");

  a_flush_0_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      flush[0] |-> !flush_pend_reg[0] || flush_take_0)
  else $error("express flush overwritten before it crossed");

  a_flush_1_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      flush[1] |-> !flush_pend_reg[1] || flush_take_1)
  else $error("preemptable flush overwritten before it crossed");

  // obuf returns the oldest frames without a commit, so a launched frame commits first
  a_flush_after_commit :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      (flush_take_0 |-> !first_waiting[0]) and (flush_take_1 |-> !first_waiting[1]))
  else $error("flush crossed ahead of the commit of a launched frame");

  a_flush_not_launch :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0) (flush & launch) == 2'b00)
  else $error("flush and launch of one channel in one cycle");

  a_record_0_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      rec_valid[0] |-> !rec_pend_reg[0] || rec_take_0)
  else $error("express time stamp overwritten");

  a_record_1_kept :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      rec_valid[1] |-> !rec_pend_reg[1] || rec_take_1)
  else $error("preemptable time stamp overwritten");

endmodule

bind alk_port_tx_chan alk_port_tx_chan_chk u_chk (
    .clk_core      (clk_core),
    .port_rst_core (port_rst_core),
    .s_ready       (s_ready),
    .mac_clk       (mac_clk),
    .port_rst_mac  (port_rst_mac),
    .launch        (launch),
    .head_ready    (head_ready),
    .busy          (busy),
    .frame_done    (frame_done),
    .m_tvalid      (m_tvalid),
    .m_tready      (m_tready),
    .m_tdata       (m_tdata),
    .m_tkeep       (m_tkeep),
    .m_tlast       (m_tlast),
    .first_accept  (first_accept),
    .user_first    (user_first),
    .token_wr_valid(token_delay_reg[TOKEN_DELAY-1]),
    .token_wr_ready(token_wr_ready),
    .flush         (flush),
    .drop_beat     (drop_beat),
    .drop_frames_reg(drop_frames_reg),
    .drop_tokens_reg(drop_tokens_reg),
    .flush_frames  (flush_frames),
    .s_valid       (s_valid),
    .in_valid      (in_valid),
    .in_ready      (in_ready),
    .in_last       (in_last),
    .intake_full    (slot_count_reg == 2'd2),
    .discard       (discard_reg),
    .last_pend_reg (last_pend_reg),
    .data_wr_ready (data_wr_ready),
    .write_frame_reg(write_frame_reg),
    .range_send    (range_send),
    .range_load    (u_range_cross.req_sync != u_range_cross.ack_reg),
    .range_sent_clear(u_range_cross.dst_rst_at_src),
    .range_clear   (u_range_cross.src_rst_at_dst),
    .drop_low      (drop_low),
    .drop_next     (drop_next)
);

bind alk_port_tx alk_port_tx_chk u_chk (
    .*,
    .port_rst_mac(port_rst_mac_local)
);

// commits and flushes, counted where they leave for the output buffer
bind alk_port_tx alk_drain_chk u_drain_chk (
    .clk_core(clk_core),
    .core_rst(port_rst_core_local),
    .mac_clk (mac_clk),
    .mac_rst (port_rst_mac_local),
    .push    (((commit_pend_reg != 2'b00) || flush_ok_0 || flush_ok_1) && commit_wr_ready),
    .take    (m_commit_valid || m_flush_valid)
);
