`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_obuf #(
    parameter int NUM_PORTS = 16
);

  localparam int N = NUM_PORTS;
  localparam int NCL = `ALK_NUM_CLASSES;
  localparam int CW = `ALK_CLASS_W;
  localparam int LW = `ALK_LEN_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;
  localparam int CELLS = 512;
  localparam int FRAME_CELLS = `ALK_FRAME_CELLS_MAX;
  localparam int REFLECT = `ALK_L_OBUF_READY;
  localparam int LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;
  // a release is seen in ready no later than this after both its conditions hold
  localparam int RELEASE_MARGIN = 256;
  localparam int RING = 64;
  // the init sweep visits every cell once, behind the unit's reset stage
  localparam int INIT_CYCLES = CELLS + 2;
  // a port_tx channel that the MAC does not drain takes about this many beats
  localparam int HOLD_BEATS = 48;
  // mac_rst for 12 cycles of the 156.25 MHz MAC clock
  localparam int MAC_RESET_CYCLES = 41;
  // a discard event may follow the model's discard by this much: the class queues are released
  // within 72 cycles of the reset, and the drain of one event per cycle takes up to 590
  localparam int DISCARD_LAG = 662;

  // frame record of the model
  class frame_t;
    int id;
    int src;
    int cls;
    int len;
    bit ptp;
    int ncells;
    int seq;
    byte unsigned data[];
    int scheduled;
    bit reserved;
    bit dropped;
    bit committed;
    bit flushed;
    int chan;
    bit discarded;
    longint t_first;
    longint t_complete;
    longint t_done;
  endclass

  // clock, reset and slot phase
  logic clk = 1'b0;
  logic rst = 1'b1;
  logic port_rst = 1'b1;
  logic [`ALK_SLOT_W-1:0] slot_phase;

  always #0.9375 clk = ~clk;

  // the unit's logic follows rst and port_rst through its reset stage, one cycle late, and so
  // does the scheduler's phase in the switch
  logic rst_unit = 1'b1;
  logic port_rst_unit = 1'b1;

  always @(posedge clk) begin
    rst_unit <= rst;
    port_rst_unit <= port_rst;
  end

  always @(posedge clk) begin
    if (rst_unit) slot_phase <= '0;
    else slot_phase <= slot_phase + 1'b1;
  end

  // unit under test
  logic s_cell_valid = 1'b0;
  logic s_cell_first = 1'b0;
  logic [DW-1:0] s_cell_data = '0;
  logic [HW-1:0] s_cell_hdr = '0;
  logic [NCL-1:0] ready;
  logic s_fetch_valid = 1'b0;
  logic s_fetch_ready;
  logic [CW-1:0] s_fetch_class = '0;
  logic s_fetch_channel = 1'b0;
  logic s_commit_valid = 1'b0;
  logic [CW-1:0] s_commit_class = '0;
  logic s_commit_channel = 1'b0;
  logic s_flush_valid = 1'b0;
  logic s_flush_channel = 1'b0;
  logic [1:0] s_flush_frames = 2'd0;
  logic m_tx_valid;
  logic [1:0] m_tx_ready = 2'b00;
  logic m_tx_channel;
  logic [DW-1:0] m_tx_data;
  logic [`ALK_KEEP_W-1:0] m_tx_keep;
  logic m_tx_last;
  logic [`ALK_TXU_W-1:0] m_tx_user;
  logic [NCL-1:0] head_valid;
  logic [NCL*LW-1:0] head_len;
  logic [3:0] head_count;
  logic [NCL*10-1:0] cfg_class_min;
  logic evt_discard;
  logic [CW-1:0] evt_discard_class;
  logic init_done;

  alk_obuf #(
      .NUM_PORTS(N)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .port_rst         (port_rst),
      .slot_phase       (slot_phase),
      .s_cell_valid     (s_cell_valid),
      .s_cell_first     (s_cell_first),
      .s_cell_data      (s_cell_data),
      .s_cell_hdr       (s_cell_hdr),
      .ready            (ready),
      .s_fetch_valid    (s_fetch_valid),
      .s_fetch_ready    (s_fetch_ready),
      .s_fetch_class    (s_fetch_class),
      .s_fetch_channel  (s_fetch_channel),
      .s_commit_valid   (s_commit_valid),
      .s_commit_class   (s_commit_class),
      .s_commit_channel (s_commit_channel),
      .s_flush_valid    (s_flush_valid),
      .s_flush_channel  (s_flush_channel),
      .s_flush_frames   (s_flush_frames),
      .m_tx_valid       (m_tx_valid),
      .m_tx_ready       (m_tx_ready),
      .m_tx_channel     (m_tx_channel),
      .m_tx_data        (m_tx_data),
      .m_tx_keep        (m_tx_keep),
      .m_tx_last        (m_tx_last),
      .m_tx_user        (m_tx_user),
      .head_valid       (head_valid),
      .head_len         (head_len),
      .head_count       (head_count),
      .cfg_class_min    (cfg_class_min),
      .evt_discard      (evt_discard),
      .evt_discard_class(evt_discard_class),
      .init_done        (init_done)
  );

  // test settings
  string test_name;
  int frames_total;
  int len_min;
  int len_max;
  int load_pct;
  int new_pct;
  int tx_ready_pct;
  int commit_delay_max;
  int fetch_idle_pct;
  int class_weight[NCL];
  bit class_open[NCL];
  int class_min[NCL];
  int chan_limit;
  bit chan_by_class;
  int flush_permille;

  // model state
  longint cyc;
  longint init_cycle;
  int next_id;
  int frames_made;
  frame_t lane[N][NCL];
  frame_t all_frames[$];
  int lane_seq[N][NCL];
  int lane_seen[N][NCL];
  frame_t unfetched[NCL][$];
  frame_t chan_expect[2][$];
  int chan_offset[2];
  int class_chan[NCL];
  int class_inflight[NCL];
  frame_t uncommitted[NCL][$];
  frame_t chan_uncommitted[2][$];
  bit commit_now;
  int flushes;
  int flushed_frames;
  int flushed_in_read;
  frame_t commit_q[$];
  longint commit_at[$];
  frame_t release_q[$];
  longint release_at[$];
  int res_lo[NCL];
  int res_hi[NCL];
  bit lo_ready_ring[RING][NCL];
  bit ready_ring[RING][NCL];

  // source pipeline: a cell is chosen at the grant and reaches the unit nine cycles later
  frame_t granted_frame;
  int granted_cell;
  frame_t drive_frame;
  int drive_cell;
  int drive_beat;
  longint last_first_grant;

  // reset window
  bit in_reset;
  bit source_paused;
  bit egress_paused;

  // stopped MAC
  bit commit_hold;
  bit no_new_frames;
  int held_beats[2];

  // drain measurement
  localparam int DRAIN_HOLD = 800;
  longint drain_start;
  longint drain_end;
  int drain_alone;

  // counters
  int errors;
  int delivered;
  int expected_discards;
  int abandoned;
  int straddle_discards;
  int unstored_discards;
  int seen_discards;
  longint discard_at[NCL][$];
  int discard_class_count[NCL];
  longint discard_lag_max;
  int head_checks;
  int ready_low_checks;
  int ready_high_checks;
  int fetches;
  int fetches_total;
  int commits;
  int cells_sent;
  int limit_low_cycles;
  int limit_flow_frames;
  bit limit_phase;
  int min_full_seen;

  task automatic fail(string msg);
    errors++;
    $error("[%0d] %s", cyc, msg);
  endtask

  function automatic int cells_of(int len);
    return (len + 63) / 64;
  endfunction

  // cells a new frame of the class can reserve, from reserved cells per class
  function automatic int class_space(int res[NCL], int cls);
    int shared_size;
    int shared_used;
    int shared_free;
    int avail;
    shared_size = CELLS;
    shared_used = 0;
    for (int c = 0; c < NCL; c++) begin
      shared_size -= class_min[c];
      if (res[c] > class_min[c]) shared_used += res[c] - class_min[c];
    end
    if (shared_size < 0) shared_size = 0;
    shared_free = shared_size - shared_used;
    if (shared_free < 0) shared_free = 0;
    avail = (class_min[cls] > res[cls]) ? class_min[cls] - res[cls] : 0;
    return avail + shared_free;
  endfunction

  // ready as the specification defines it
  function automatic bit formula_ready(int res[NCL], int cls);
    return class_space(res, cls) >= FRAME_CELLS;
  endfunction

  function automatic int shared_free_now(int res[NCL]);
    int free_cells;
    free_cells = CELLS;
    for (int c = 0; c < NCL; c++) begin
      free_cells -= (res[c] > class_min[c]) ? res[c] : class_min[c];
    end
    return free_cells;
  endfunction

  function automatic frame_t make_frame(int src, int cls);
    frame_t f;
    f = new();
    f.id = next_id++;
    f.src = src;
    f.cls = cls;
    f.len = $urandom_range(len_max, len_min);
    if (len_max > 256 && $urandom_range(99, 0) < 35) f.len = $urandom_range(96, len_min);
    f.ptp = ($urandom_range(9, 0) == 0);
    f.ncells = cells_of(f.len);
    f.seq = lane_seq[src][cls]++;
    f.data = new[f.len];
    foreach (f.data[i]) f.data[i] = $urandom_range(255, 0);
    return f;
  endfunction

  // every discard the model makes waits here for its event, in order within its class
  task automatic model_discard(frame_t f);
    f.discarded = 1;
    expected_discards++;
    discard_class_count[f.cls]++;
    discard_at[f.cls].push_back(cyc);
  endtask

  task automatic observe_discard();
    longint lag;
    if (!evt_discard) return;
    seen_discards++;
    if (discard_at[evt_discard_class].size() == 0) begin
      fail($sformatf("discard event of class %0d with no discard of that class", evt_discard_class
           ));
      return;
    end
    lag = cyc - discard_at[evt_discard_class].pop_front();
    if (lag > discard_lag_max) discard_lag_max = lag;
    if (lag > DISCARD_LAG)
      fail($sformatf("discard event of class %0d %0d cycles late", evt_discard_class, lag));
  endtask

  function automatic int discards_unseen();
    int count;
    count = 0;
    for (int c = 0; c < NCL; c++) count += discard_at[c].size();
    return count;
  endfunction

  // release of a reservation in both bounds
  task automatic release_lo(frame_t f);
    if (f.reserved) res_lo[f.cls] -= f.ncells;
  endtask

  task automatic schedule_release_hi(frame_t f, longint at);
    if (!f.reserved) return;
    release_q.push_back(f);
    release_at.push_back(at + RELEASE_MARGIN);
  endtask

  // cell choice at the grant, phase 7
  task automatic grant_cell();
    frame_t cands[$];
    int pick;
    bit may_start;
    int start_cls;
    int start_src;
    int tries;
    int total_weight;
    int r;
    longint sample;

    granted_frame = null;
    if (source_paused) return;
    if ($urandom_range(99, 0) >= load_pct) return;

    for (int s = 0; s < N; s++) begin
      for (int c = 0; c < NCL; c++) begin
        if (lane[s][c] != null && lane[s][c].scheduled < lane[s][c].ncells)
          cands.push_back(lane[s][c]);
      end
    end

    // first cells obey the ready sample and the first-cell lock
    sample = cyc - 7;
    may_start = (frames_made < frames_total) && !no_new_frames &&
                (sample >= last_first_grant + LOCK_CYCLES) &&
                (cands.size() == 0 || $urandom_range(99, 0) < new_pct);
    start_cls = -1;
    if (may_start) begin
      total_weight = 0;
      for (int c = 0; c < NCL; c++) total_weight += class_weight[c];
      for (tries = 0; tries < 8 && start_cls < 0; tries++) begin
        r = $urandom_range(total_weight - 1, 0);
        for (int c = 0; c < NCL; c++) begin
          if (r >= 0 && r < class_weight[c]) start_cls = c;
          r -= class_weight[c];
        end
        if (start_cls >= 0 && !ready_ring[(sample-`ALK_L_ELIG)%RING][start_cls]) start_cls = -1;
      end
      if (start_cls >= 0) begin
        start_src = -1;
        for (tries = 0; tries < 16 && start_src < 0; tries++) begin
          r = $urandom_range(N - 1, 0);
          if (lane[r][start_cls] == null) start_src = r;
        end
        if (start_src < 0) start_cls = -1;
      end
    end

    if (start_cls >= 0) begin
      lane[start_src][start_cls] = make_frame(start_src, start_cls);
      all_frames.push_back(lane[start_src][start_cls]);
      frames_made++;
      last_first_grant = cyc;
      granted_frame = lane[start_src][start_cls];
    end else if (cands.size() > 0) begin
      pick = $urandom_range(cands.size() - 1, 0);
      granted_frame = cands[pick];
    end
    if (granted_frame != null) begin
      granted_cell = granted_frame.scheduled;
      granted_frame.scheduled++;
    end
  endtask

  // model of the arrival of a cell at its first beat
  task automatic cell_arrives(frame_t f, int idx);
    cells_sent++;
    if (idx == 0) begin
      f.t_first = cyc;
      if (in_reset) begin
        f.dropped = 1;
        unstored_discards++;
      end else begin
        f.reserved = 1;
        res_lo[f.cls] += f.ncells;
        res_hi[f.cls] += f.ncells;
        if (res_lo[f.cls] > CELLS) fail("model reserved more than the buffer");
      end
    end
    if (idx == f.ncells - 1) begin
      f.t_complete = cyc;
      lane[f.src][f.cls] = null;
      if (in_reset && !f.dropped) begin
        f.dropped = 1;
        straddle_discards++;
      end
      if (f.dropped) begin
        model_discard(f);
        release_lo(f);
        schedule_release_hi(f, cyc);
        f.reserved = 0;
      end else begin
        unfetched[f.cls].push_back(f);
      end
    end
  endtask

  // source driver
  task automatic drive_source();
    logic [DW-1:0] beat;
    int pos;
    s_cell_valid <= 1'b0;
    s_cell_first <= 1'b0;
    s_cell_hdr   <= '0;
    if (slot_phase == 3'd7) begin
      drive_frame = granted_frame;
      drive_cell  = granted_cell;
      drive_beat  = 0;
      grant_cell();
    end
    if (drive_frame == null) return;
    for (int i = 0; i < 8; i++) begin
      pos = drive_cell * 64 + drive_beat * 8 + i;
      beat[i*8+:8] = (pos < drive_frame.len) ? drive_frame.data[pos] : 8'($urandom_range(255, 0));
    end
    s_cell_valid <= 1'b1;
    s_cell_data  <= beat;
    if (drive_beat == 0) begin
      logic [HW-1:0] hdr;
      hdr = $urandom;
      hdr[`ALK_CH_FIRST] = (drive_cell == 0);
      hdr[`ALK_CH_LAST] = (drive_cell == drive_frame.ncells - 1);
      hdr[`ALK_CH_SRC] = drive_frame.src;
      hdr[`ALK_CH_CLASS] = drive_frame.cls;
      hdr[`ALK_CH_LEN] = drive_frame.len;
      hdr[`ALK_CH_PTP] = drive_frame.ptp;
      s_cell_first <= 1'b1;
      s_cell_hdr   <= hdr;
    end
    drive_beat++;
    if (drive_beat == 8) drive_frame = null;
  endtask

  // model bookkeeping for the beat the unit saw in the cycle that just ended
  task automatic observe_source();
    if (s_cell_valid && s_cell_first) begin
      if (drive_frame == null) fail("cell start without a driven frame");
      else cell_arrives(drive_frame, drive_cell);
    end
  endtask

  // status check against the model whenever the status reflects every fetch made
  task automatic check_status();
    if (in_reset || !init_done) return;
    if (head_count != 4'(fetches)) return;
    for (int c = 0; c < NCL; c++) begin
      if (head_valid[c]) begin
        if (unfetched[c].size() == 0) fail($sformatf("head_valid[%0d] with no complete frame", c));
        else if (head_len[c*LW+:LW] != unfetched[c][0].len)
          fail($sformatf("head_len[%0d] %0d, model %0d", c, head_len[c*LW+:LW], unfetched[c][0].len
               ));
        head_checks++;
      end else if (unfetched[c].size() != 0 && cyc - unfetched[c][0].t_complete > 4) begin
        fail($sformatf("head_valid[%0d] low with frame %0d complete", c, unfetched[c][0].id));
      end
    end
  endtask

  // ready against the two bounds of the reservation model
  task automatic check_ready();
    bit lo_ready [NCL];
    bit hi_ready;
    for (int c = 0; c < NCL; c++) begin
      lo_ready[c] = formula_ready(res_lo, c);
      lo_ready_ring[cyc%RING][c] = lo_ready[c];
      ready_ring[cyc%RING][c] = ready[c];
    end
    if (!init_done || in_reset || cyc < init_cycle + 2) return;
    for (int c = 0; c < NCL; c++) begin
      if (!lo_ready_ring[(cyc-REFLECT)%RING][c]) begin
        ready_low_checks++;
        if (ready[c]) fail($sformatf("ready[%0d] high, too little space", c));
      end
      hi_ready = formula_ready(res_hi, c);
      if (hi_ready) begin
        ready_high_checks++;
        if (!ready[c]) fail($sformatf("ready[%0d] low with room for a frame", c));
      end
    end
  endtask

  // fetcher: strict priority, random channel unless the class is in flight
  bit fetch_taken;
  task automatic observe_fetch();
    int c;
    fetch_taken = 0;
    if (s_fetch_valid && s_fetch_ready) begin
      fetch_taken = 1;
      c = s_fetch_class;
      if (unfetched[c].size() == 0) begin
        fail($sformatf("fetch of class %0d accepted with no frame", c));
      end else begin
        frame_t f;
        f = unfetched[c].pop_front();
        if (!head_valid[c] || head_len[c*LW+:LW] != f.len)
          fail("status at fetch does not match the model");
        f.chan = s_fetch_channel;
        chan_expect[s_fetch_channel].push_back(f);
        chan_uncommitted[s_fetch_channel].push_back(f);
        uncommitted[c].push_back(f);
        class_chan[c] = s_fetch_channel;
        class_inflight[c]++;
      end
      fetches++;
      fetches_total++;
      s_fetch_valid <= 1'b0;
    end
  endtask

  // each channel takes new frames only while it has fewer than chan_limit outstanding
  task automatic drive_fetch();
    int cls;
    int ch;
    int pick_ch;
    if (fetch_taken || s_fetch_valid) return;
    if (egress_paused || in_reset || !init_done) return;
    if (head_count != 4'(fetches)) return;
    if ($urandom_range(99, 0) < fetch_idle_pct) return;
    cls = -1;
    pick_ch = 0;
    for (int c = NCL - 1; c >= 0; c--) begin
      if (class_inflight[c] > 0) ch = class_chan[c];
      else if (chan_by_class) ch = c % 2;
      else ch = $urandom_range(1, 0);
      if (cls < 0 && class_open[c] && head_valid[c] && chan_expect[ch].size() < chan_limit) begin
        cls = c;
        pick_ch = ch;
      end
    end
    if (cls < 0) return;
    s_fetch_valid   <= 1'b1;
    s_fetch_class   <= cls;
    s_fetch_channel <= pick_ch;
  endtask

  // sink: every beat checked against the frame the model expects on that channel
  task automatic observe_tx();
    frame_t f;
    int ch;
    int off;
    int remain;
    logic [7:0] keep_exp;
    longint when;
    if (!m_tx_valid) return;
    if (port_rst_unit) begin
      fail("beat offered during port reset");
      return;
    end
    ch = m_tx_channel;
    if (!m_tx_ready[ch]) return;
    if (chan_expect[ch].size() == 0) begin
      fail($sformatf("beat on channel %0d with no fetched frame", ch));
      return;
    end
    f = chan_expect[ch][0];
    off = chan_offset[ch];
    remain = f.len - off;
    keep_exp = (remain >= 8) ? 8'hff : 8'((1 << remain) - 1);
    if (m_tx_keep != keep_exp)
      fail($sformatf("frame %0d keep %02x, model %02x", f.id, m_tx_keep, keep_exp));
    if (m_tx_last != (remain <= 8))
      fail($sformatf("frame %0d last %0b at offset %0d", f.id, m_tx_last, off));
    if (m_tx_user[`ALK_TXU_CLASS] != f.cls)
      fail($sformatf("frame %0d class %0d", f.id, m_tx_user[`ALK_TXU_CLASS]));
    if (m_tx_user[`ALK_TXU_PTP] != f.ptp) fail($sformatf("frame %0d ptp flag", f.id));
    if (m_tx_user[`ALK_TXU_FIRST] != (off == 0))
      fail($sformatf("frame %0d first flag at %0d", f.id, off));
    for (int i = 0; i < 8 && i < remain; i++) begin
      if (m_tx_data[i*8+:8] != f.data[off+i])
        fail($sformatf(
             "frame %0d byte %0d: %02x, model %02x", f.id, off + i, m_tx_data[i*8+:8], f.data[off+i]
             ));
    end
    if (commit_hold) held_beats[ch]++;
    if (off == 0 && !f.flushed) begin
      when = cyc + $urandom_range(commit_delay_max, 0);
      for (int i = 0; i < commit_at.size(); i++) if (commit_at[i] >= when) when = commit_at[i] + 1;
      commit_q.push_back(f);
      commit_at.push_back(when);
    end
    if (remain <= 8 && f.flushed) begin
      // a flushed frame that was still being read leaves obuf whole, and the channel drops it
      void'(chan_expect[ch].pop_front());
      chan_offset[ch] = 0;
    end else if (remain <= 8) begin
      void'(chan_expect[ch].pop_front());
      chan_offset[ch] = 0;
      f.t_done = cyc;
      if (f.seq < lane_seen[f.src][f.cls])
        fail($sformatf("frame %0d out of order in its input and class", f.id));
      lane_seen[f.src][f.cls] = f.seq + 1;
      delivered++;
      if (test_name == "limits" && limit_phase && f.cls != 0) limit_flow_frames++;
      if (ch == 0 && drain_start != 0 && drain_hold()) drain_alone++;
      if (f.committed) begin
        schedule_release_hi(f, cyc);
        class_inflight[f.cls]--;
      end
    end else begin
      chan_offset[ch] = off + 8;
    end
  endtask

  // flush, as the launcher issues it: the oldest uncommitted frames of a channel, with every
  // fetched frame of their classes among them, only with every fetch reflected
  task automatic drive_flush();
    int ch;
    int n;
    int per_class[NCL];
    frame_t back[$];
    s_flush_valid <= 1'b0;
    if (flush_permille == 0 || commit_now || fetch_taken || s_fetch_valid || in_reset) return;
    if (head_count != 4'(fetches) || $urandom_range(999, 0) >= flush_permille) return;
    ch = $urandom_range(1, 0);
    if (chan_uncommitted[ch].size() == 0) return;
    n = (chan_uncommitted[ch].size() >= 2 && $urandom_range(1, 0)) ? 2 : 1;
    per_class = '{default: 0};
    for (int k = 0; k < n; k++) per_class[chan_uncommitted[ch][k].cls]++;
    for (int c = 0; c < NCL; c++)
      if (per_class[c] != 0 && per_class[c] != uncommitted[c].size()) return;
    for (int k = 0; k < n; k++) begin
      frame_t f;
      f = chan_uncommitted[ch].pop_front();
      back.push_back(f);
      for (int i = 0; i < commit_q.size(); i++) begin
        if (commit_q[i] == f) begin
          commit_q.delete(i);
          commit_at.delete(i);
          break;
        end
      end
      for (int i = 0; i < chan_expect[ch].size(); i++) begin
        if (chan_expect[ch][i] == f) begin
          frame_t g;
          g = new f;
          g.flushed = 1;
          chan_expect[ch][i] = g;
          flushed_in_read++;
          break;
        end
      end
      if (f.t_done != 0) delivered--;
      f.t_done = 0;
      if (lane_seen[f.src][f.cls] > f.seq) lane_seen[f.src][f.cls] = f.seq;
      for (int i = 0; i < uncommitted[f.cls].size(); i++) begin
        if (uncommitted[f.cls][i] == f) begin
          uncommitted[f.cls].delete(i);
          break;
        end
      end
      class_inflight[f.cls]--;
      flushed_frames++;
    end
    for (int k = back.size() - 1; k >= 0; k--) unfetched[back[k].cls].push_front(back[k]);
    s_flush_valid   <= 1'b1;
    s_flush_channel <= ch[0];
    s_flush_frames  <= 2'(n);
    fetches++;
    flushes++;
  endtask

  task automatic drive_commit();
    frame_t f;
    s_commit_valid <= 1'b0;
    commit_now = 0;
    if (in_reset || commit_hold || commit_q.size() == 0 || commit_at[0] > cyc) return;
    f = commit_q.pop_front();
    void'(commit_at.pop_front());
    commit_now = 1;
    if (chan_uncommitted[f.chan].size() == 0 || chan_uncommitted[f.chan][0] != f)
      fail("commit out of fetch order on its channel");
    else void'(chan_uncommitted[f.chan].pop_front());
    s_commit_valid   <= 1'b1;
    s_commit_class   <= f.cls;
    s_commit_channel <= f.chan[0];
    if (uncommitted[f.cls].size() == 0 || uncommitted[f.cls][0] != f)
      fail("commit out of fetch order");
    else void'(uncommitted[f.cls].pop_front());
    f.committed = 1;
    commits++;
    release_lo(f);
    if (f.t_done != 0) begin
      schedule_release_hi(f, cyc + 1);
      class_inflight[f.cls]--;
    end
  endtask

  task automatic apply_releases();
    while (release_q.size() > 0 && release_at[0] <= cyc) begin
      frame_t f;
      f = release_q.pop_front();
      void'(release_at.pop_front());
      res_hi[f.cls] -= f.ncells;
    end
  endtask

  // port reset: queued and uncommitted frames are discarded, committed ones are dropped silently
  task automatic port_reset_model();
    frame_t f;
    for (int ch = 0; ch < 2; ch++) begin
      while (chan_expect[ch].size() > 0) begin
        f = chan_expect[ch].pop_front();
        if (f.committed) begin
          schedule_release_hi(f, cyc);
          f.discarded = 1;
          abandoned++;
        end
      end
      chan_offset[ch] = 0;
    end
    commit_q.delete();
    commit_at.delete();
    chan_uncommitted[0].delete();
    chan_uncommitted[1].delete();
    for (int c = 0; c < NCL; c++) begin
      class_inflight[c] = 0;
      while (uncommitted[c].size() > 0) begin
        f = uncommitted[c].pop_front();
        model_discard(f);
        if (f.t_done != 0) delivered--;
        release_lo(f);
        schedule_release_hi(f, cyc);
        f.reserved = 0;
      end
      while (unfetched[c].size() > 0) begin
        f = unfetched[c].pop_front();
        model_discard(f);
        release_lo(f);
        schedule_release_hi(f, cyc);
        f.reserved = 0;
      end
    end
    fetches = 0;
    s_fetch_valid <= 1'b0;
  endtask

  // init watchdog
  always @(posedge clk) begin
    if (!rst && !init_done && cyc > INIT_CYCLES + 64)
      $fatal(1, "watchdog: init_done still low %0d cycles after reset", cyc);
  end

  // main loop
  bit reset_done;
  bit reset_case_seen;
  bit pulse_case_seen;
  int watchdog;

  always @(posedge clk) begin
    if (!rst) begin
      observe_discard();
      apply_releases();
      observe_source();
      observe_tx();
      check_status();
      check_ready();
      observe_fetch();
      run_scenario();
      drive_fetch();
      drive_commit();
      drive_flush();
      drive_source();
      // the channels take nothing from a port reset on, which reaches the logic a cycle later
      m_tx_ready[0] <= ($urandom_range(99, 0) < tx_ready_pct) && !tx_stalled(0) && !in_reset;
      m_tx_ready[1] <= ($urandom_range(99, 0) < tx_ready_pct) && !drain_hold() && !tx_stalled(1) &&
          !in_reset;
      cyc++;
    end
  end

  // scenario steps per test
  task automatic run_scenario();
    if (test_name == "reset") run_reset();
    if (test_name == "limits") run_limits();
    if (test_name == "drain") run_drain();
    if (test_name == "reset_full") run_reset_full();
    if (test_name == "reset_burst") run_burst();
  endtask

  function automatic bit tx_stalled(int ch);
    return commit_hold && held_beats[ch] >= HOLD_BEATS;
  endfunction

  // drain: the buffer is filled with one-cell frames, then emptied with channel 1 stalled at first

  function automatic bit drain_hold();
    return test_name == "drain" && (drain_start == 0 || cyc < drain_start + DRAIN_HOLD);
  endfunction
  task automatic run_drain();
    int waiting;
    waiting = 0;
    for (int c = 0; c < NCL; c++) waiting += unfetched[c].size();
    if (egress_paused && frames_made == frames_total && waiting == frames_total &&
        cyc > last_first_grant + 64) begin
      egress_paused = 0;
      drain_start   = cyc;
      $display("[%0d] %0d frames waiting, egress starts", cyc, waiting);
    end
    if (drain_start != 0 && drain_end == 0 && delivered == frames_total) drain_end = cyc;
  endtask

  // a committed frame still being read and an uncommitted fetched frame at the reset
  function automatic bit reset_case_ready();
    int pending;
    bit partial;
    pending = 0;
    partial = 0;
    for (int c = 0; c < NCL; c++) pending += uncommitted[c].size();
    for (int ch = 0; ch < 2; ch++)
    if (chan_expect[ch].size() > 0 && chan_expect[ch][0].committed &&
          chan_expect[ch][0].len - chan_offset[ch] > 256)
      partial = 1;
    return partial && pending > 0 && frames_open() > 0;
  endfunction

  function automatic int frames_open();
    int count;
    count = 0;
    for (int s = 0; s < N; s++)
    for (int c = 0; c < NCL; c++)
    if (lane[s][c] != null && lane[s][c].reserved && lane[s][c].t_first < cyc) count++;
    return count;
  endfunction

  function automatic int classes_queued();
    int count;
    count = 0;
    for (int c = 0; c < NCL; c++) if (unfetched[c].size() > 0) count++;
    return count;
  endfunction

  // long reset with traffic arriving, then a two-cycle pulse with every class queued
  int reset_step;
  longint reset_mark;
  task automatic run_reset();
    case (reset_step)
      0: begin
        if (delivered >= frames_total / 5 && slot_phase == 3'd2 &&
            (reset_case_ready() || delivered >= frames_total / 2)) begin
          if (reset_case_ready()) reset_case_seen = 1;
          port_rst <= 1'b1;
          in_reset = 1;
          egress_paused = 1;
          port_reset_model();
          reset_mark = cyc + 1;
          reset_step = 1;
          $display("[%0d] long port reset, %0d frames to discard so far", cyc, expected_discards);
        end
      end
      1: begin
        if (cyc == reset_mark + 400) source_paused = 1;
        if (cyc >= reset_mark + 440 && slot_phase == 3'd2) begin
          port_rst <= 1'b0;
          reset_mark = cyc + 1;
          reset_step = 2;
        end
      end
      2: begin
        if (cyc == reset_mark + 200) begin
          in_reset = 0;
          source_paused = 0;
          egress_paused = 0;
          reset_step = 3;
        end
      end
      3: begin
        if (delivered >= frames_total / 2 && (classes_queued() >= 6 || delivered >= frames_total * 3 / 4)) begin
          source_paused = 1;
          reset_mark = cyc;
          reset_step = 4;
        end
      end
      4: begin
        if (cyc >= reset_mark + 24 && slot_phase == 3'd2) begin
          if (classes_queued() >= 6) pulse_case_seen = 1;
          port_rst <= 1'b1;
          in_reset = 1;
          egress_paused = 1;
          port_reset_model();
          reset_mark = cyc + 1;
          reset_step = 5;
          $display("[%0d] short port reset, %0d frames to discard so far", cyc, expected_discards);
        end
      end
      5: begin
        if (cyc == reset_mark + 1) port_rst <= 1'b0;
        if (cyc == reset_mark + 300) begin
          in_reset = 0;
          source_paused = 0;
          egress_paused = 0;
          reset_done = 1;
          reset_step = 6;
        end
      end
      default: ;
    endcase
  endtask

  // limits: class 0 closed fills its minimum and the shared pool while class 5 keeps moving
  int limits_step;
  longint limits_mark;
  task automatic run_limits();
    case (limits_step)
      0: begin
        if (res_lo[0] >= class_min[0] && shared_free_now(res_lo) < FRAME_CELLS) begin
          limits_step = 1;
          limits_mark = cyc;
          limit_phase = 1;
          $display("[%0d] class 0 holds %0d cells, shared pool full", cyc, res_lo[0]);
        end
      end
      1: begin
        if (!ready[0]) limit_low_cycles++;
        if (cyc > limits_mark + 6000) begin
          limits_step   = 2;
          limit_phase   = 0;
          class_weight  = '{0, 0, 0, 0, 0, 10, 0, 0};
          class_open[5] = 0;
          limits_mark   = cyc;
        end
      end
      2: begin
        if (res_lo[5] > 0 && shared_free_now(
                res_lo
            ) < FRAME_CELLS && !ready[5] && !formula_ready(
                res_lo, 5
            ))
          min_full_seen++;
        if (cyc > limits_mark + 3000) begin
          limits_step  = 3;
          class_open   = '{1, 1, 1, 1, 1, 1, 1, 1};
          class_weight = '{2, 1, 1, 1, 1, 4, 1, 1};
        end
      end
      default: ;
    endcase
  endtask

  // reset_full: a short port reset with the MAC stopped and the buffer full, then the same fill again
  int full_step;
  longint full_mark;
  int fetched_at_reset;
  int read_at_reset;
  int idle_checks;

  function automatic int uncommitted_count(bit read_only);
    int count;
    count = 0;
    for (int c = 0; c < NCL; c++)
    for (int i = 0; i < uncommitted[c].size(); i++)
    if (!read_only || uncommitted[c][i].t_done != 0) count++;
    return count;
  endfunction

  function automatic bit lanes_idle();
    for (int s = 0; s < N; s++) begin
      for (int c = 0; c < NCL; c++) if (lane[s][c] != null) return 0;
    end
    return granted_frame == null && drive_frame == null;
  endfunction

  task automatic check_idle();
    int model_free;
    int held;
    int space;
    int model_space;
    model_free = CELLS;
    for (int c = 0; c < NCL; c++) begin
      model_free -= res_lo[c];
      if (res_lo[c] != 0)
        fail($sformatf("model still reserves %0d cells of class %0d", res_lo[c], c));
    end
    if (dut.free_count_reg != model_free)
      fail($sformatf("%0d cells free after the reset, model %0d", dut.free_count_reg, model_free));
    for (int c = 0; c < NCL; c++) begin
      held = dut.u_queue.u_space.guar_used_reg[c] + dut.u_queue.u_space.shared_class_reg[c];
      space = dut.u_queue.u_space.avail_now[c] + dut.u_queue.u_space.shared_free_clip;
      model_space = class_space(res_lo, c);
      if (held != res_lo[c])
        fail($sformatf("class %0d holds %0d cells after the reset, model %0d", c, held, res_lo[c]));
      if (space != model_space)
        fail($sformatf(
             "class %0d has room for %0d cells after the reset, model %0d", c, space, model_space));
    end
    if (ready != '1) fail($sformatf("ready %b after the reset", ready));
    if (head_valid != '0) fail($sformatf("head_valid %b after the reset", head_valid));
    if (head_count != 4'd0) fail($sformatf("head_count %0d after the reset", head_count));
    if (seen_discards != expected_discards || discards_unseen() != 0)
      fail($sformatf(
           "%0d discard events after the reset, model %0d", seen_discards, expected_discards));
    idle_checks++;
  endtask

  // burst: one-cell frames of all classes fill the buffer with the egress stopped, and one port
  // reset discards them all at once
  int burst_step;
  longint burst_mark;
  int burst_discards;

  task automatic run_burst();
    int waiting;
    waiting = 0;
    for (int c = 0; c < NCL; c++) waiting += unfetched[c].size();
    case (burst_step)
      0: begin
        if (shared_free_now(res_lo) < FRAME_CELLS) begin
          no_new_frames = 1;
          burst_step = 1;
        end
      end
      1: begin
        if (lanes_idle() && waiting == frames_made && slot_phase == 3'd2) begin
          burst_discards = waiting;
          port_rst <= 1'b1;
          in_reset = 1;
          port_reset_model();
          burst_mark = cyc + 1;
          burst_step = 2;
          $display("[%0d] port reset with %0d frames queued", cyc, burst_discards);
        end
      end
      2: begin
        if (cyc == burst_mark + MAC_RESET_CYCLES - 1) port_rst <= 1'b0;
        if (cyc == burst_mark + 300) begin
          in_reset = 0;
          egress_paused = 0;
          no_new_frames = 0;
          reset_done = 1;
          burst_step = 3;
        end
      end
      default: ;
    endcase
  endtask

  task automatic run_reset_full();
    case (full_step)
      0: begin
        if (shared_free_now(res_lo) < FRAME_CELLS && uncommitted_count(1) > 0) begin
          no_new_frames = 1;
          full_step = 1;
        end
      end
      1: begin
        if (lanes_idle() && slot_phase == 3'd2) begin
          fetched_at_reset = uncommitted_count(0);
          read_at_reset = uncommitted_count(1);
          port_rst <= 1'b1;
          in_reset = 1;
          egress_paused = 1;
          port_reset_model();
          held_beats = '{0, 0};
          full_mark  = cyc + 1;
          full_step  = 2;
          $display("[%0d] port reset with %0d frames fetched and not committed, %0d of them read",
                   cyc, fetched_at_reset, read_at_reset);
        end
      end
      2: begin
        if (cyc == full_mark + MAC_RESET_CYCLES - 1) port_rst <= 1'b0;
        if (cyc == full_mark + 300) begin
          check_idle();
          in_reset = 0;
          egress_paused = 0;
          no_new_frames = 0;
          full_mark = cyc;
          full_step = 3;
        end
      end
      3: begin
        if (shared_free_now(res_lo) < FRAME_CELLS && cyc > full_mark + 100) begin
          $display("[%0d] buffer full again, the MAC resumes", cyc);
          commit_hold = 0;
          held_beats  = '{0, 0};
          reset_done  = 1;
          full_step   = 4;
        end
      end
      default: ;
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    frames_total = 400;
    len_min = 64;
    len_max = 2000;
    load_pct = 90;
    new_pct = 40;
    tx_ready_pct = 70;
    commit_delay_max = 40;
    fetch_idle_pct = 10;
    chan_limit = 1000;
    chan_by_class = 0;
    flush_permille = 0;
    class_weight = '{1, 1, 1, 1, 1, 1, 1, 1};
    class_open = '{1, 1, 1, 1, 1, 1, 1, 1};
    class_min = '{32, 32, 32, 32, 32, 32, 32, 32};
    case (test_name)
      "random": ;
      "small": begin
        frames_total = 1200;
        len_max = 80;
        new_pct = 100;
        tx_ready_pct = 20;
        fetch_idle_pct = 0;
      end
      "limits": begin
        frames_total = 700;
        class_weight = '{6, 0, 0, 0, 0, 4, 0, 0};
        class_open = '{0, 1, 1, 1, 1, 1, 1, 1};
        len_min = 600;
        tx_ready_pct = 90;
      end
      "drain": begin
        frames_total = 300;
        len_max = 64;
        new_pct = 100;
        load_pct = 100;
        tx_ready_pct = 100;
        fetch_idle_pct = 0;
        commit_delay_max = 8;
        egress_paused = 1;
        chan_limit = 3;
        chan_by_class = 1;
      end
      "noshared": begin
        class_min = '{64, 64, 64, 64, 64, 64, 64, 64};
        tx_ready_pct = 50;
      end
      "reset": begin
        frames_total = 300;
        tx_ready_pct = 40;
        commit_delay_max = 60;
      end
      "init":   frames_total = 100;
      "flush": begin
        frames_total = 600;
        tx_ready_pct = 30;
        commit_delay_max = 120;
        flush_permille = 200;
      end
      "reset_burst": begin
        frames_total = 700;
        len_max = 64;
        new_pct = 100;
        load_pct = 100;
        egress_paused = 1;
        class_min = '{0, 0, 0, 0, 0, 0, 0, 0};
      end
      "reset_full": begin
        frames_total = 300;
        len_max = 1518;
        commit_hold = 1;
      end
      default:  $fatal(1, "unknown test %s", test_name);
    endcase
    for (int c = 0; c < NCL; c++) cfg_class_min[c*10+:10] = class_min[c];

    if (!$value$plusargs("frames=%d", frames_total));
    cyc = 0;
    next_id = 1;
    last_first_grant = -1000;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    repeat (3) @(posedge clk);
    port_rst <= 1'b0;
    wait (init_done);
    init_cycle = cyc;
    $display("init done at cycle %0d", cyc);

    // run until every frame has left or been discarded, then let the unit settle
    watchdog = 0;
    while (!(frames_made == frames_total && delivered + expected_discards + abandoned >= frames_total &&
             commit_q.size() == 0 && release_q.size() == 0 &&
             (reset_done || (test_name != "reset" && test_name != "reset_full" &&
                             test_name != "reset_burst")))) begin
      @(posedge clk);
      watchdog++;
      if (watchdog > 400000) begin
        $display("made %0d delivered %0d discarded %0d", frames_made, delivered, expected_discards);
        for (int c = 0; c < NCL; c++)
        $display(
            "class %0d: unfetched %0d inflight %0d res_lo %0d head_valid %0b",
            c,
            unfetched[c].size(),
            class_inflight[c],
            res_lo[c],
            head_valid[c]
        );
        foreach (all_frames[i])
        if (all_frames[i].t_done == 0 && !all_frames[i].discarded)
          $display(
              "frame %0d src %0d class %0d cells %0d sched %0d first %0d complete %0d",
              all_frames[i].id,
              all_frames[i].src,
              all_frames[i].cls,
              all_frames[i].ncells,
              all_frames[i].scheduled,
              all_frames[i].t_first,
              all_frames[i].t_complete
          );
        $fatal(1, "watchdog: traffic did not drain");
      end
    end
    repeat (300) @(posedge clk);

    // conservation and final state
    if (dut.free_count_reg != CELLS)
      fail($sformatf("%0d cells free at the end", dut.free_count_reg));
    if (ready != '1) fail($sformatf("ready %b at the end", ready));
    if (head_valid != '0) fail($sformatf("head_valid %b at the end", head_valid));
    for (int c = 0; c < NCL; c++)
    if (res_lo[c] != 0 || res_hi[c] != 0) fail("model reservation left");
    if (seen_discards != expected_discards)
      fail($sformatf("%0d discard events, model %0d", seen_discards, expected_discards));
    for (int c = 0; c < NCL; c++)
    if (discard_at[c].size() != 0)
      fail($sformatf(
           "%0d discards of class %0d never reported, model %0d",
           discard_at[c].size(),
           c,
           discard_class_count[c]
           ));
    if (delivered == 0 || fetches + commits == 0) fail("no frame delivered");
    // the drain test never fills the buffer, so its ready is only checked high
    if (head_checks == 0 || (ready_low_checks == 0 && test_name != "drain") || ready_high_checks == 0)
      fail($sformatf(
           "checks not exercised: head %0d low %0d high %0d",
           head_checks,
           ready_low_checks,
           ready_high_checks
           ));
    if (test_name == "drain") begin
      // one cell read and one fetch per slot, eight beats on the bus per slot
      if (drain_end == 0) fail("drain not measured");
      else if (drain_end - drain_start > frames_total * 8 + DRAIN_HOLD + 64)
        fail($sformatf(
             "drain took %0d cycles for %0d one-cell frames", drain_end - drain_start, frames_total
             ));
      // channel 0 must keep the bus while channel 1 is stalled
      if (drain_alone < DRAIN_HOLD / 8 - 10)
        fail($sformatf("only %0d frames on channel 0 while channel 1 was stalled", drain_alone));
      $display("drain: %0d frames in %0d cycles, %0d of them on channel 0 alone", frames_total,
               drain_end - drain_start, drain_alone);
    end
    if (test_name == "limits") begin
      if (limit_low_cycles < 1000)
        fail($sformatf("closed class ready low only %0d cycles", limit_low_cycles));
      if (limit_flow_frames < 10)
        fail($sformatf(
             "only %0d frames of other classes while class 0 was closed", limit_flow_frames));
      if (min_full_seen == 0) fail("class at its minimum with the shared pool full never seen");
    end
    if (test_name == "init" && init_cycle != INIT_CYCLES)
      fail($sformatf(
           "init_done raised %0d cycles after reset, expected %0d", init_cycle, INIT_CYCLES));
    if (test_name == "reset_burst" && (!reset_done || burst_discards < 400))
      fail($sformatf("burst reset discarded %0d frames, at least 400 wanted", burst_discards));
    if (test_name == "reset_full") begin
      if (!reset_done || idle_checks != 1) fail("the reset with a full buffer did not run");
      if (read_at_reset == 0) fail("no fully read, uncommitted frame at the reset");
    end
    if (test_name == "reset") begin
      if (!reset_done || expected_discards == 0) fail("port reset did not discard");
      if (!reset_case_seen)
        fail("no committed frame in mid-read with an uncommitted one at the reset");
      if (!pulse_case_seen) fail("short reset found fewer than six classes queued");
    end

    $display(
        "%s: %0d frames delivered, %0d discarded, %0d cut off, %0d cells, %0d fetches, %0d commits",
        test_name, delivered, expected_discards, abandoned, cells_sent, fetches_total, commits);
    begin
      string per_class;
      per_class = "";
      for (int c = 0; c < NCL; c++)
      per_class = {per_class, $sformatf(" %0d", discard_class_count[c])};
      $display("discards per class%s, longest lag %0d cycles", per_class, discard_lag_max);
    end
    $display("checks: %0d status, %0d ready low, %0d ready high, %0d cycles", head_checks,
             ready_low_checks, ready_high_checks, cyc);
    if (test_name == "flush") begin
      $display("flush: %0d flushes returned %0d frames, %0d of them still being read", flushes,
               flushed_frames, flushed_in_read);
      if (flushes < 20 || flushed_in_read == 0 || flushed_in_read == flushed_frames ||
          flushed_frames == flushes)
        fail("flushes of one and two frames, and of a frame being read, not all exercised");
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
