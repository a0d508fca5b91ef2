`include "alk_defs.vh"

module alk_obuf #(
    parameter NUM_PORTS = 16
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   port_rst,
    input  wire [                `ALK_SLOT_W-1:0] slot_phase,
    input  wire                                   s_cell_valid,
    input  wire                                   s_cell_first,
    input  wire [                `ALK_DATA_W-1:0] s_cell_data,
    // drop eligibility and the spare header bits have no use past the fabric
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                  `ALK_CH_W-1:0] s_cell_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [           `ALK_NUM_CLASSES-1:0] ready,
    input  wire                                   s_fetch_valid,
    output wire                                   s_fetch_ready,
    input  wire [               `ALK_CLASS_W-1:0] s_fetch_class,
    input  wire                                   s_fetch_channel,
    input  wire                                   s_commit_valid,
    input  wire [               `ALK_CLASS_W-1:0] s_commit_class,
    input  wire                                   s_commit_channel,
    input  wire                                   s_flush_valid,
    input  wire                                   s_flush_channel,
    input  wire [                            1:0] s_flush_frames,
    output wire                                   m_tx_valid,
    input  wire [                            1:0] m_tx_ready,
    output wire                                   m_tx_channel,
    output wire [                `ALK_DATA_W-1:0] m_tx_data,
    output wire [                `ALK_KEEP_W-1:0] m_tx_keep,
    output wire                                   m_tx_last,
    output wire [                 `ALK_TXU_W-1:0] m_tx_user,
    output wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    output wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    output wire [                            3:0] head_count,
    input  wire [        `ALK_NUM_CLASSES*10-1:0] cfg_class_min,
    output wire                                   evt_discard,
    output wire [               `ALK_CLASS_W-1:0] evt_discard_class,
    output wire                                   init_done
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam DW = `ALK_DATA_W;
  localparam WORD_W = 4 * DW;

  localparam NUM_CELLS = 512;
  localparam CELL_AW = 9;
  localparam COUNT_W = 10;
  localparam [COUNT_W-1:0] ALL_CELLS = NUM_CELLS;

  localparam SRC_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CTX_AW = SRC_W + CW;
  localparam NUM_CTX = NUM_PORTS * NC;

  // context entry {head, tail, len, ptp}
  localparam CTX_W = 2 * CELL_AW + LW + 1;
  // frame entry, indexed by the first cell {tail, len, ptp}
  localparam INFO_W = CELL_AW + LW + 1;

  // the first beat of a cell comes one crossbar stage after the ibuf drives it, which is
  // ALK_L_IBUF cycles after the grant at phase 7, and every step below counts from that beat
  localparam integer CELL_DELAY = 7 + `ALK_L_IBUF + `ALK_L_XBAR;
  localparam [`ALK_SLOT_W-1:0] CELL_PHASE = CELL_DELAY[`ALK_SLOT_W-1:0];

  localparam [`ALK_SLOT_W-1:0] K_ARRIVE = 3'd0;
  localparam [`ALK_SLOT_W-1:0] K_WORD0 = 3'd3;
  localparam [`ALK_SLOT_W-1:0] K_FREE_PICK = 3'd3;
  localparam [`ALK_SLOT_W-1:0] K_FREE_LINK = 3'd4;
  localparam [`ALK_SLOT_W-1:0] K_FREE = 3'd5;
  localparam [`ALK_SLOT_W-1:0] K_FETCH = 3'd6;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_LINK = 3'd7;
  localparam [`ALK_SLOT_W-1:0] K_WORD1 = 3'd7;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_INFO = 3'd0;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_DONE = 3'd1;
  localparam [`ALK_SLOT_W-1:0] K_FLUSH = 3'd4;

  // new frames stay discarded this long after the forced ready ends, to cover first
  // cells granted on the forced ready that are still in the ibuf and crossbar
  localparam [5:0] TAIL_CYCLES = 6'd32;

  // local phase, registered from the scheduler's phase one cycle ahead
  reg [`ALK_SLOT_W-1:0] k;

  always @(posedge clk) begin
    if (rst) begin
      k <= -CELL_PHASE;
    end else begin
      k <= slot_phase + 1'b1 - CELL_PHASE;
    end
  end

  integer               c;

  // init sweep
  reg     [COUNT_W-1:0] sweep_reg;
  reg                   init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg     <= {COUNT_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == ALL_CELLS) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // port reset and discard mode
  reg        force_reg;
  reg  [5:0] tail_reg;
  reg        discard_slot_reg;
  wire       any_frames;

  wire       force_ready = port_rst || force_reg;
  wire       discard_new = force_ready || (tail_reg != 6'd0);

  always @(posedge clk) begin
    if (rst) begin
      force_reg        <= 1'b0;
      tail_reg         <= 6'd0;
      discard_slot_reg <= 1'b0;
    end else begin
      force_reg <= port_rst || (force_reg && (any_frames || discard_slot_reg == 1'b0));
      if (force_ready) begin
        tail_reg <= TAIL_CYCLES;
      end else if (tail_reg != 6'd0) begin
        tail_reg <= tail_reg - 1'b1;
      end
      if (k == 3'd7) begin
        discard_slot_reg <= discard_new;
      end
    end
  end

  // arrival, first beat of a cell
  wire                   cell_start = s_cell_valid && s_cell_first && init_done_reg;
  wire                   hdr_first = s_cell_hdr[`ALK_CH_FIRST];
  wire                   hdr_last = s_cell_hdr[`ALK_CH_LAST];
  // source numbers above the build's port count never occur
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ALK_PORT_W-1:0] hdr_src = s_cell_hdr[`ALK_CH_SRC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         CW-1:0] hdr_class = s_cell_hdr[`ALK_CH_CLASS];
  wire [         LW-1:0] hdr_len = s_cell_hdr[`ALK_CH_LEN];
  wire                   hdr_ptp = s_cell_hdr[`ALK_CH_PTP];
  wire [     CTX_AW-1:0] hdr_ctx = {hdr_src[SRC_W-1:0], hdr_class};

  reg  [    NUM_CTX-1:0] ctx_drop_reg;
  wire                   cell_drop = hdr_first ? discard_slot_reg : ctx_drop_reg[hdr_ctx];

  reg  [    CELL_AW-1:0] free_head_reg;
  reg  [    COUNT_W-1:0] free_count_reg;

  reg                    a_valid_reg;
  reg                    a_store_reg;
  reg                    a_first_reg;
  reg                    a_last_reg;
  reg  [         CW-1:0] a_class_reg;
  reg  [     CTX_AW-1:0] a_ctx_reg;
  reg  [         LW-1:0] a_len_reg;
  reg  [            5:0] a_cells_reg;
  reg                    a_ptp_reg;
  reg  [    CELL_AW-1:0] a_cell_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctx_drop_reg <= {NUM_CTX{1'b0}};
      a_valid_reg  <= 1'b0;
      a_store_reg  <= 1'b0;
      a_first_reg  <= 1'b0;
      a_last_reg   <= 1'b0;
      a_class_reg  <= {CW{1'b0}};
      a_ctx_reg    <= {CTX_AW{1'b0}};
      a_len_reg    <= {LW{1'b0}};
      a_cells_reg  <= 6'd0;
      a_ptp_reg    <= 1'b0;
      a_cell_reg   <= {CELL_AW{1'b0}};
    end else begin
      a_valid_reg <= cell_start;
      if (cell_start) begin
        if (hdr_first) begin
          ctx_drop_reg[hdr_ctx] <= discard_slot_reg;
        end
        a_store_reg <= !cell_drop;
        a_first_reg <= hdr_first;
        a_last_reg  <= hdr_last;
        a_class_reg <= hdr_class;
        a_ctx_reg   <= hdr_ctx;
        a_len_reg   <= hdr_len;
        a_cells_reg <= {1'b0, hdr_len[LW-1:6]} + {5'd0, |hdr_len[5:0]};
        a_ptp_reg   <= hdr_ptp;
        a_cell_reg  <= free_head_reg;
      end
    end
  end

  // context and link for the cell
  wire [  CTX_W-1:0] ctx_rdata;
  wire [CELL_AW-1:0] ctx_head = ctx_rdata[CTX_W-1-:CELL_AW];
  wire [CELL_AW-1:0] ctx_tail = ctx_rdata[CTX_W-1-CELL_AW-:CELL_AW];
  wire [     LW-1:0] ctx_len = ctx_rdata[LW:1];
  wire               ctx_ptp = ctx_rdata[0];

  wire [CELL_AW-1:0] frame_head = a_first_reg ? a_cell_reg : ctx_head;
  wire [     LW-1:0] frame_len = a_first_reg ? a_len_reg : ctx_len;
  wire               frame_ptp = a_first_reg ? a_ptp_reg : ctx_ptp;
  wire [        5:0] frame_cells = {1'b0, frame_len[LW-1:6]} + {5'd0, |frame_len[5:0]};

  wire               link_step = a_valid_reg && a_store_reg;
  wire               reserve_now = link_step && a_first_reg;

  reg                b_valid_reg;
  reg                b_store_reg;
  reg  [CELL_AW-1:0] b_head_reg;
  reg  [CELL_AW-1:0] b_tail_reg;
  reg  [     LW-1:0] b_len_reg;
  reg                b_ptp_reg;
  reg  [     CW-1:0] b_class_reg;
  reg  [        5:0] b_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      b_store_reg <= 1'b0;
      b_head_reg  <= {CELL_AW{1'b0}};
      b_tail_reg  <= {CELL_AW{1'b0}};
      b_len_reg   <= {LW{1'b0}};
      b_ptp_reg   <= 1'b0;
      b_class_reg <= {CW{1'b0}};
      b_cells_reg <= 6'd0;
    end else begin
      b_valid_reg <= a_valid_reg && a_last_reg;
      if (a_valid_reg && a_last_reg) begin
        b_store_reg <= a_store_reg;
        b_head_reg  <= frame_head;
        b_tail_reg  <= a_cell_reg;
        b_len_reg   <= frame_len;
        b_ptp_reg   <= frame_ptp;
        b_class_reg <= a_class_reg;
        b_cells_reg <= frame_cells;
      end
    end
  end

  // completion: queue the frame, or free it at once in discard mode
  wire enqueue = b_valid_reg && b_store_reg && !discard_slot_reg;
  wire drop_free_pending = b_valid_reg && b_store_reg && discard_slot_reg;
  wire drop_unstored = b_valid_reg && !b_store_reg;

  reg  drop_free_reg;
  always @(posedge clk) begin
    if (rst) begin
      drop_free_reg <= 1'b0;
    end else begin
      drop_free_reg <= drop_free_pending;
    end
  end

  // class queues
  reg [CELL_AW-1:0] alloc_head_reg  [0:NC-1];
  reg [CELL_AW-1:0] tail_last_reg   [0:NC-1];
  reg [CELL_AW-1:0] fetch_head_reg  [0:NC-1];
  reg [CELL_AW-1:0] head_tail_reg   [0:NC-1];
  reg [     LW-1:0] head_len_reg    [0:NC-1];
  reg [     NC-1:0] head_ptp_reg;
  reg [COUNT_W-1:0] frames_reg      [0:NC-1];
  reg [COUNT_W-1:0] unfetched_reg   [0:NC-1];
  reg [COUNT_W-1:0] committed_reg   [0:NC-1];
  reg [COUNT_W-1:0] read_done_reg   [0:NC-1];
  reg [COUNT_W-1:0] queued_cells_reg[0:NC-1];
  reg [        3:0] head_count_reg;

  reg [     NC-1:0] frames_any;
  reg [     NC-1:0] free_ready;
  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      frames_any[c] = (frames_reg[c] != {COUNT_W{1'b0}});
      free_ready[c] = (committed_reg[c] != {COUNT_W{1'b0}}) &&
                      (read_done_reg[c] != {COUNT_W{1'b0}});
    end
  end
  assign any_frames = |frames_any;

  // frame release: oldest fetched frame once read and committed, or a whole queue in discard mode
  wire [CW-1:0] free_grant_idx;
  wire          free_grant_any;
  wire          free_pick = (k == K_FREE_PICK) && !discard_slot_reg && init_done_reg;

  /* verilator lint_off PINCONNECTEMPTY */
  // the index is enough, so the one-hot grant is left open
  alk_rr_arb #(
      .N    (NC),
      .IDX_W(CW)
  ) u_free_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (free_ready),
      .advance  (free_pick),
      .grant    (),
      .grant_idx(free_grant_idx),
      .grant_any(free_grant_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [CW-1:0] flush_pick_class;
  always @(*) begin
    flush_pick_class = {CW{1'b0}};
    for (c = NC - 1; c >= 0; c = c - 1) begin
      if (frames_any[c]) begin
        flush_pick_class = c[CW-1:0];
      end
    end
  end

  reg                release_busy_reg;
  reg                release_flush_reg;
  reg  [     CW-1:0] release_class_reg;
  reg  [CELL_AW-1:0] release_tail_reg;
  reg  [COUNT_W-1:0] release_cells_reg;

  wire [ INFO_W-1:0] info_rdata;
  wire [CELL_AW-1:0] info_tail = info_rdata[INFO_W-1-:CELL_AW];
  wire [     LW-1:0] info_len = info_rdata[LW:1];
  wire               info_ptp = info_rdata[0];
  wire [        5:0] info_cells = {1'b0, info_len[LW-1:6]} + {5'd0, |info_len[5:0]};

  always @(posedge clk) begin
    if (rst) begin
      release_busy_reg  <= 1'b0;
      release_flush_reg <= 1'b0;
      release_class_reg <= {CW{1'b0}};
      release_tail_reg  <= {CELL_AW{1'b0}};
      release_cells_reg <= {COUNT_W{1'b0}};
    end else begin
      if (k == K_FREE_PICK) begin
        if (discard_slot_reg) begin
          release_busy_reg  <= any_frames;
          release_flush_reg <= 1'b1;
          release_class_reg <= flush_pick_class;
        end else begin
          release_busy_reg  <= free_pick && free_grant_any;
          release_flush_reg <= 1'b0;
          release_class_reg <= free_grant_idx;
        end
      end else if (k == K_FREE_LINK) begin
        if (release_flush_reg) begin
          release_tail_reg  <= tail_last_reg[release_class_reg];
          release_cells_reg <= queued_cells_reg[release_class_reg];
        end else begin
          release_tail_reg  <= info_tail;
          release_cells_reg <= {4'd0, info_cells};
        end
      end else if (k == K_FREE) begin
        release_busy_reg <= 1'b0;
      end
    end
  end

  wire release_now = release_busy_reg && (k == K_FREE);
  wire release_frame = release_now && !release_flush_reg;
  wire release_queue = release_now && release_flush_reg;

  // fetched frames not yet committed, per channel in fetch order, kept to return them on a flush
  localparam RECORD_W = CW + 2 * CELL_AW + LW + 1;

  wire [         1:0] egress_busy;
  wire [         1:0] record_room;
  wire                egress_done;
  wire                egress_done_channel;
  wire                flush_take = s_flush_valid && !port_rst;
  wire                flush_chan = s_flush_channel;

  reg  [RECORD_W-1:0] record_reg                                                       [0:1] [0:3];
  reg  [         1:0] record_rd_reg                                                    [0:1];
  reg  [         1:0] record_wr_reg                                                    [0:1];
  reg  [         2:0] record_count_reg                                                 [0:1];

  // flushed frames wait here until their class is rewound, one per slot
  reg  [RECORD_W-1:0] rewind_reg                                                       [0:1];
  reg                 flush_pend_reg;
  reg  [         1:0] rewind_count_reg;
  reg                 rewind_index_reg;
  reg                 rewind_unread_reg;
  reg  [         1:0] skip_done_reg;
  reg  [      NC-1:0] rewound_reg;

  wire                flush_step = (k == K_FLUSH) && flush_pend_reg;
  wire                rewind = flush_step && (rewind_count_reg != 2'd0);
  wire                flush_done = flush_step && (rewind_count_reg == 2'd0);
  wire [RECORD_W-1:0] rewind_record = rewind_reg[rewind_index_reg];
  wire [      CW-1:0] rewind_class = rewind_record[RECORD_W-1-:CW];
  wire [ CELL_AW-1:0] rewind_head = rewind_record[RECORD_W-1-CW-:CELL_AW];
  wire [ CELL_AW-1:0] rewind_tail = rewind_record[LW+1+:CELL_AW];
  wire [      LW-1:0] rewind_len = rewind_record[1+:LW];
  wire                rewind_ptp = rewind_record[0];
  // the newest flushed frame may still be read, and then its read does not count
  wire                rewind_read = !(rewind_unread_reg && (rewind_count_reg == 2'd1));

  assign record_room[0] = (record_count_reg[0] != 3'd4);
  assign record_room[1] = (record_count_reg[1] != 3'd4);

  // fetch and head refill
  wire fetch_ok;
  wire [2*CW-1:0] egress_busy_class;
  wire fetch_fire = s_fetch_valid && s_fetch_ready;
  wire fetch_last_one = (unfetched_reg[s_fetch_class] == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  // a class is read on one channel at a time, so its frames finish reading in fetch order
  wire other_channel = !s_fetch_channel;
  wire class_on_other = egress_busy[other_channel] &&
                        (egress_busy_class[other_channel*CW+:CW] == s_fetch_class);

  assign fetch_ok = init_done_reg && !port_rst && !discard_slot_reg && (k == K_FETCH) &&
                    !egress_busy[s_fetch_channel] && !class_on_other && head_valid[s_fetch_class] &&
                    record_room[s_fetch_channel] && !flush_pend_reg;
  assign s_fetch_ready = fetch_ok;

  // records: a fetch pushes one, a commit pops one, a flush moves its frames out at once, so
  // the commits that follow it find their own records
  integer r;
  always @(posedge clk) begin
    for (r = 0; r < 2; r = r + 1) begin
      if (rst || port_rst) begin
        record_rd_reg[r]    <= 2'd0;
        record_wr_reg[r]    <= 2'd0;
        record_count_reg[r] <= 3'd0;
      end else begin
        if (fetch_fire && (s_fetch_channel == r[0])) begin
          record_reg[r][record_wr_reg[r]] <= {
            s_fetch_class,
            fetch_head_reg[s_fetch_class],
            head_tail_reg[s_fetch_class],
            head_len_reg[s_fetch_class],
            head_ptp_reg[s_fetch_class]
          };
          record_wr_reg[r] <= record_wr_reg[r] + 2'd1;
        end
        if (s_commit_valid && (s_commit_channel == r[0])) begin
          record_rd_reg[r] <= record_rd_reg[r] + 2'd1;
        end else if (flush_take && (flush_chan == r[0])) begin
          record_rd_reg[r] <= record_rd_reg[r] + s_flush_frames;
        end
        record_count_reg[r] <= record_count_reg[r]
            + {2'd0, fetch_fire && (s_fetch_channel == r[0])}
            - {2'd0, s_commit_valid && !port_rst && (s_commit_channel == r[0])}
            - ((flush_take && (flush_chan == r[0])) ? {1'b0, s_flush_frames} : 3'd0);
      end
    end
  end

  // flush: the channel's oldest uncommitted frames go back to the head of their class queues, the
  // oldest of each class becoming the head again
  wire reading_now = egress_busy[flush_chan] &&
                     !(egress_done && (egress_done_channel == flush_chan));

  always @(posedge clk) begin
    if (flush_take) begin
      rewind_reg[0] <= record_reg[flush_chan][record_rd_reg[flush_chan]];
      rewind_reg[1] <= record_reg[flush_chan][record_rd_reg[flush_chan]+2'd1];
    end
  end

  always @(posedge clk) begin
    if (rst || port_rst) begin
      flush_pend_reg    <= 1'b0;
      rewind_count_reg  <= 2'd0;
      rewind_index_reg  <= 1'b0;
      rewind_unread_reg <= 1'b0;
      skip_done_reg     <= 2'b00;
      rewound_reg       <= {NC{1'b0}};
    end else begin
      if (flush_take) begin
        flush_pend_reg <= 1'b1;
        rewind_count_reg <= s_flush_frames;
        rewind_index_reg <= 1'b0;
        rewind_unread_reg <= reading_now &&
                             (record_count_reg[flush_chan] == {1'b0, s_flush_frames});
        if (reading_now && (record_count_reg[flush_chan] == {1'b0, s_flush_frames})) begin
          skip_done_reg[flush_chan] <= 1'b1;
        end
      end
      if (egress_done && skip_done_reg[egress_done_channel]) begin
        skip_done_reg[egress_done_channel] <= 1'b0;
      end
      if (rewind) begin
        rewound_reg[rewind_class] <= 1'b1;
        rewind_count_reg          <= rewind_count_reg - 2'd1;
        rewind_index_reg          <= 1'b1;
      end
      if (flush_done) begin
        flush_pend_reg <= 1'b0;
        rewound_reg    <= {NC{1'b0}};
      end
    end
  end

  reg           refill_busy_reg;
  reg  [CW-1:0] refill_class_reg;
  wire          refill_link = refill_busy_reg && (k == K_REFILL_LINK);
  wire          refill_info = refill_busy_reg && (k == K_REFILL_INFO);
  wire          refill_done = refill_busy_reg && (k == K_REFILL_DONE);

  always @(posedge clk) begin
    if (rst) begin
      refill_busy_reg  <= 1'b0;
      refill_class_reg <= {CW{1'b0}};
    end else if (fetch_fire && !fetch_last_one) begin
      refill_busy_reg  <= 1'b1;
      refill_class_reg <= s_fetch_class;
    end else if (refill_done) begin
      refill_busy_reg <= 1'b0;
    end
  end

  // link RAM, one read and one write per cycle on a fixed phase pattern
  wire [CELL_AW-1:0] link_rdata;
  wire               egress_link_ren;
  wire [CELL_AW-1:0] egress_link_raddr;
  reg                link_ren;
  reg  [CELL_AW-1:0] link_raddr;
  reg                link_wen;
  reg  [CELL_AW-1:0] link_waddr;
  reg  [CELL_AW-1:0] link_wdata;

  // the free-list head is read at every arrival phase, used or not, to keep the header off this path
  wire               pop_read = (k == K_ARRIVE) && init_done_reg;

  always @(*) begin
    link_ren   = 1'b0;
    link_raddr = free_head_reg;
    if (pop_read) begin
      link_ren   = 1'b1;
      link_raddr = free_head_reg;
    end else if (egress_link_ren) begin
      link_ren   = 1'b1;
      link_raddr = egress_link_raddr;
    end else if (release_busy_reg && !release_flush_reg && k == K_FREE_LINK) begin
      link_ren   = 1'b1;
      link_raddr = info_tail;
    end else if (refill_link) begin
      link_ren   = 1'b1;
      link_raddr = head_tail_reg[refill_class_reg];
    end
  end

  // writes are registered, one cycle after the step that makes them
  always @(*) begin
    link_wen   = 1'b0;
    link_waddr = sweep_reg[CELL_AW-1:0];
    link_wdata = sweep_reg[CELL_AW-1:0] + 1'b1;
    if (!init_done_reg) begin
      link_wen = (sweep_reg != ALL_CELLS);
    end else if (link_step && !a_first_reg) begin
      link_wen   = 1'b1;
      link_waddr = ctx_tail;
      link_wdata = a_cell_reg;
    end else if (enqueue && frames_any[b_class_reg]) begin
      link_wen   = 1'b1;
      link_waddr = tail_last_reg[b_class_reg];
      link_wdata = b_head_reg;
    end else if (drop_free_reg) begin
      link_wen   = 1'b1;
      link_waddr = b_tail_reg;
      link_wdata = free_head_reg;
    end else if (release_now) begin
      link_wen   = 1'b1;
      link_waddr = release_tail_reg;
      link_wdata = free_head_reg;
    end
  end

  reg               link_wen_reg;
  reg [CELL_AW-1:0] link_waddr_reg;
  reg [CELL_AW-1:0] link_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      link_wen_reg   <= 1'b0;
      link_waddr_reg <= {CELL_AW{1'b0}};
      link_wdata_reg <= {CELL_AW{1'b0}};
    end else begin
      link_wen_reg   <= link_wen;
      link_waddr_reg <= link_waddr;
      link_wdata_reg <= link_wdata;
    end
  end

  alk_ram_1r1w #(
      .DEPTH (NUM_CELLS),
      .WIDTH (CELL_AW),
      .ADDR_W(CELL_AW)
  ) u_link_ram (
      .clk  (clk),
      .ren  (link_ren),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .wen  (link_wen_reg),
      .waddr(link_waddr_reg),
      .wdata(link_wdata_reg)
  );

  // context RAM
  alk_ram_1r1w #(
      .DEPTH (NUM_CTX),
      .WIDTH (CTX_W),
      .ADDR_W(CTX_AW)
  ) u_ctx_ram (
      .clk  (clk),
      .ren  (cell_start),
      .raddr(hdr_ctx),
      .rdata(ctx_rdata),
      .wen  (link_step),
      .waddr(a_ctx_reg),
      .wdata({frame_head, a_cell_reg, frame_len, frame_ptp})
  );

  // frame RAM
  wire               info_ren = refill_info || (free_pick && free_grant_any);
  wire [CELL_AW-1:0] info_raddr = refill_info ? link_rdata : alloc_head_reg[free_grant_idx];

  alk_ram_1r1w #(
      .DEPTH (NUM_CELLS),
      .WIDTH (INFO_W),
      .ADDR_W(CELL_AW)
  ) u_info_ram (
      .clk  (clk),
      .ren  (info_ren),
      .raddr(info_raddr),
      .rdata(info_rdata),
      .wen  (enqueue),
      .waddr(b_head_reg),
      .wdata({b_tail_reg, b_len_reg, b_ptp_reg})
  );

  // free list
  always @(posedge clk) begin
    if (rst) begin
      free_head_reg  <= {CELL_AW{1'b0}};
      free_count_reg <= {COUNT_W{1'b0}};
    end else if (!init_done_reg) begin
      free_head_reg  <= {CELL_AW{1'b0}};
      free_count_reg <= ALL_CELLS;
    end else if (link_step) begin
      free_head_reg  <= link_rdata;
      free_count_reg <= free_count_reg - 1'b1;
    end else if (drop_free_reg) begin
      free_head_reg  <= b_head_reg;
      free_count_reg <= free_count_reg + {4'd0, b_cells_reg};
    end else if (release_now) begin
      free_head_reg  <= alloc_head_reg[release_class_reg];
      free_count_reg <= free_count_reg + release_cells_reg;
    end
  end

  // class queue state
  wire [CW-1:0] egress_done_class;

  // plus one, minus one or nothing, so that every count takes a single adder
  function [COUNT_W-1:0] step;
    input up;
    input down;
    begin
      step = {{(COUNT_W - 1) {down && !up}}, up ^ down};
    end
  endfunction

  wire [NC-1:0] one = {{(NC - 1) {1'b0}}, 1'b1};
  wire [NC-1:0] enq_hot = enqueue ? one << b_class_reg : {NC{1'b0}};
  wire [NC-1:0] rel_frame_hot = release_frame ? one << release_class_reg : {NC{1'b0}};
  wire [NC-1:0] rel_queue_hot = release_queue ? one << release_class_reg : {NC{1'b0}};
  wire [NC-1:0] fetch_hot = fetch_fire ? one << s_fetch_class : {NC{1'b0}};
  wire [NC-1:0] commit_hot = (s_commit_valid && !port_rst) ? one << s_commit_class : {NC{1'b0}};
  wire [NC-1:0] done_hot = (egress_done && !skip_done_reg[egress_done_channel]) ?
      one << egress_done_class : {NC{1'b0}};
  wire [NC-1:0] refill_info_hot = refill_info ? one << refill_class_reg : {NC{1'b0}};
  wire [NC-1:0] refill_done_hot = refill_done ? one << refill_class_reg : {NC{1'b0}};
  wire [NC-1:0] rewind_hot = rewind ? one << rewind_class : {NC{1'b0}};

  always @(posedge clk) begin
    if (rst) begin
      head_ptp_reg   <= {NC{1'b0}};
      head_count_reg <= 4'd0;
      for (c = 0; c < NC; c = c + 1) begin
        alloc_head_reg[c]   <= {CELL_AW{1'b0}};
        tail_last_reg[c]    <= {CELL_AW{1'b0}};
        fetch_head_reg[c]   <= {CELL_AW{1'b0}};
        head_tail_reg[c]    <= {CELL_AW{1'b0}};
        head_len_reg[c]     <= {LW{1'b0}};
        frames_reg[c]       <= {COUNT_W{1'b0}};
        unfetched_reg[c]    <= {COUNT_W{1'b0}};
        committed_reg[c]    <= {COUNT_W{1'b0}};
        read_done_reg[c]    <= {COUNT_W{1'b0}};
        queued_cells_reg[c] <= {COUNT_W{1'b0}};
      end
    end else begin
      if (port_rst) begin
        head_count_reg <= 4'd0;
      end else if ((fetch_fire && fetch_last_one) || refill_done || flush_done) begin
        head_count_reg <= head_count_reg + 1'b1;
      end

      for (c = 0; c < NC; c = c + 1) begin
        if (rel_queue_hot[c]) begin
          frames_reg[c]       <= {COUNT_W{1'b0}};
          unfetched_reg[c]    <= {COUNT_W{1'b0}};
          committed_reg[c]    <= {COUNT_W{1'b0}};
          read_done_reg[c]    <= {COUNT_W{1'b0}};
          queued_cells_reg[c] <= {COUNT_W{1'b0}};
        end else begin
          frames_reg[c] <= frames_reg[c] + step(enq_hot[c], rel_frame_hot[c]);
          unfetched_reg[c] <= unfetched_reg[c] + step(
              enq_hot[c], fetch_hot[c]
          ) + {{(COUNT_W - 1) {1'b0}}, rewind_hot[c]};
          committed_reg[c] <= committed_reg[c] + step(commit_hot[c], rel_frame_hot[c]);
          read_done_reg[c] <= read_done_reg[c] + step(
              done_hot[c], rel_frame_hot[c]
          ) - {{(COUNT_W - 1) {1'b0}}, rewind_hot[c] && rewind_read};
          if (enq_hot[c]) begin
            queued_cells_reg[c] <= queued_cells_reg[c] + {4'd0, b_cells_reg};
          end else if (rel_frame_hot[c]) begin
            queued_cells_reg[c] <= queued_cells_reg[c] - release_cells_reg;
          end
        end

        if (enq_hot[c]) begin
          tail_last_reg[c] <= b_tail_reg;
          if (!frames_any[c]) begin
            alloc_head_reg[c] <= b_head_reg;
          end
          if (unfetched_reg[c] == {COUNT_W{1'b0}}) begin
            fetch_head_reg[c] <= b_head_reg;
            head_tail_reg[c]  <= b_tail_reg;
            head_len_reg[c]   <= b_len_reg;
            head_ptp_reg[c]   <= b_ptp_reg;
          end
        end

        if (rel_frame_hot[c]) begin
          alloc_head_reg[c] <= link_rdata;
        end

        if (refill_info_hot[c]) begin
          fetch_head_reg[c] <= link_rdata;
        end
        if (refill_done_hot[c]) begin
          head_tail_reg[c] <= info_tail;
          head_len_reg[c]  <= info_len;
          head_ptp_reg[c]  <= info_ptp;
        end

        if (rewind_hot[c] && !rewound_reg[c]) begin
          fetch_head_reg[c] <= rewind_head;
          head_tail_reg[c]  <= rewind_tail;
          head_len_reg[c]   <= rewind_len;
          head_ptp_reg[c]   <= rewind_ptp;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < NC; g = g + 1) begin : g_head
      assign head_valid[g] = (unfetched_reg[g] != {COUNT_W{1'b0}});
      assign head_len[g*LW+:LW] = head_len_reg[g];
    end
  endgenerate
  assign head_count = head_count_reg;

  // discard events, counted per class and reported one per cycle, lowest class first
  localparam DISCARD_W = COUNT_W + 1;

  reg     [DISCARD_W-1:0] discard_pending_reg[0:NC-1];
  reg     [       NC-1:0] discard_any;
  reg     [       NC-1:0] discard_take;
  reg     [       CW-1:0] discard_class;
  integer                 d;

  always @(*) begin
    discard_class = {CW{1'b0}};
    for (d = NC - 1; d >= 0; d = d - 1) begin
      discard_any[d] = (discard_pending_reg[d] != {DISCARD_W{1'b0}});
      if (discard_any[d]) begin
        discard_class = d[CW-1:0];
      end
    end
    discard_take = discard_any & ~(discard_any - one);
  end

  wire [NC-1:0] unstored_hot = drop_unstored ? one << b_class_reg : {NC{1'b0}};
  wire [NC-1:0] drop_free_hot = drop_free_reg ? one << b_class_reg : {NC{1'b0}};
  wire [COUNT_W-1:0] queue_discards =
      frames_reg[release_class_reg] - committed_reg[release_class_reg];

  always @(posedge clk) begin
    for (d = 0; d < NC; d = d + 1) begin
      if (rst) begin
        discard_pending_reg[d] <= {DISCARD_W{1'b0}};
      end else begin
        discard_pending_reg[d] <= discard_pending_reg[d]
            + {{COUNT_W{1'b0}}, unstored_hot[d]}
            + {{COUNT_W{1'b0}}, drop_free_hot[d]}
            + (rel_queue_hot[d] ? {1'b0, queue_discards} : {DISCARD_W{1'b0}})
            - {{COUNT_W{1'b0}}, discard_take[d]};
      end
    end
  end

  assign evt_discard       = |discard_any;
  assign evt_discard_class = discard_class;

  // space
  alk_obuf_space #(
      .NUM_CELLS(NUM_CELLS),
      .COUNT_W  (COUNT_W)
  ) u_space (
      .clk          (clk),
      .rst          (rst),
      .enable       (init_done_reg),
      .force_ready  (force_ready),
      .cfg_class_min(cfg_class_min),
      .reserve_valid(reserve_now),
      .reserve_class(a_class_reg),
      .reserve_cells(a_cells_reg),
      .release_valid(drop_free_reg || release_now),
      .release_class(drop_free_reg ? b_class_reg : release_class_reg),
      .release_cells(drop_free_reg ? {4'd0, b_cells_reg} : release_cells_reg),
      .ready        (ready)
  );

  // cell RAM, two word writes and two word reads per slot
  wire egress_ram_ren;
  wire [CELL_AW:0] egress_ram_raddr;
  wire [WORD_W-1:0] cell_rdata;
  reg [DW-1:0] beat_hold_reg[0:2];
  reg [CELL_AW-1:0] write_cell_reg;
  reg write_store_reg;

  wire word_write = write_store_reg && (k == K_WORD0 || k == K_WORD1);

  always @(posedge clk) begin
    if (rst) begin
      write_store_reg <= 1'b0;
      write_cell_reg  <= {CELL_AW{1'b0}};
    end else if (k == K_ARRIVE) begin
      write_store_reg <= cell_start && !cell_drop;
      write_cell_reg  <= free_head_reg;
    end
  end

  always @(posedge clk) begin
    if (s_cell_valid && k[1:0] != 2'd3) begin
      beat_hold_reg[k[1:0]] <= s_cell_data;
    end
  end

  alk_ram_sp #(
      .DEPTH (2 * NUM_CELLS),
      .WIDTH (WORD_W),
      .ADDR_W(CELL_AW + 1)
  ) u_cell_ram (
      .clk  (clk),
      .en   (word_write || egress_ram_ren),
      .we   (word_write),
      .addr (word_write ? {write_cell_reg, k[2]} : egress_ram_raddr),
      .wdata({s_cell_data, beat_hold_reg[2], beat_hold_reg[1], beat_hold_reg[0]}),
      .rdata(cell_rdata)
  );

  // egress
  alk_obuf_egress #(
      .CELL_AW(CELL_AW)
  ) u_egress (
      .clk          (clk),
      .rst          (rst),
      .port_rst     (port_rst),
      .phase        (k),
      .start_valid  (fetch_fire),
      .start_channel(s_fetch_channel),
      .start_class  (s_fetch_class),
      .start_cell   (fetch_head_reg[s_fetch_class]),
      .start_len    (head_len_reg[s_fetch_class]),
      .start_ptp    (head_ptp_reg[s_fetch_class]),
      .busy         (egress_busy),
      .busy_class   (egress_busy_class),
      .ram_ren      (egress_ram_ren),
      .ram_raddr    (egress_ram_raddr),
      .ram_rdata    (cell_rdata),
      .link_ren     (egress_link_ren),
      .link_raddr   (egress_link_raddr),
      .link_rdata   (link_rdata),
      .done_valid   (egress_done),
      .done_class   (egress_done_class),
      .done_channel (egress_done_channel),
      .m_tx_valid   (m_tx_valid),
      .m_tx_ready   (m_tx_ready),
      .m_tx_channel (m_tx_channel),
      .m_tx_data    (m_tx_data),
      .m_tx_keep    (m_tx_keep),
      .m_tx_last    (m_tx_last),
      .m_tx_user    (m_tx_user)
  );

endmodule
