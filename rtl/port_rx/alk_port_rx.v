`include "alk_defs.vh"

module alk_port_rx (
    input  wire                       clk_core,
    input  wire                       rst_core,
    input  wire                       port_rst_core,
    input  wire                       mac_clk,
    input  wire                       port_rst_mac,
    input  wire                       mac_reset_busy,
    input  wire [    `ALK_TIME_W-1:0] mac_time,
    input  wire                       mac_time_valid,
    input  wire [   `ALK_STIME_W-1:0] mac_sched_ns,
    input  wire [   `ALK_EPOCH_W-1:0] mac_epoch,
    input  wire                       core_ready,
    input  wire                       s_rx_tvalid,
    output wire                       s_rx_tready,
    input  wire [    `ALK_DATA_W-1:0] s_rx_tdata,
    input  wire [    `ALK_KEEP_W-1:0] s_rx_tkeep,
    input  wire                       s_rx_tlast,
    input  wire [`ALK_RX_TUSER_W-1:0] s_rx_tuser,
    input  wire [               11:0] cfg_default_vid,
    input  wire [                2:0] cfg_default_pcp,
    input  wire [     `ALK_LEN_W-1:0] cfg_max_len,
    output wire                       m_beat_valid,
    output wire [    `ALK_DATA_W-1:0] m_beat_data,
    output wire [    `ALK_KEEP_W-1:0] m_beat_keep,
    output wire                       m_beat_last,
    output wire                       m_beat_error,
    output wire                       m_hdr_valid,
    input  wire                       m_hdr_ready,
    output wire [     `ALK_HDR_W-1:0] m_hdr_data,
    output wire                       m_tail_valid,
    input  wire                       m_tail_ready,
    output wire [    `ALK_TAIL_W-1:0] m_tail_data,
    output wire                       m_rxts_valid,
    output wire [   `ALK_TSREC_W-1:0] m_rxts_data,
    output wire                       evt_runt,
    output wire                       evt_runt_error
);

  // reset stages
  wire rst_core_local;
  wire port_rst_core_local;
  wire port_rst_mac_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk_core),
      .rst_in (rst_core),
      .rst_out(rst_core_local)
  );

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

  localparam DW = `ALK_DATA_W;
  localparam KW = `ALK_KEEP_W;
  localparam TW = `ALK_TIME_W;
  localparam SW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;

  // crossing word
  localparam WORD_KEEP = DW;
  localparam WORD_LAST = DW + KW;
  localparam WORD_ERR = WORD_LAST + 1;
  localparam WORD_EXPRESS = WORD_ERR + 1;
  localparam WORD_TS = WORD_EXPRESS + 1;
  localparam WORD_TS_VALID = WORD_TS + TW;
  localparam WORD_TSNS = WORD_TS_VALID + 1;
  localparam WORD_EPOCH = WORD_TSNS + SW;
  localparam WORD_W = WORD_EPOCH + EW;
  localparam CROSS_ADDR_W = 3;

  localparam FRAME_FIFO_ADDR_W = 3;
  localparam COUNT_W = `ALK_RX_LEN_W;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [COUNT_W-1:0] MIN_FRAME = `ALK_MIN_FRAME;
  localparam [COUNT_W-1:0] HEAD1_AT = 8;
  localparam [COUNT_W-1:0] HEAD2_AT = 16;
  localparam [COUNT_W-1:0] HEAD3_AT = 24;
  localparam [COUNT_W-1:0] UNTAGGED_END = 14;
  localparam [COUNT_W-1:0] ONE_TAG_END = 18;
  localparam [COUNT_W-1:0] TWO_TAGS_END = 22;
  localparam [COUNT_W-1:0] SEQID_BYTES = 2;
  localparam TARGET_W = 8;

  localparam [15:0] TPID_CTAG = 16'h8100;
  localparam [15:0] TPID_STAG = 16'h88A8;
  localparam [15:0] ETYPE_PTP = 16'h88F7;
  localparam [15:0] ETYPE_IPV4 = 16'h0800;
  localparam [7:0] IP_PROTO_UDP = 8'd17;
  localparam [15:0] UDP_PORT_PTP_EVENT = 16'd319;

  // MAC domain
  wire              core_ready_mac;
  wire              cross_wr_ready;
  wire              cross_push;
  wire [WORD_W-1:0] cross_wr_data;

  alk_sync_bit u_sync_core_ready (
      .clk(mac_clk),
      .d  (core_ready),
      .q  (core_ready_mac)
  );

  // ready drops in the first cycle of a reset, before it reaches the logic, and the push below is
  // the port's own transfer, so no beat is written that the port did not accept
  assign s_rx_tready = !mac_reset_busy && !port_rst_mac && !port_rst_mac_local && core_ready_mac &&
      cross_wr_ready;
  assign cross_push = s_rx_tvalid && s_rx_tready;
  assign cross_wr_data = {
    mac_epoch,
    mac_sched_ns,
    mac_time_valid,
    mac_time,
    s_rx_tuser[`ALK_RX_TUSER_EXP],
    s_rx_tuser[`ALK_RX_TUSER_ERR],
    s_rx_tlast,
    s_rx_tkeep,
    s_rx_tdata
  };

  // clock crossing
  wire              cross_rd_valid;
  wire              cross_rd_ready;
  wire [WORD_W-1:0] cross_rd_data;

  alk_async_fifo #(
      .WIDTH (WORD_W),
      .ADDR_W(CROSS_ADDR_W)
  ) u_cross (
      .wr_clk  (mac_clk),
      .wr_rst  (port_rst_mac_local),
      .wr_valid(cross_push),
      .wr_ready(cross_wr_ready),
      .wr_data (cross_wr_data),
      .rd_clk  (clk_core),
      .rd_rst  (port_rst_core_local),
      .rd_valid(cross_rd_valid),
      .rd_ready(cross_rd_ready),
      .rd_data (cross_rd_data)
  );

  // input stage
  reg           in_valid_reg;
  reg           in_first_reg;
  reg           in_last_reg;
  reg           in_error_reg;
  reg           in_abort_reg;
  reg           in_express_reg;
  reg  [DW-1:0] in_data_reg;
  reg  [KW-1:0] in_keep_reg;
  reg  [TW-1:0] in_ts_reg;
  reg           in_ts_valid_reg;
  reg  [SW-1:0] in_tsns_reg;
  reg  [EW-1:0] in_epoch_reg;
  reg           open_reg;
  wire          take_word;
  wire          abort_now;
  wire          entry_last;

  // A port reset stops reading at once and closes a frame already started with one
  // errored beat, so ibuf, fdb and psfp each still see the frame end.
  assign cross_rd_ready = !port_rst_core_local;
  assign take_word      = cross_rd_valid && !port_rst_core_local;
  assign abort_now      = port_rst_core_local && open_reg;
  assign entry_last     = abort_now || cross_rd_data[WORD_LAST];

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      in_valid_reg <= 1'b0;
      open_reg     <= 1'b0;
    end else begin
      in_valid_reg <= take_word || abort_now;
      if (take_word || abort_now) begin
        open_reg <= !entry_last;
      end
    end
  end

  always @(posedge clk_core) begin
    if (take_word || abort_now) begin
      in_first_reg <= !open_reg;
      in_last_reg  <= entry_last;
      in_abort_reg <= abort_now;
      in_error_reg   <= !abort_now && cross_rd_data[WORD_ERR];
      in_express_reg   <= cross_rd_data[WORD_EXPRESS];
      in_data_reg  <= cross_rd_data[DW-1:0];
      in_keep_reg  <= abort_now ? {KW{1'b0}} : cross_rd_data[WORD_KEEP+:KW];
      in_ts_reg    <= cross_rd_data[WORD_TS+:TW];
      in_ts_valid_reg   <= cross_rd_data[WORD_TS_VALID];
      in_tsns_reg  <= cross_rd_data[WORD_TSNS+:SW];
      in_epoch_reg <= cross_rd_data[WORD_EPOCH+:EW];
    end
  end

  // byte count
  reg     [COUNT_W-1:0] count_reg;
  reg     [        3:0] beat_bytes;
  wire    [  COUNT_W:0] total_sum;
  wire    [COUNT_W-1:0] total;
  wire    [COUNT_W-1:0] count_before;
  wire                  forward;
  wire                  runt;
  wire                  too_long;
  reg     [ `ALK_LEN_W-1:0] frame_max_len_reg;
  wire    [ `ALK_LEN_W-1:0] frame_max_len;
  integer               k;

  always @(*) begin
    beat_bytes = 4'd0;
    for (k = 0; k < KW; k = k + 1) begin
      beat_bytes = beat_bytes + {3'd0, in_keep_reg[k]};
    end
  end

  assign count_before = in_first_reg ? {COUNT_W{1'b0}} : count_reg;
  assign total_sum    = {1'b0, count_before} + {{(COUNT_W - 3) {1'b0}}, beat_bytes};
  assign total        = total_sum[COUNT_W] ? COUNT_MAX : total_sum[COUNT_W-1:0];
  // the limit of a frame is taken at its first beat, so a write of the limit never splits a frame
  assign frame_max_len = in_first_reg ? cfg_max_len : frame_max_len_reg;
  assign forward      = count_before < {{(COUNT_W - `ALK_LEN_W) {1'b0}}, frame_max_len};
  assign runt         = total < MIN_FRAME;
  assign too_long     = total > {{(COUNT_W - `ALK_LEN_W) {1'b0}}, frame_max_len};

  always @(posedge clk_core) begin
    if (in_valid_reg && in_first_reg) begin
      frame_max_len_reg <= cfg_max_len;
    end
  end

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      count_reg <= {COUNT_W{1'b0}};
    end else if (in_valid_reg) begin
      count_reg <= total;
    end
  end

  // beat output
  reg          beat_valid_reg;
  reg          beat_last_reg;
  reg          beat_error_reg;
  reg [DW-1:0] beat_data_reg;
  reg [KW-1:0] beat_keep_reg;

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= in_valid_reg && (forward || in_last_reg);
    end
  end

  always @(posedge clk_core) begin
    if (in_valid_reg) begin
      beat_last_reg  <= in_last_reg;
      beat_error_reg <= in_last_reg && (in_error_reg || in_abort_reg || runt || too_long);
      beat_data_reg  <= in_data_reg;
      beat_keep_reg  <= in_keep_reg;
    end
  end

  assign m_beat_valid = beat_valid_reg;
  assign m_beat_data  = beat_data_reg;
  assign m_beat_keep  = beat_keep_reg;
  assign m_beat_last  = beat_last_reg;
  assign m_beat_error = beat_error_reg;

  // header bytes of the frame in progress
  reg [DW-1:0] head0_reg;
  reg [DW-1:0] head1_reg;
  reg [DW-1:0] head2_reg;
  reg [DW-1:0] head3_reg;
  reg [TW-1:0] ts_reg;
  reg          ts_valid_reg;
  reg [SW-1:0] tsns_reg;
  reg [EW-1:0] epoch_reg;
  reg          express_reg;

  always @(posedge clk_core) begin
    if (in_valid_reg) begin
      if (in_first_reg) begin
        head0_reg <= in_data_reg;
        ts_reg    <= in_ts_reg;
        ts_valid_reg   <= in_ts_valid_reg;
        tsns_reg  <= in_tsns_reg;
        epoch_reg <= in_epoch_reg;
        express_reg   <= in_express_reg;
      end
      if (count_before == HEAD1_AT) begin
        head1_reg <= in_data_reg;
      end
      if (count_before == HEAD2_AT) begin
        head2_reg <= in_data_reg;
      end
      if (count_before == HEAD3_AT) begin
        head3_reg <= in_data_reg;
      end
    end
  end

  // frame status after the latest beat
  reg               seen_valid_reg;
  reg [COUNT_W-1:0] seen_reg;
  reg               end_reg;
  reg               end_error_reg;
  reg               end_runt_reg;
  reg               end_long_reg;
  reg               hdr_done_reg;
  wire              seen_runt;

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      end_reg        <= 1'b0;
      seen_valid_reg <= 1'b0;
    end else begin
      end_reg <= in_valid_reg && in_last_reg;
      if (in_valid_reg) begin
        seen_valid_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk_core) begin
    if (in_valid_reg) begin
      seen_reg      <= total;
      end_error_reg <= in_error_reg || in_abort_reg;
      end_runt_reg  <= runt;
      end_long_reg  <= too_long;
    end
  end

  assign seen_runt = seen_reg < MIN_FRAME;

  // header decode
  function [7:0] byte_of;
    input [DW-1:0] word;
    input [2:0] lane;
    begin
      byte_of = word[lane*8+:8];
    end
  endfunction

  wire [47:0] hdr_da = {
    byte_of(head0_reg, 3'd0),
    byte_of(head0_reg, 3'd1),
    byte_of(head0_reg, 3'd2),
    byte_of(head0_reg, 3'd3),
    byte_of(head0_reg, 3'd4),
    byte_of(head0_reg, 3'd5)
  };
  wire [47:0] hdr_sa = {
    byte_of(head0_reg, 3'd6),
    byte_of(head0_reg, 3'd7),
    byte_of(head1_reg, 3'd0),
    byte_of(head1_reg, 3'd1),
    byte_of(head1_reg, 3'd2),
    byte_of(head1_reg, 3'd3)
  };
  wire [15:0] field12 = {byte_of(head1_reg, 3'd4), byte_of(head1_reg, 3'd5)};
  wire [15:0] outer_tci = {byte_of(head1_reg, 3'd6), byte_of(head1_reg, 3'd7)};
  wire [15:0] field16 = {byte_of(head2_reg, 3'd0), byte_of(head2_reg, 3'd1)};
  wire [15:0] field20 = {byte_of(head2_reg, 3'd4), byte_of(head2_reg, 3'd5)};

  wire outer_tag = (field12 == TPID_CTAG) || (field12 == TPID_STAG);
  wire inner_tag = outer_tag && (field16 == TPID_CTAG);
  wire [15:0] etype = !outer_tag ? field12 : (!inner_tag ? field16 : field20);
  wire [4:0] payload_offset = !outer_tag ? 5'd14 : (!inner_tag ? 5'd18 : 5'd22);
  // each test only looks at bytes already captured
  wire hdr_complete = seen_valid_reg && (seen_reg >= UNTAGGED_END) &&
      (!outer_tag || ((seen_reg >= ONE_TAG_END) && (!inner_tag || (seen_reg >= TWO_TAGS_END))));

  wire [11:0] tag_vid = outer_tci[11:0];
  wire [11:0] hdr_vid = (outer_tag && tag_vid != 12'd0) ? tag_vid : cfg_default_vid;
  wire [2:0] hdr_pcp = outer_tag ? outer_tci[15:13] : cfg_default_pcp;
  wire hdr_dei = outer_tag && outer_tci[12];

  // header request
  wire hdr_issue;
  wire hdr_fifo_ready;
  wire [FRAME_FIFO_ADDR_W:0] hdr_fifo_count;
  reg [`ALK_HDR_W-1:0] hdr_word;

  // The request waits for byte 64, so a runt never reaches fdb or psfp and a storm of them
  // cannot outrun the lookup. The header is complete by then.
  assign hdr_issue = !hdr_done_reg && seen_valid_reg && !seen_runt;

  always @(*) begin
    hdr_word                   = {`ALK_HDR_W{1'b0}};
    hdr_word[`ALK_HDR_DA]      = hdr_da;
    hdr_word[`ALK_HDR_SA]      = hdr_sa;
    hdr_word[`ALK_HDR_VID]     = hdr_vid;
    hdr_word[`ALK_HDR_PCP]     = hdr_pcp;
    hdr_word[`ALK_HDR_DEI]     = hdr_dei;
    hdr_word[`ALK_HDR_TAGGED]  = outer_tag;
    hdr_word[`ALK_HDR_ETYPE]   = etype;
    hdr_word[`ALK_HDR_EXPRESS] = express_reg;
    hdr_word[`ALK_HDR_SHORT]   = !hdr_complete;
    hdr_word[`ALK_HDR_TS]      = ts_reg;
    hdr_word[`ALK_HDR_TSNS]    = tsns_reg;
    hdr_word[`ALK_HDR_EPOCH]   = epoch_reg;
  end

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      hdr_done_reg <= 1'b0;
    end else if (in_valid_reg && in_first_reg) begin
      hdr_done_reg <= 1'b0;
    end else if (hdr_issue) begin
      hdr_done_reg <= 1'b1;
    end
  end

  alk_fifo #(
      .WIDTH (`ALK_HDR_W),
      .ADDR_W(FRAME_FIFO_ADDR_W)
  ) u_hdr_fifo (
      .clk     (clk_core),
      .rst     (rst_core_local),
      .wr_valid(hdr_issue),
      .wr_ready(hdr_fifo_ready),
      .wr_data (hdr_word),
      .rd_valid(m_hdr_valid),
      .rd_ready(m_hdr_ready),
      .rd_data (m_hdr_data),
      .count   (hdr_fifo_count)
  );

  // PTP fields at fixed offsets from the payload
  reg [ 7:0] payload_byte0;
  reg [ 7:0] ip_proto;
  reg [12:0] ip_frag;

  always @(*) begin
    case (payload_offset)
      5'd14: begin
        payload_byte0 = byte_of(head1_reg, 3'd6);
        ip_frag       = {head2_reg[36:32], byte_of(head2_reg, 3'd5)};
        ip_proto      = byte_of(head2_reg, 3'd7);
      end
      5'd18: begin
        payload_byte0 = byte_of(head2_reg, 3'd2);
        ip_frag       = {head3_reg[4:0], byte_of(head3_reg, 3'd1)};
        ip_proto      = byte_of(head3_reg, 3'd3);
      end
      default: begin
        payload_byte0 = byte_of(head2_reg, 3'd6);
        ip_frag       = {head3_reg[36:32], byte_of(head3_reg, 3'd5)};
        ip_proto      = byte_of(head3_reg, 3'd7);
      end
    endcase
  end

  // PTP fields behind the IPv4 header, found at offsets set by IHL
  wire [3:0] ip_ihl = payload_byte0[3:0];
  wire [TARGET_W-1:0] ip_end = {3'd0, payload_offset} + {2'd0, ip_ihl, 2'd0};
  wire is_l2_ptp = (etype == ETYPE_PTP);
  reg [TARGET_W-1:0] udp_port_at_reg;
  reg [TARGET_W-1:0] msgtype_at_reg;
  reg [TARGET_W-1:0] seqid_at_reg;

  // The offsets settle two cycles after the third beat, before the fifth beat can arrive,
  // and no target lies below byte 36.
  always @(posedge clk_core) begin
    udp_port_at_reg <= ip_end + 8'd2;
    msgtype_at_reg  <= ip_end + 8'd8;
    seqid_at_reg    <= is_l2_ptp ? ({3'd0, payload_offset} + 8'd30) : (ip_end + 8'd38);
  end

  reg  [15:0] udp_port_reg;
  reg  [ 3:0] msgtype_reg;
  reg  [15:0] seqid_reg;
  wire        beat_at_udp = count_before[COUNT_W-1:3] ==
      {{(COUNT_W - TARGET_W) {1'b0}}, udp_port_at_reg[TARGET_W-1:3]};
  wire        beat_at_msgtype = count_before[COUNT_W-1:3] ==
      {{(COUNT_W - TARGET_W) {1'b0}}, msgtype_at_reg[TARGET_W-1:3]};
  wire        beat_at_seqid = count_before[COUNT_W-1:3] ==
      {{(COUNT_W - TARGET_W) {1'b0}}, seqid_at_reg[TARGET_W-1:3]};

  always @(posedge clk_core) begin
    if (in_valid_reg && !in_first_reg) begin
      if (beat_at_udp) begin
        udp_port_reg <= {
          byte_of(in_data_reg, udp_port_at_reg[2:0]),
          byte_of(in_data_reg, udp_port_at_reg[2:0] + 3'd1)
        };
      end
      if (beat_at_msgtype) begin
        msgtype_reg <= in_data_reg[msgtype_at_reg[2:0]*8+:4];
      end
      if (beat_at_seqid) begin
        seqid_reg <= {
          byte_of(in_data_reg, seqid_at_reg[2:0]), byte_of(in_data_reg, seqid_at_reg[2:0] + 3'd1)
        };
      end
    end
  end

  // event decision at the frame end
  wire seqid_seen = seen_reg >= ({{(COUNT_W - TARGET_W) {1'b0}}, seqid_at_reg} + SEQID_BYTES);
  wire l2_event = is_l2_ptp && (payload_byte0[3:0] < 4'd4);
  wire udp_event = (etype == ETYPE_IPV4) && (payload_byte0[7:4] == 4'd4) && (ip_ihl >= 4'd5) &&
      (ip_proto == IP_PROTO_UDP) && (ip_frag == 13'd0) &&
      (udp_port_reg == UDP_PORT_PTP_EVENT);
  wire ptp_event = hdr_complete && seqid_seen && (l2_event || udp_event);
  wire [3:0] ptp_msgtype = is_l2_ptp ? payload_byte0[3:0] : msgtype_reg;

  // tail report
  wire tail_fifo_ready;
  wire [FRAME_FIFO_ADDR_W:0] tail_fifo_count;
  reg [`ALK_TAIL_W-1:0] tail_word;
  wire frame_good;

  always @(*) begin
    tail_word = {`ALK_TAIL_W{1'b0}};
    tail_word[`ALK_TAIL_LEN] = seen_reg;
    tail_word[`ALK_TAIL_ERR] = end_error_reg;
    tail_word[`ALK_TAIL_RUNT] = end_runt_reg;
    tail_word[`ALK_TAIL_LONG] = end_long_reg;
    tail_word[`ALK_TAIL_PTP] = ptp_event;
    tail_word[`ALK_TAIL_MSGTYPE] = ptp_event ? ptp_msgtype : 4'd0;
    tail_word[`ALK_TAIL_SEQID] = ptp_event ? seqid_reg : 16'd0;
  end

  // runts end here, counted by their own event; the error flag ranks above the length as in a verdict
  wire tail_push = end_reg && !end_runt_reg;
  reg  runt_pulse_reg;
  reg  runt_error_reg;

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      runt_pulse_reg <= 1'b0;
    end else begin
      runt_pulse_reg <= end_reg && end_runt_reg;
    end
  end

  always @(posedge clk_core) begin
    if (end_reg) begin
      runt_error_reg <= end_error_reg;
    end
  end

  assign evt_runt       = runt_pulse_reg;
  assign evt_runt_error = runt_error_reg;

  alk_fifo #(
      .WIDTH (`ALK_TAIL_W),
      .ADDR_W(FRAME_FIFO_ADDR_W)
  ) u_tail_fifo (
      .clk     (clk_core),
      .rst     (rst_core_local),
      .wr_valid(tail_push),
      .wr_ready(tail_fifo_ready),
      .wr_data (tail_word),
      .rd_valid(m_tail_valid),
      .rd_ready(m_tail_ready),
      .rd_data (m_tail_data),
      .count   (tail_fifo_count)
  );

  // rx time stamp record
  reg                    rxts_valid_reg;
  reg [`ALK_TSREC_W-1:0] rxts_data_reg;

  // A record stamped by a replica that is not locked carries no usable time, so it is not sent.
  assign frame_good = !end_error_reg && !end_runt_reg && !end_long_reg;

  always @(posedge clk_core) begin
    if (rst_core_local) begin
      rxts_valid_reg <= 1'b0;
    end else begin
      rxts_valid_reg <= end_reg && frame_good && ptp_event && ts_valid_reg;
    end
  end

  always @(posedge clk_core) begin
    if (end_reg) begin
      rxts_data_reg[`ALK_TSREC_TIME]    <= ts_reg;
      rxts_data_reg[`ALK_TSREC_MSGTYPE] <= ptp_msgtype;
      rxts_data_reg[`ALK_TSREC_SEQID]   <= seqid_reg;
    end
  end

  // fifo status is watched by the bound checker only
  wire unused_fifo_status = &{1'b0, hdr_fifo_ready, hdr_fifo_count, tail_fifo_ready, tail_fifo_count};

  assign m_rxts_valid = rxts_valid_reg;
  assign m_rxts_data  = rxts_data_reg;

endmodule
