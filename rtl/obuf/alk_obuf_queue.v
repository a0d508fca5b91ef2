`include "alk_defs.vh"

module alk_obuf_queue #(
    parameter NUM_CELLS = 512,
    parameter CELL_AW   = 9,
    parameter COUNT_W   = 10
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   port_rst,
    // local phase of the slot, as in the output buffer
    input  wire [                `ALK_SLOT_W-1:0] k,
    input  wire                                   init_done,
    input  wire                                   discard_slot,
    input  wire                                   force_ready,
    input  wire [        `ALK_NUM_CLASSES*10-1:0] cfg_class_min,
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
    input  wire                                   reserve_now,
    input  wire [               `ALK_CLASS_W-1:0] reserve_class,
    input  wire [                            5:0] reserve_cells,
    input  wire                                   enqueue,
    input  wire                                   drop_free,
    input  wire                                   drop_unstored,
    input  wire [               `ALK_CLASS_W-1:0] complete_class,
    input  wire [                    CELL_AW-1:0] complete_head,
    input  wire [                    CELL_AW-1:0] complete_tail,
    input  wire [                 `ALK_LEN_W-1:0] complete_len,
    input  wire                                   complete_ptp,
    input  wire [                            5:0] complete_cells,
    input  wire [                            1:0] egress_busy,
    input  wire [             2*`ALK_CLASS_W-1:0] egress_busy_class,
    input  wire                                   egress_done,
    input  wire                                   egress_done_channel,
    input  wire [               `ALK_CLASS_W-1:0] egress_done_class,
    input  wire                                   egress_link_ren,
    input  wire [                    CELL_AW-1:0] egress_link_raddr,
    input  wire [                    CELL_AW-1:0] free_head,
    input  wire [                    CELL_AW-1:0] link_rdata,
    output reg                                    link_ren,
    output reg  [                    CELL_AW-1:0] link_raddr,
    output wire                                   append_valid,
    output wire [                    CELL_AW-1:0] append_addr,
    output wire                                   release_now,
    output wire [                    CELL_AW-1:0] release_head,
    output wire [                    CELL_AW-1:0] release_tail,
    output wire [                    COUNT_W-1:0] release_cells,
    output wire                                   fetch_fire,
    output wire [                    CELL_AW-1:0] fetch_cell,
    output wire [                 `ALK_LEN_W-1:0] fetch_len,
    output wire                                   fetch_ptp,
    output wire                                   any_frames,
    output wire [           `ALK_NUM_CLASSES-1:0] ready,
    output wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    output wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    output wire [                            3:0] head_count,
    output wire                                   evt_discard,
    output wire [               `ALK_CLASS_W-1:0] evt_discard_class
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;

  // frame entry, indexed by the first cell {tail, len, ptp}
  localparam INFO_W = CELL_AW + LW + 1;

  localparam [`ALK_SLOT_W-1:0] K_ARRIVE = 3'd0;
  localparam [`ALK_SLOT_W-1:0] K_FREE_PICK = 3'd3;
  localparam [`ALK_SLOT_W-1:0] K_FREE_LINK = 3'd4;
  localparam [`ALK_SLOT_W-1:0] K_FREE = 3'd5;
  localparam [`ALK_SLOT_W-1:0] K_FETCH = 3'd6;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_LINK = 3'd7;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_INFO = 3'd0;
  localparam [`ALK_SLOT_W-1:0] K_REFILL_DONE = 3'd1;
  localparam [`ALK_SLOT_W-1:0] K_FLUSH = 3'd4;

  integer               c;

  // class queues
  reg     [CELL_AW-1:0] alloc_head_reg  [0:NC-1];
  reg     [CELL_AW-1:0] tail_last_reg   [0:NC-1];
  reg     [CELL_AW-1:0] fetch_head_reg  [0:NC-1];
  reg     [CELL_AW-1:0] head_tail_reg   [0:NC-1];
  reg     [     LW-1:0] head_len_reg    [0:NC-1];
  reg     [     NC-1:0] head_ptp_reg;
  reg     [COUNT_W-1:0] frames_reg      [0:NC-1];
  reg     [COUNT_W-1:0] unfetched_reg   [0:NC-1];
  reg     [COUNT_W-1:0] committed_reg   [0:NC-1];
  reg     [COUNT_W-1:0] read_done_reg   [0:NC-1];
  reg     [COUNT_W-1:0] queued_cells_reg[0:NC-1];
  reg     [        3:0] head_count_reg;

  reg     [     NC-1:0] frames_any;
  reg     [     NC-1:0] free_ready;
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
  wire          free_pick = (k == K_FREE_PICK) && !discard_slot && init_done;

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
        if (discard_slot) begin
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

  assign release_now = release_busy_reg && (k == K_FREE);
  wire release_frame = release_now && !release_flush_reg;
  wire release_queue = release_now && release_flush_reg;

  // fetched frames not yet committed, per channel in fetch order, kept to return them on a flush
  localparam RECORD_W = CW + 2 * CELL_AW + LW + 1;

  wire [         1:0] record_room;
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
  assign fetch_fire = s_fetch_valid && s_fetch_ready;
  wire fetch_last_one = (unfetched_reg[s_fetch_class] == {{(COUNT_W - 1) {1'b0}}, 1'b1});

  // a class is read on one channel at a time, so its frames finish reading in fetch order
  wire other_channel = !s_fetch_channel;
  wire class_on_other = egress_busy[other_channel] &&
                        (egress_busy_class[other_channel*CW+:CW] == s_fetch_class);

  assign fetch_ok = init_done && !port_rst && !discard_slot && (k == K_FETCH) &&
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

  // link RAM reads, one per cycle on a fixed phase pattern
  // the free-list head is read at every arrival phase, used or not, to keep the header off this path
  wire pop_read = (k == K_ARRIVE) && init_done;

  always @(*) begin
    link_ren   = 1'b0;
    link_raddr = free_head;
    if (pop_read) begin
      link_ren   = 1'b1;
      link_raddr = free_head;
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

  // link writes of this unit: a completed frame appended to its class, a released frame's tail
  assign append_valid  = enqueue && frames_any[complete_class];
  assign append_addr   = tail_last_reg[complete_class];
  assign release_head  = alloc_head_reg[release_class_reg];
  assign release_tail  = release_tail_reg;
  assign release_cells = release_cells_reg;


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
      .waddr(complete_head),
      .wdata({complete_tail, complete_len, complete_ptp})
  );

  // class queue state
  // plus one, minus one or nothing, so that every count takes a single adder
  function [COUNT_W-1:0] step;
    input up;
    input down;
    begin
      step = {{(COUNT_W - 1) {down && !up}}, up ^ down};
    end
  endfunction

  wire [NC-1:0] one = {{(NC - 1) {1'b0}}, 1'b1};
  wire [NC-1:0] enq_hot = enqueue ? one << complete_class : {NC{1'b0}};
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
            queued_cells_reg[c] <= queued_cells_reg[c] + {4'd0, complete_cells};
          end else if (rel_frame_hot[c]) begin
            queued_cells_reg[c] <= queued_cells_reg[c] - release_cells_reg;
          end
        end

        if (enq_hot[c]) begin
          tail_last_reg[c] <= complete_tail;
          if (!frames_any[c]) begin
            alloc_head_reg[c] <= complete_head;
          end
          if (unfetched_reg[c] == {COUNT_W{1'b0}}) begin
            fetch_head_reg[c] <= complete_head;
            head_tail_reg[c]  <= complete_tail;
            head_len_reg[c]   <= complete_len;
            head_ptp_reg[c]   <= complete_ptp;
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
  reg     [  COUNT_W-1:0] queue_discards_reg;
  reg     [       NC-1:0] rel_queue_hot_reg;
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

  wire [NC-1:0] unstored_hot = drop_unstored ? one << complete_class : {NC{1'b0}};
  wire [NC-1:0] drop_free_hot = drop_free ? one << complete_class : {NC{1'b0}};
  wire [COUNT_W-1:0] queue_discards =
      frames_reg[release_class_reg] - committed_reg[release_class_reg];

  // the frames left in a released queue are counted a cycle later, so that the select of the
  // class stays out of the counter adds
  always @(posedge clk) begin
    queue_discards_reg <= queue_discards;
    if (rst) begin
      rel_queue_hot_reg <= {NC{1'b0}};
    end else begin
      rel_queue_hot_reg <= rel_queue_hot;
    end
  end

  always @(posedge clk) begin
    for (d = 0; d < NC; d = d + 1) begin
      if (rst) begin
        discard_pending_reg[d] <= {DISCARD_W{1'b0}};
      end else begin
        discard_pending_reg[d] <= discard_pending_reg[d]
            + {{COUNT_W{1'b0}}, unstored_hot[d]}
            + {{COUNT_W{1'b0}}, drop_free_hot[d]}
            + (rel_queue_hot_reg[d] ? {1'b0, queue_discards_reg} : {DISCARD_W{1'b0}})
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
      .enable       (init_done),
      .force_ready  (force_ready),
      .cfg_class_min(cfg_class_min),
      .reserve_valid(reserve_now),
      .reserve_class(reserve_class),
      .reserve_cells(reserve_cells),
      .release_valid(drop_free || release_now),
      .release_class(drop_free ? complete_class : release_class_reg),
      .release_cells(drop_free ? {4'd0, complete_cells} : release_cells_reg),
      .ready        (ready)
  );

  // egress start
  assign fetch_cell = fetch_head_reg[s_fetch_class];
  assign fetch_len  = head_len_reg[s_fetch_class];
  assign fetch_ptp  = head_ptp_reg[s_fetch_class];

endmodule
