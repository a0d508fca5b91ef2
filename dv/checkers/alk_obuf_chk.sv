`include "alk_defs.vh"

module alk_obuf_chk #(
    parameter int NUM_PORTS = 16
) (
    input logic                        clk,
    input logic                        rst,
    input logic                        port_rst,
    input logic                        port_rst_in,
    input logic [                 2:0] slot_phase,
    input logic [                 2:0] cell_phase,
    input logic [                 2:0] k,
    input logic                        init_done,
    input logic                        s_cell_valid,
    input logic                        s_cell_first,
    input logic [       `ALK_CH_W-1:0] s_cell_hdr,
    input logic [`ALK_NUM_CLASSES-1:0] ready,
    input logic                        s_fetch_valid,
    input logic                        s_fetch_ready,
    input logic [    `ALK_CLASS_W-1:0] s_fetch_class,
    input logic                        s_fetch_channel,
    input logic                        s_commit_valid,
    input logic [    `ALK_CLASS_W-1:0] s_commit_class,
    input logic                        m_tx_valid,
    input logic [                 1:0] m_tx_ready,
    input logic                        m_tx_channel,
    input logic [     `ALK_KEEP_W-1:0] m_tx_keep,
    input logic                        m_tx_last,
    input logic [`ALK_NUM_CLASSES-1:0] head_valid,
    input logic [                 3:0] head_count,
    input logic [                 9:0] free_count,
    input logic                        link_step,
    input logic                        reserve_now,
    input logic [                 5:0] reserve_cells,
    input logic                        enqueue,
    input logic                        drop_free,
    input logic [                 5:0] b_cells,
    input logic [                 9:0] queued_cells         [`ALK_NUM_CLASSES],
    input logic [                 9:0] frames               [`ALK_NUM_CLASSES],
    input logic [                 9:0] unfetched            [`ALK_NUM_CLASSES],
    input logic [                 9:0] committed            [`ALK_NUM_CLASSES],
    input logic [                 9:0] guar_used            [`ALK_NUM_CLASSES],
    input logic [                 9:0] shared_class         [`ALK_NUM_CLASSES],
    input logic [                 9:0] shared_used,
    input logic                        release_pending,
    input logic [                 9:0] release_pending_cells,
    input logic [                 9:0] reserve_avail,
    input logic [                 9:0] shared_free,
    input logic                        evt_discard,
    input logic [                10:0] discard_pending      [`ALK_NUM_CLASSES]
);

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int CELLS = 512;

  // cells and reservations of frames still arriving
  int cells_open;
  int reserved_open;
  int queued_sum;
  int held_sum;
  int shared_sum;

  always_comb begin
    queued_sum = 0;
    held_sum   = 0;
    shared_sum = 0;
    for (int c = 0; c < NC; c++) begin
      queued_sum += queued_cells[c];
      held_sum += guar_used[c] + shared_class[c];
      shared_sum += shared_class[c];
    end
  end

  int discard_sum;

  always_comb begin
    discard_sum = 0;
    for (int c = 0; c < NC; c++) discard_sum += discard_pending[c];
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      cells_open    <= 0;
      reserved_open <= 0;
    end else begin
      cells_open <= cells_open + int'(link_step) - ((enqueue || drop_free) ? int'(b_cells) : 0);
      reserved_open <= reserved_open + (reserve_now ? int'(reserve_cells) : 0) -
          ((enqueue || drop_free) ? int'(b_cells) : 0);
    end
  end

  // per-context cell count from the headers, to check the sender
  int ctx_cells[NUM_PORTS*NC];
  int ctx_need[NUM_PORTS*NC];
  wire [$clog2(
NUM_PORTS*NC
)-1:0] ctx_index = {
    s_cell_hdr[`ALK_CH_SRC] % NUM_PORTS, s_cell_hdr[`ALK_CH_CLASS]
  };
  wire [`ALK_LEN_W-1:0] hdr_len = s_cell_hdr[`ALK_CH_LEN];

  always_ff @(posedge clk) begin
    if (rst) begin
      for (int i = 0; i < NUM_PORTS * NC; i++) begin
        ctx_cells[i] <= 0;
        ctx_need[i]  <= 0;
      end
    end else if (s_cell_valid && s_cell_first) begin
      if (s_cell_hdr[`ALK_CH_FIRST]) begin
        ctx_need[ctx_index]  <= (int'(hdr_len) + 63) / 64;
        ctx_cells[ctx_index] <= s_cell_hdr[`ALK_CH_LAST] ? 0 : 1;
      end else begin
        ctx_cells[ctx_index] <= s_cell_hdr[`ALK_CH_LAST] ? 0 : ctx_cells[ctx_index] + 1;
      end
    end
  end

  a_phase_tracks :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) k == 3'(slot_phase - cell_phase));

  // cell input
  a_cell_phase :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) s_cell_valid && s_cell_first |-> k == 3'd0);

  a_cell_beats :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_cell_valid && s_cell_first |=> (s_cell_valid && !s_cell_first) [* 7]);

  a_cell_after_init :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) s_cell_valid |-> init_done);

  a_first_in_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_cell_valid && s_cell_first && s_cell_hdr[`ALK_CH_FIRST] |-> ctx_cells[ctx_index] == 0);

  a_cells_per_frame :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_cell_valid && s_cell_first && s_cell_hdr[`ALK_CH_LAST] |->
          (s_cell_hdr[`ALK_CH_FIRST] ? (int'(hdr_len) + 63) / 64 == 1 :
                                       ctx_cells[ctx_index] + 1 == ctx_need[ctx_index]));

  // space: a first cell always finds its frame's cells
  a_reserve_fits :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      reserve_now |-> int'(reserve_cells) <= int'(reserve_avail) + int'(shared_free));

  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) init_done && link_step |-> free_count != 0);

  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      init_done |-> int'(free_count) + queued_sum + cells_open == CELLS);

  a_space_conserved :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      init_done |-> held_sum == queued_sum + reserved_open +
          (release_pending ? int'(release_pending_cells) : 0));

  a_space_ops_apart :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !(reserve_now && release_pending));

  a_stored_within_reserved :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) cells_open <= reserved_open);

  a_shared_sum :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) shared_sum == int'(shared_used));

  a_space_bound :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) held_sum <= CELLS);

  // discard events: the frames held and the discards not yet reported never exceed 513, which
  // bounds the lag of the events
  a_discard_pending :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) discard_sum <= CELLS + 1);

  a_discard_reported :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) discard_sum != 0 |-> evt_discard);

  // fetch and commit

  // The requester may drop a fetch once the port reset is at the unit's input. The local copy of the
  // reset rises in the very step that samples the drop, in time only where disable iff is evaluated
  // on current values, so the input is watched as well.
  a_fetch_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0 || port_rst_in !== 1'b0)
      s_fetch_valid && !s_fetch_ready |=> s_fetch_valid && $stable(
      s_fetch_class
  ) && $stable(
      s_fetch_channel
  ));

  a_fetch_has_frame :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_fetch_valid && s_fetch_ready |-> head_valid[s_fetch_class]);

  a_commit_has_frame :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_commit_valid && !port_rst |->
          frames[s_commit_class] - unfetched[s_commit_class] > committed[s_commit_class]);

  a_head_count_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !port_rst |=> head_count == $past(
      head_count
  ) || head_count == $past(
      head_count
  ) + 4'd1);

  // transmit
  a_tx_ready :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_tx_valid |-> m_tx_ready[m_tx_channel]);

  a_tx_keep :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      m_tx_valid |-> m_tx_keep[0] && ((m_tx_keep & (m_tx_keep + 8'd1)) == 8'd0) &&
          (m_tx_last || m_tx_keep == 8'hff));

  // reset and init
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) port_rst |-> !m_tx_valid && !s_fetch_ready);

  a_ready_in_reset :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) init_done && port_rst |=> ready == '1);

  a_quiet_in_init :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !init_done |-> ready == '0 && !s_fetch_ready);

endmodule

bind alk_obuf alk_obuf_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_obuf_chk (
    .clk                  (clk),
    .rst                  (rst_local),
    .port_rst             (port_rst_local),
    .port_rst_in          (port_rst),
    .slot_phase           (slot_phase),
    .cell_phase           (CELL_PHASE),
    .k                    (k),
    .init_done            (init_done),
    .s_cell_valid         (s_cell_valid),
    .s_cell_first         (s_cell_first),
    .s_cell_hdr           (s_cell_hdr),
    .ready                (ready),
    .s_fetch_valid        (s_fetch_valid),
    .s_fetch_ready        (s_fetch_ready),
    .s_fetch_class        (s_fetch_class),
    .s_fetch_channel      (s_fetch_channel),
    .s_commit_valid       (s_commit_valid),
    .s_commit_class       (s_commit_class),
    .m_tx_valid           (m_tx_valid),
    .m_tx_ready           (m_tx_ready),
    .m_tx_channel         (m_tx_channel),
    .m_tx_keep            (m_tx_keep),
    .m_tx_last            (m_tx_last),
    .head_valid           (head_valid),
    .head_count           (head_count),
    .free_count           (free_count_reg),
    .link_step            (link_step),
    .reserve_now          (reserve_now),
    .reserve_cells        (reserve_cells),
    .enqueue              (enqueue),
    .drop_free            (drop_free),
    .b_cells              (complete_cells),
    .queued_cells         (u_queue.queued_cells_reg),
    .frames               (u_queue.frames_reg),
    .unfetched            (u_queue.unfetched_reg),
    .committed            (u_queue.committed_reg),
    .guar_used            (u_queue.u_space.guar_used_reg),
    .shared_class         (u_queue.u_space.shared_class_reg),
    .shared_used          (u_queue.u_space.shared_used_reg),
    .release_pending      (u_queue.u_space.release_valid_reg),
    .release_pending_cells(u_queue.u_space.release_cells_reg),
    .reserve_avail        (u_queue.u_space.reserve_avail),
    .shared_free          (u_queue.u_space.shared_free_clip),
    .evt_discard          (evt_discard),
    .discard_pending      (u_queue.discard_pending_reg)
);

// fetched frame records and the flush
module alk_obuf_flush_chk #(
    parameter RECORD_W = 33
) (
    input logic                clk,
    input logic                rst,
    input logic                port_rst,
    input logic                fetch_fire,
    input logic                s_fetch_channel,
    input logic                s_commit_valid,
    input logic [         2:0] s_commit_class,
    input logic                s_commit_channel,
    input logic                s_flush_valid,
    input logic                s_flush_channel,
    input logic [         1:0] s_flush_frames,
    input logic [         2:0] count_0,
    input logic [         2:0] count_1,
    input logic [RECORD_W-1:0] head_0,
    input logic [RECORD_W-1:0] head_1,
    input logic                flush_pend_reg
);

  logic [2:0] count[2];
  logic [RECORD_W-1:0] head[2];

  assign count[0] = count_0;
  assign count[1] = count_1;
  assign head[0]  = head_0;
  assign head[1]  = head_1;

  a_record_room :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      fetch_fire |-> count[s_fetch_channel] != 3'd4)
  else $error("fetch with the channel's record queue full");

  a_commit_record :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      s_commit_valid |-> count[s_commit_channel] != 3'd0
          && head[s_commit_channel][RECORD_W-1-:3] == s_commit_class)
  else $error("commit does not match the oldest fetched frame of its channel");

  a_flush_records :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      s_flush_valid |-> s_flush_frames != 2'd0 && {1'b0, s_flush_frames} <= count[s_flush_channel])
  else $error("flush of more frames than the channel has uncommitted");

  a_flush_alone :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0)
      s_flush_valid |-> !s_commit_valid && !flush_pend_reg)
  else $error("flush together with a commit, or before the previous flush is done");

  a_no_fetch_in_flush :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || port_rst !== 1'b0) flush_pend_reg |-> !fetch_fire)
  else $error("fetch while a flush is being returned");

endmodule

bind alk_obuf_queue alk_obuf_flush_chk #(
    .RECORD_W(RECORD_W)
) u_flush_chk (
    .clk             (clk),
    .rst             (rst),
    .port_rst        (port_rst),
    .fetch_fire      (fetch_fire),
    .s_fetch_channel (s_fetch_channel),
    .s_commit_valid  (s_commit_valid),
    .s_commit_class  (s_commit_class),
    .s_commit_channel(s_commit_channel),
    .s_flush_valid   (s_flush_valid),
    .s_flush_channel (s_flush_channel),
    .s_flush_frames  (s_flush_frames),
    .count_0         (record_count_reg[0]),
    .count_1         (record_count_reg[1]),
    .head_0          (record_reg[0][record_rd_reg[0]]),
    .head_1          (record_reg[1][record_rd_reg[1]]),
    .flush_pend_reg  (flush_pend_reg)
);
