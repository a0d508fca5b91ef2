`include "alk_defs.vh"

module alk_port_tx_chan (
    // core side
    input  wire                    clk_core,
    input  wire                    port_rst_core,
    input  wire                    s_valid,
    output wire                    s_ready,
    input  wire [ `ALK_DATA_W-1:0] s_data,
    input  wire [ `ALK_KEEP_W-1:0] s_keep,
    input  wire                    s_last,
    input  wire [  `ALK_TXU_W-1:0] s_user,
    // MAC side
    input  wire                    mac_clk,
    input  wire                    port_rst_mac,
    input  wire                    launch,
    input  wire                    flush,
    input  wire [             1:0] flush_frames,
    output wire                    head_ready,
    output wire                    frame_done,
    output wire                    busy,
    output wire                    m_tvalid,
    input  wire                    m_tready,
    output wire [ `ALK_DATA_W-1:0] m_tdata,
    output wire [ `ALK_KEEP_W-1:0] m_tkeep,
    output wire                    m_tlast,
    output wire                    first_accept,
    output wire                    first_waiting,
    output wire [`ALK_CLASS_W-1:0] frame_class,
    output wire                    frame_ptp
);

  localparam DW = `ALK_DATA_W;
  localparam KW = `ALK_KEEP_W;
  localparam UW = `ALK_TXU_W;
  localparam BEAT_W = DW + KW + 1 + UW;
  localparam DATA_ADDR_W = 5;
  localparam TOKEN_ADDR_W = 3;
  localparam TOKEN_DELAY = 4;
  localparam FRAME_W = 5;
  localparam [FRAME_W-1:0] FLUSH_SPAN = 8;

  // Beats from obuf pass a queue of two registers, so s_ready comes from flops, because obuf selects
  // its beat from s_ready within the cycle. A beat goes straight on while the queue is empty, which
  // keeps the latency of the channel, and waits in the queue while the crossing cannot take it.
  reg  [BEAT_W-1:0] slot_reg       [0:1];
  reg               slot_write_reg;
  reg               slot_read_reg;
  reg  [       1:0] slot_count_reg;
  wire              take;
  wire              in_valid;
  wire [BEAT_W-1:0] in_beat;
  wire              in_last;
  wire              in_ready;
  wire              in_take;
  wire              queue_empty;
  wire              enqueue;
  wire              dequeue;

  assign s_ready = !port_rst_core && (slot_count_reg != 2'd2);
  assign take = s_valid && s_ready;
  assign queue_empty = slot_count_reg == 2'd0;
  assign in_valid = !queue_empty || take;
  assign in_beat = queue_empty ? {s_user, s_last, s_keep, s_data} : slot_reg[slot_read_reg];
  assign in_last = in_beat[DW+KW];
  assign in_take = in_valid && in_ready;
  assign enqueue = take && !(queue_empty && in_take);
  assign dequeue = in_take && !queue_empty;

  always @(posedge clk_core) begin
    if (port_rst_core) begin
      slot_write_reg <= 1'b0;
      slot_read_reg  <= 1'b0;
      slot_count_reg <= 2'd0;
    end else begin
      if (enqueue) begin
        slot_write_reg <= !slot_write_reg;
      end
      if (dequeue) begin
        slot_read_reg <= !slot_read_reg;
      end
      slot_count_reg <= slot_count_reg + {1'b0, enqueue} - {1'b0, dequeue};
    end
  end

  always @(posedge clk_core) begin
    if (enqueue) begin
      slot_reg[slot_write_reg] <= {s_user, s_last, s_keep, s_data};
    end
  end

  // core side: beats into the crossing, and a token once the frame cannot underrun
  wire                   data_wr_ready;
  wire                   push;
  wire                   push_last;
  wire [     BEAT_W-1:0] push_data;
  reg  [            2:0] beat_count_reg;
  reg                    token_sent_reg;
  reg  [TOKEN_DELAY-1:0] token_delay_reg;
  wire                   token_now;

  // flushed frames seen from the core: the frames from drop_low up to drop_next were flushed, and
  // the beats of such a frame still coming from obuf are discarded here except its last one
  wire [    FRAME_W-1:0] drop_low;
  wire [    FRAME_W-1:0] drop_next;
  reg  [    FRAME_W-1:0] write_frame_reg;
  wire [    FRAME_W-1:0] write_frame_next;
  reg                    last_pend_reg;
  reg                    discard_reg;

  // The range is used a core cycle after it arrives, and the discard flag is formed a cycle ahead
  // from the next frame number, so it comes from a flop.
  assign write_frame_next = port_rst_core ? {FRAME_W{1'b0}} :
      write_frame_reg + {{(FRAME_W - 1) {1'b0}}, in_take && in_last};

  always @(posedge clk_core) begin
    discard_reg <= (write_frame_next - drop_low) < (drop_next - drop_low);
  end

  assign in_ready = !port_rst_core && !last_pend_reg && (discard_reg || data_wr_ready);
  assign push = (in_take && !discard_reg) || (last_pend_reg && data_wr_ready);
  assign push_last = last_pend_reg || in_last;
  assign push_data = last_pend_reg ? {{UW{1'b0}}, 1'b1, {(KW + DW) {1'b0}}} : in_beat;
  assign token_now = push && !token_sent_reg && (push_last || (beat_count_reg == 3'd7));

  always @(posedge clk_core) begin
    if (port_rst_core) begin
      last_pend_reg <= 1'b0;
    end else begin
      if (in_take && discard_reg && in_last) begin
        last_pend_reg <= 1'b1;
      end else if (data_wr_ready) begin
        last_pend_reg <= 1'b0;
      end
    end
    write_frame_reg <= write_frame_next;
  end

  always @(posedge clk_core) begin
    if (port_rst_core) begin
      beat_count_reg  <= 3'd0;
      token_sent_reg  <= 1'b0;
      token_delay_reg <= {TOKEN_DELAY{1'b0}};
    end else begin
      if (push) begin
        if (push_last) begin
          beat_count_reg <= 3'd0;
          token_sent_reg <= 1'b0;
        end else begin
          if (beat_count_reg != 3'd7) begin
            beat_count_reg <= beat_count_reg + 3'd1;
          end
          if (token_now) begin
            token_sent_reg <= 1'b1;
          end
        end
      end
      // the token trails its beat by a few core cycles, so the MAC side never sees the token
      // before the data pointer, whatever the synchronizers resolve
      token_delay_reg <= {token_delay_reg[TOKEN_DELAY-2:0], token_now};
    end
  end

  wire              data_rd_valid;
  wire              pop;
  wire [BEAT_W-1:0] data_rd_data;
  wire              token_rd_valid;
  wire              token_drop;
  /* verilator lint_off UNUSEDSIGNAL */
  // a token carries only its presence, and its queue never fills, which the checker asserts
  wire              token_rd_data;
  wire              token_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  alk_async_fifo #(
      .WIDTH (BEAT_W),
      .ADDR_W(DATA_ADDR_W)
  ) u_data (
      .wr_clk  (clk_core),
      .wr_rst  (port_rst_core),
      .wr_valid(push),
      .wr_ready(data_wr_ready),
      .wr_data (push_data),
      .rd_clk  (mac_clk),
      .rd_rst  (port_rst_mac),
      .rd_valid(data_rd_valid),
      .rd_ready(pop),
      .rd_data (data_rd_data)
  );

  alk_async_fifo #(
      .WIDTH (1),
      .ADDR_W(TOKEN_ADDR_W)
  ) u_token (
      .wr_clk  (clk_core),
      .wr_rst  (port_rst_core),
      .wr_valid(token_delay_reg[TOKEN_DELAY-1]),
      .wr_ready(token_wr_ready),
      .wr_data (1'b1),
      .rd_clk  (mac_clk),
      .rd_rst  (port_rst_mac),
      .rd_valid(token_rd_valid),
      .rd_ready(launch || token_drop),
      .rd_data (token_rd_data)
  );

  // flushed frames: their beats and tokens are taken and dropped as they arrive, and no frame
  // launches before they are gone, since its beats queue behind theirs
  reg  [2:0] drop_frames_reg;
  reg  [2:0] drop_tokens_reg;
  wire       drop_beat;
  wire       drop_last;

  assign token_drop = (drop_tokens_reg != 3'd0) && token_rd_valid;
  assign head_ready = token_rd_valid && (drop_tokens_reg == 3'd0) && (drop_frames_reg == 3'd0);
  assign drop_last  = drop_beat && data_rd_data[DW+KW];

  always @(posedge mac_clk) begin
    if (port_rst_mac) begin
      drop_frames_reg <= 3'd0;
      drop_tokens_reg <= 3'd0;
    end else begin
      drop_frames_reg <= drop_frames_reg + (flush ? {1'b0, flush_frames} : 3'd0)
          - {2'd0, drop_last};
      drop_tokens_reg <= drop_tokens_reg + (flush ? {1'b0, flush_frames} : 3'd0)
          - {2'd0, token_drop};
    end
  end

  // Frames of the channel are numbered in the order obuf sends them. Every frame is either launched
  // or flushed, so the flushed frames not yet passed by a launch are those from frame_low_reg up
  // to frame_next_reg. Their beats are mostly still on the way while a preempted frame is held, so
  // the range goes to the core side, which then discards them at the core rate. A stale range only
  // names frames that were flushed, so the discard is safe at any delay.
  //
  // A run of flushes with no launch between can be any length, so the range keeps only its newest
  // FLUSH_SPAN frames and never wraps. obuf accepts a fetch only while no frame of the channel is
  // being read, so every frame cut off has already passed the core side.
  reg  [FRAME_W-1:0] frame_low_reg;
  reg  [FRAME_W-1:0] frame_next_reg;
  reg  [FRAME_W-1:0] range_sent_low_reg;
  reg  [FRAME_W-1:0] range_sent_next_reg;
  wire [FRAME_W-1:0] flush_next;
  wire [FRAME_W-1:0] flush_span;
  wire               range_ready;
  wire               range_send;

  assign flush_next = frame_next_reg + {{(FRAME_W - 2) {1'b0}}, flush_frames};
  assign flush_span = flush_next - frame_low_reg;

  assign range_send = range_ready
      && ((range_sent_low_reg != frame_low_reg) || (range_sent_next_reg != frame_next_reg));

  always @(posedge mac_clk) begin
    if (port_rst_mac) begin
      frame_low_reg       <= {FRAME_W{1'b0}};
      frame_next_reg      <= {FRAME_W{1'b0}};
      range_sent_low_reg  <= {FRAME_W{1'b0}};
      range_sent_next_reg <= {FRAME_W{1'b0}};
    end else begin
      if (launch) begin
        frame_low_reg  <= frame_next_reg + {{(FRAME_W - 1) {1'b0}}, 1'b1};
        frame_next_reg <= frame_next_reg + {{(FRAME_W - 1) {1'b0}}, 1'b1};
      end else if (flush) begin
        frame_next_reg <= flush_next;
        if (flush_span > FLUSH_SPAN) begin
          frame_low_reg <= flush_next - FLUSH_SPAN;
        end
      end
      if (range_send) begin
        range_sent_low_reg  <= frame_low_reg;
        range_sent_next_reg <= frame_next_reg;
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the range is a level, its arrival pulse is not needed
  wire range_arrived;
  /* verilator lint_on UNUSEDSIGNAL */

  alk_cdc_bundle #(
      .WIDTH(2 * FRAME_W)
  ) u_range_cross (
      .src_clk  (mac_clk),
      .src_rst  (port_rst_mac),
      .src_valid(range_send),
      .src_ready(range_ready),
      .src_data ({frame_low_reg, frame_next_reg}),
      .dst_clk  (clk_core),
      .dst_rst  (port_rst_core),
      .dst_valid(range_arrived),
      .dst_data ({drop_low, drop_next})
  );

  // MAC side: one output register, reloaded on every accepted beat from launch to the last beat
  reg           sending_reg;
  reg           first_pend_reg;
  reg           out_valid_reg;
  reg           out_first_reg;
  reg  [DW-1:0] out_data_reg;
  reg  [KW-1:0] out_keep_reg;
  reg           out_last_reg;
  reg  [UW-1:0] out_user_reg;
  wire          accept;
  wire          load;

  assign accept = out_valid_reg && m_tready;
  assign load = (launch || sending_reg) && (!out_valid_reg || m_tready);
  assign drop_beat = (drop_frames_reg != 3'd0) && data_rd_valid && !sending_reg && !launch;
  assign pop = (load && data_rd_valid) || drop_beat;

  always @(posedge mac_clk) begin
    if (port_rst_mac) begin
      sending_reg    <= 1'b0;
      first_pend_reg <= 1'b0;
      out_valid_reg  <= 1'b0;
      out_first_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else begin
      if (load) begin
        out_valid_reg <= data_rd_valid;
        if (data_rd_valid) begin
          out_first_reg  <= launch || first_pend_reg;
          first_pend_reg <= 1'b0;
          out_last_reg   <= data_rd_data[DW+KW];
          sending_reg    <= !data_rd_data[DW+KW];
        end else begin
          first_pend_reg <= launch || first_pend_reg;
          sending_reg    <= 1'b1;
        end
      end else if (accept) begin
        out_valid_reg <= 1'b0;
      end
    end
  end

  // a dropped beat never reaches the output register, which may still hold the last beat of the
  // frame on the wire
  always @(posedge mac_clk) begin
    if (load && data_rd_valid) begin
      out_data_reg <= data_rd_data[DW-1:0];
      out_keep_reg <= data_rd_data[DW+:KW];
      out_user_reg <= data_rd_data[DW+KW+1+:UW];
    end
  end

  assign m_tvalid      = out_valid_reg;
  assign m_tdata       = out_data_reg;
  assign m_tkeep       = out_keep_reg;
  assign m_tlast       = out_last_reg;
  assign frame_done    = accept && out_last_reg;
  assign busy          = launch || sending_reg || out_valid_reg;
  assign first_accept  = accept && out_first_reg;
  assign first_waiting = launch || first_pend_reg || (out_valid_reg && out_first_reg);
  assign frame_class   = out_user_reg[`ALK_TXU_CLASS];
  assign frame_ptp     = out_user_reg[`ALK_TXU_PTP];

  /* verilator lint_off UNUSEDSIGNAL */
  // the first flag of the sideband is only compared with the launch by the checker
  wire user_first = out_user_reg[`ALK_TXU_FIRST];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
