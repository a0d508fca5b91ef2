`include "alk_defs.vh"

module alk_obuf_queue_equiv #(
    parameter NUM_CELLS = 64,
    parameter CELL_AW   = $clog2(NUM_CELLS),
    parameter COUNT_W   = CELL_AW + 1
) (
    input wire clk,
    input wire rst,
    input wire port_rst,
    input wire [`ALK_SLOT_W-1:0] k,
    input wire init_done,
    input wire discard_slot,
    input wire force_ready,
    input wire [`ALK_NUM_CLASSES*10-1:0] cfg_class_min,
    input wire s_fetch_valid,
    input wire [`ALK_CLASS_W-1:0] s_fetch_class,
    input wire s_fetch_channel,
    input wire s_commit_valid,
    input wire [`ALK_CLASS_W-1:0] s_commit_class,
    input wire s_commit_channel,
    input wire s_flush_valid,
    input wire s_flush_channel,
    input wire [2-1:0] s_flush_frames,
    input wire reserve_now,
    input wire [`ALK_CLASS_W-1:0] reserve_class,
    input wire [6-1:0] reserve_cells,
    input wire enqueue,
    input wire drop_free,
    input wire drop_unstored,
    input wire [`ALK_CLASS_W-1:0] complete_class,
    input wire [CELL_AW-1:0] complete_head,
    input wire [CELL_AW-1:0] complete_tail,
    input wire [`ALK_LEN_W-1:0] complete_len,
    input wire complete_ptp,
    input wire [6-1:0] complete_cells,
    input wire [2-1:0] egress_busy,
    input wire [2*`ALK_CLASS_W-1:0] egress_busy_class,
    input wire egress_done,
    input wire egress_done_channel,
    input wire [`ALK_CLASS_W-1:0] egress_done_class,
    input wire egress_link_ren,
    input wire [CELL_AW-1:0] egress_link_raddr,
    input wire [CELL_AW-1:0] free_head,
    input wire [CELL_AW-1:0] link_rdata
);

  wire gold_s_fetch_ready;
  wire gold_link_ren;
  wire [CELL_AW-1:0] gold_link_raddr;
  wire gold_append_valid;
  wire [CELL_AW-1:0] gold_append_addr;
  wire gold_release_now;
  wire [CELL_AW-1:0] gold_release_head;
  wire [CELL_AW-1:0] gold_release_tail;
  wire [COUNT_W-1:0] gold_release_cells;
  wire gold_fetch_fire;
  wire [CELL_AW-1:0] gold_fetch_cell;
  wire [`ALK_LEN_W-1:0] gold_fetch_len;
  wire gold_fetch_ptp;
  wire gold_any_frames;
  wire [`ALK_NUM_CLASSES-1:0] gold_ready;
  wire [`ALK_NUM_CLASSES-1:0] gold_head_valid;
  wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] gold_head_len;
  wire [4-1:0] gold_head_count;
  wire gold_evt_discard;
  wire [`ALK_CLASS_W-1:0] gold_evt_discard_class;

  wire mutant_s_fetch_ready;
  wire mutant_link_ren;
  wire [CELL_AW-1:0] mutant_link_raddr;
  wire mutant_append_valid;
  wire [CELL_AW-1:0] mutant_append_addr;
  wire mutant_release_now;
  wire [CELL_AW-1:0] mutant_release_head;
  wire [CELL_AW-1:0] mutant_release_tail;
  wire [COUNT_W-1:0] mutant_release_cells;
  wire mutant_fetch_fire;
  wire [CELL_AW-1:0] mutant_fetch_cell;
  wire [`ALK_LEN_W-1:0] mutant_fetch_len;
  wire mutant_fetch_ptp;
  wire mutant_any_frames;
  wire [`ALK_NUM_CLASSES-1:0] mutant_ready;
  wire [`ALK_NUM_CLASSES-1:0] mutant_head_valid;
  wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] mutant_head_len;
  wire [4-1:0] mutant_head_count;
  wire mutant_evt_discard;
  wire [`ALK_CLASS_W-1:0] mutant_evt_discard_class;

  reg init_reg = 1'b1;

  alk_obuf_queue #(
      .NUM_CELLS(NUM_CELLS),
      .CELL_AW  (CELL_AW),
      .COUNT_W  (COUNT_W)
  ) gold (
      .s_fetch_ready(gold_s_fetch_ready),
      .link_ren(gold_link_ren),
      .link_raddr(gold_link_raddr),
      .append_valid(gold_append_valid),
      .append_addr(gold_append_addr),
      .release_now(gold_release_now),
      .release_head(gold_release_head),
      .release_tail(gold_release_tail),
      .release_cells(gold_release_cells),
      .fetch_fire(gold_fetch_fire),
      .fetch_cell(gold_fetch_cell),
      .fetch_len(gold_fetch_len),
      .fetch_ptp(gold_fetch_ptp),
      .any_frames(gold_any_frames),
      .ready(gold_ready),
      .head_valid(gold_head_valid),
      .head_len(gold_head_len),
      .head_count(gold_head_count),
      .evt_discard(gold_evt_discard),
      .evt_discard_class(gold_evt_discard_class),
      .*
  );

  alk_obuf_queue_mutant #(
      .NUM_CELLS(NUM_CELLS),
      .CELL_AW  (CELL_AW),
      .COUNT_W  (COUNT_W)
  ) mutant (
      .s_fetch_ready(mutant_s_fetch_ready),
      .link_ren(mutant_link_ren),
      .link_raddr(mutant_link_raddr),
      .append_valid(mutant_append_valid),
      .append_addr(mutant_append_addr),
      .release_now(mutant_release_now),
      .release_head(mutant_release_head),
      .release_tail(mutant_release_tail),
      .release_cells(mutant_release_cells),
      .fetch_fire(mutant_fetch_fire),
      .fetch_cell(mutant_fetch_cell),
      .fetch_len(mutant_fetch_len),
      .fetch_ptp(mutant_fetch_ptp),
      .any_frames(mutant_any_frames),
      .ready(mutant_ready),
      .head_valid(mutant_head_valid),
      .head_len(mutant_head_len),
      .head_count(mutant_head_count),
      .evt_discard(mutant_evt_discard),
      .evt_discard_class(mutant_evt_discard_class),
      .*
  );

  always @(posedge clk) begin
    init_reg <= 1'b0;
  end

  always @(*) begin
    if (init_reg) begin
      assume (rst);
    end
  end

  // every port but the head lengths, and each length while its class shows a frame
  integer c;
  always @(*) begin
    if (!init_reg) begin
      a_s_fetch_ready : assert (gold_s_fetch_ready == mutant_s_fetch_ready);
      a_link_ren : assert (gold_link_ren == mutant_link_ren);
      a_link_raddr : assert (gold_link_raddr == mutant_link_raddr);
      a_append_valid : assert (gold_append_valid == mutant_append_valid);
      a_append_addr : assert (gold_append_addr == mutant_append_addr);
      a_release_now : assert (gold_release_now == mutant_release_now);
      a_release_head : assert (gold_release_head == mutant_release_head);
      a_release_tail : assert (gold_release_tail == mutant_release_tail);
      a_release_cells : assert (gold_release_cells == mutant_release_cells);
      a_fetch_fire : assert (gold_fetch_fire == mutant_fetch_fire);
      a_fetch_cell : assert (gold_fetch_cell == mutant_fetch_cell);
      a_fetch_ptp : assert (gold_fetch_ptp == mutant_fetch_ptp);
      a_any_frames : assert (gold_any_frames == mutant_any_frames);
      a_ready : assert (gold_ready == mutant_ready);
      a_head_valid : assert (gold_head_valid == mutant_head_valid);
      a_head_count : assert (gold_head_count == mutant_head_count);
      a_evt_discard : assert (gold_evt_discard == mutant_evt_discard);
      a_evt_discard_class : assert (gold_evt_discard_class == mutant_evt_discard_class);
      if (gold_fetch_fire) begin
        a_fetch_len : assert (gold_fetch_len == mutant_fetch_len);
      end
      for (c = 0; c < `ALK_NUM_CLASSES; c = c + 1) begin
        if (gold_head_valid[c]) begin
          assert (gold_head_len[c*`ALK_LEN_W+:`ALK_LEN_W] == mutant_head_len[c*`ALK_LEN_W+:`ALK_LEN_W]);
        end
      end
    end
  end

  // lemmas for the induction, every other register and the frame RAM of the two copies equal
  integer i;
  always @(*) begin
    if (!init_reg) begin
      for (i = 0; i < `ALK_NUM_CLASSES; i = i + 1) begin
        assert (gold.alloc_head_reg[i] == mutant.alloc_head_reg[i]);
        assert (gold.tail_last_reg[i] == mutant.tail_last_reg[i]);
        assert (gold.fetch_head_reg[i] == mutant.fetch_head_reg[i]);
        assert (gold.head_tail_reg[i] == mutant.head_tail_reg[i]);
        assert (gold.frames_reg[i] == mutant.frames_reg[i]);
        assert (gold.unfetched_reg[i] == mutant.unfetched_reg[i]);
        assert (gold.committed_reg[i] == mutant.committed_reg[i]);
        assert (gold.read_done_reg[i] == mutant.read_done_reg[i]);
        assert (gold.queued_cells_reg[i] == mutant.queued_cells_reg[i]);
        assert (gold.discard_pending_reg[i] == mutant.discard_pending_reg[i]);
        assert (gold.u_space.guar_used_reg[i] == mutant.u_space.guar_used_reg[i]);
        assert (gold.u_space.shared_class_reg[i] == mutant.u_space.shared_class_reg[i]);
        assert (gold.u_space.avail_reg[i] == mutant.u_space.avail_reg[i]);
        if (gold.unfetched_reg[i] != {COUNT_W{1'b0}} || gold.rewound_reg[i]) begin
          assert (gold.head_len_reg[i] == mutant.head_len_reg[i]);
        end
      end
      for (i = 0; i < 2; i = i + 1) begin
        assert (gold.record_reg[i][0] == mutant.record_reg[i][0]);
        assert (gold.record_reg[i][1] == mutant.record_reg[i][1]);
        assert (gold.record_reg[i][2] == mutant.record_reg[i][2]);
        assert (gold.record_reg[i][3] == mutant.record_reg[i][3]);
        assert (gold.record_rd_reg[i] == mutant.record_rd_reg[i]);
        assert (gold.record_wr_reg[i] == mutant.record_wr_reg[i]);
        assert (gold.record_count_reg[i] == mutant.record_count_reg[i]);
        assert (gold.rewind_reg[i] == mutant.rewind_reg[i]);
      end
      for (i = 0; i < NUM_CELLS; i = i + 1) begin
        assert (gold.u_info_ram.g_flops.mem[i] == mutant.u_info_ram.g_flops.mem[i]);
      end
      assert (gold.u_info_ram.g_flops.rdata_reg == mutant.u_info_ram.g_flops.rdata_reg);
      assert (gold.head_ptp_reg == mutant.head_ptp_reg && gold.head_count_reg == mutant.head_count_reg);
      assert (gold.release_busy_reg == mutant.release_busy_reg &&
              gold.release_flush_reg == mutant.release_flush_reg &&
              gold.release_class_reg == mutant.release_class_reg &&
              gold.release_tail_reg == mutant.release_tail_reg &&
              gold.release_cells_reg == mutant.release_cells_reg);
      assert (gold.flush_pend_reg == mutant.flush_pend_reg &&
              gold.rewind_count_reg == mutant.rewind_count_reg &&
              gold.rewind_index_reg == mutant.rewind_index_reg &&
              gold.rewind_unread_reg == mutant.rewind_unread_reg &&
              gold.skip_done_reg == mutant.skip_done_reg && gold.rewound_reg == mutant.rewound_reg);
      assert (gold.refill_busy_reg == mutant.refill_busy_reg &&
              gold.refill_class_reg == mutant.refill_class_reg);
      assert (gold.u_free_arb.pointer_reg == mutant.u_free_arb.pointer_reg);
      assert (gold.u_space.shared_used_reg == mutant.u_space.shared_used_reg &&
              gold.u_space.min_sum_reg == mutant.u_space.min_sum_reg &&
              gold.u_space.shared_size_reg == mutant.u_space.shared_size_reg &&
              gold.u_space.ready_reg == mutant.u_space.ready_reg &&
              gold.u_space.release_valid_reg == mutant.u_space.release_valid_reg &&
              gold.u_space.release_class_reg == mutant.u_space.release_class_reg &&
              gold.u_space.release_cells_reg == mutant.u_space.release_cells_reg);
    end
  end

endmodule
