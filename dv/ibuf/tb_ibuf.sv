`include "alk_defs.vh"

module tb_ibuf;

  localparam int N = 16;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int NV = N * NC;
  localparam int PORT_ID = 5;
  localparam int CELLS = 1024;
  localparam int DESCS = 2048;

  typedef enum int {
    PENDING,
    ACCEPTED,
    FREED,
    DROPPED
  } outcome_t;

  class frame_t;
    int id;
    int len;
    int need;
    int alloc;
    bit trunc;
    byte unsigned data[];
    int cls;
    logic [15:0] mask;
    bit de;
    bit ptp;
    bit vdrop;
    bit err;
    bit started;
    bit complete;
    bit verdict_sent;
    outcome_t outcome;
    int copies_left;
  endclass

  class delivery_t;
    int start;
    frame_t frame;
    int cell_index;
    int out;
    int cls;
  endclass

  // clocks, reset and slot phase
  logic clk = 1'b0;
  logic mac_clk = 1'b0;
  logic rst = 1'b1;
  logic port_rst_mac = 1'b1;
  logic [2:0] slot_phase;

  always #0.9375 clk = ~clk;
  always #3.2 mac_clk = ~mac_clk;

  always_ff @(posedge clk) begin
    if (rst) slot_phase <= 3'd0;
    else slot_phase <= slot_phase + 3'd1;
  end

  // DUT ports
  logic s_beat_valid = 1'b0;
  logic arm_first = 1'b0;
  int epoch = 0;
  logic [63:0] s_beat_data = '0;
  logic [7:0] s_beat_keep = '0;
  logic s_beat_last = 1'b0;
  logic s_beat_error = 1'b0;
  logic s_verdict_valid = 1'b0;
  logic [`ALK_VER_W-1:0] s_verdict_data = '0;
  logic [NV-1:0] obuf_ready = '1;
  logic [NV-1:0] elig;
  logic [NV-1:0] head_last;
  logic [NV-1:0] elig_after;
  logic [NV-1:0] head_first;
  logic grant_valid = 1'b0;
  logic [3:0] grant_out = '0;
  logic [2:0] grant_class = '0;
  logic m_cell_valid;
  logic m_cell_first;
  logic [63:0] m_cell_data;
  logic [`ALK_CH_W-1:0] m_cell_hdr;
  logic [NC-1:0] pause_req;
  logic evt_drop;
  logic [2:0] evt_drop_class;
  logic evt_pfc;
  logic evt_pause;
  int exp_drop_class[8];
  int got_drop_class[8];
  int got_pfc_events = 0;
  int got_pause_events = 0;
  int mac_raises = 0;
  logic [7:0] pfc_seen = '0;
  logic init_done;

  // configuration
  logic [NC-1:0] cfg_lossless_mask = '0;
  logic cfg_pause_mode = 1'b0;
  int cell_min[NC];
  int cell_max[NC];
  int cell_xoff[NC];
  int cell_xon[NC];
  int desc_min[NC];
  int desc_max[NC];
  int desc_xoff[NC];
  int desc_xon[NC];
  int de_limit;
  int voq_alpha;
  logic [NC*11-1:0] cfg_cell_min;
  logic [NC*11-1:0] cfg_cell_max;
  logic [NC*11-1:0] cfg_cell_xoff;
  logic [NC*11-1:0] cfg_cell_xon;
  logic [NC*12-1:0] cfg_desc_min;
  logic [NC*12-1:0] cfg_desc_max;
  logic [NC*12-1:0] cfg_desc_xoff;
  logic [NC*12-1:0] cfg_desc_xon;

  always_comb begin
    for (int c = 0; c < NC; c++) begin
      cfg_cell_min[c*11+:11]  = 11'(cell_min[c]);
      cfg_cell_max[c*11+:11]  = 11'(cell_max[c]);
      cfg_cell_xoff[c*11+:11] = 11'(cell_xoff[c]);
      cfg_cell_xon[c*11+:11]  = 11'(cell_xon[c]);
      cfg_desc_min[c*12+:12]  = 12'(desc_min[c]);
      cfg_desc_max[c*12+:12]  = 12'(desc_max[c]);
      cfg_desc_xoff[c*12+:12] = 12'(desc_xoff[c]);
      cfg_desc_xon[c*12+:12]  = 12'(desc_xon[c]);
    end
  end

  alk_ibuf #(
      .NUM_PORTS(N),
      .PORT_ID  (PORT_ID)
  ) dut (
      .clk              (clk),
      .rst              (rst),
      .mac_clk          (mac_clk),
      .port_rst_mac     (port_rst_mac),
      .slot_phase       (slot_phase),
      .s_beat_valid     (s_beat_valid || (arm_first && init_done)),
      .s_beat_data      (s_beat_data),
      .s_beat_keep      (s_beat_keep),
      .s_beat_last      (s_beat_last),
      .s_beat_error     (s_beat_error),
      .s_verdict_valid  (s_verdict_valid),
      .s_verdict_data   (s_verdict_data),
      .obuf_ready       (obuf_ready),
      .elig             (elig),
      .head_last        (head_last),
      .elig_after       (elig_after),
      .head_first       (head_first),
      .grant_valid      (grant_valid),
      .grant_out        (grant_out),
      .grant_class      (grant_class),
      .m_cell_valid     (m_cell_valid),
      .m_cell_first     (m_cell_first),
      .m_cell_data      (m_cell_data),
      .m_cell_hdr       (m_cell_hdr),
      .pause_req          (pause_req),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_pause_mode   (cfg_pause_mode),
      .cfg_cell_min     (cfg_cell_min),
      .cfg_cell_max     (cfg_cell_max),
      .cfg_cell_xoff    (cfg_cell_xoff),
      .cfg_cell_xon     (cfg_cell_xon),
      .cfg_desc_min     (cfg_desc_min),
      .cfg_desc_max     (cfg_desc_max),
      .cfg_desc_xoff    (cfg_desc_xoff),
      .cfg_desc_xon     (cfg_desc_xon),
      .cfg_de_limit     (11'(de_limit)),
      .cfg_voq_alpha    (4'(voq_alpha)),
      .evt_drop         (evt_drop),
      .evt_drop_class   (evt_drop_class),
      .evt_pfc          (evt_pfc),
      .evt_pause        (evt_pause),
      .init_done        (init_done)
  );

  // test knobs
  string test_name;
  int errors = 0;
  int cyc = 0;
  int idle_pct = 0;
  int gap_min = 3;
  int gap_max = 12;
  int len_min = 64;
  int len_max = 1518;
  int mcast_pct = 10;
  int vdrop_pct = 0;
  int err_pct = 0;
  int runt_pct = 0;
  int empty_pct = 0;
  int de_pct = 0;
  int ptp_pct = 10;
  int verdict_delay_max = 40;
  int class_pool[$];
  int grant_pct = 80;
  int ready_flip_pct = 0;
  bit grants_on = 1'b1;
  bit quiet_mode = 1'b0;
  bit exact_mode = 1'b0;
  int throttle_cells = 450;
  int throttle_descs = 1500;
  logic [N-1:0] paused = '0;
  logic [15:0] fixed_mask = '0;
  int fixed_len = 0;
  bit honour_pfc = 1'b0;
  int pfc_class = 0;
  int pfc_reaction = 64;

  // reference model state
  frame_t frames[$];
  int proc_idx = 0;
  int verdict_idx = 0;
  int m_used = 0;
  int m_cc[NC];
  int m_dc[NC];
  int m_ctot = 0;
  int m_dtot = 0;
  int m_q[N][NC];
  frame_t vq[N][NC][$];
  int vq_cell[N][NC];
  delivery_t expect_q[$];
  int exp_drops = 0;
  int got_drops = 0;
  int accepted = 0;
  int freed = 0;
  int copies_expected = 0;
  int copies_delivered = 0;
  int cells_delivered = 0;
  int lossless_drops = 0;
  int pfc_rises = 0;
  int hits_cell_max = 0;
  int hits_de = 0;
  int hits_voq = 0;
  int hits_desc = 0;
  int hits_no_desc = 0;
  int hits_trunc = 0;
  int hits_min = 0;
  int hits_lossless = 0;

  `define CHECK(cond, msg) \
    if (!(cond)) begin \
      errors++; \
      $error msg; \
      if (errors >= 50) $fatal(1, "too many errors"); \
    end

  // admission at the verdict
  function automatic void evaluate(frame_t f);
    int k = $countones(f.mask);
    int c = f.cls;
    int n = f.need;
    bit lossy = !cfg_lossless_mask[c];
    bit no_desc, in_min, voq_over, fail_cell, fail_desc;
    int voq_limit;
    if (f.vdrop || f.err || k == 0) begin
      f.outcome = FREED;
      freed++;
      m_used -= f.alloc;
      return;
    end
    if (f.trunc) begin
      hits_trunc++;
      f.outcome = DROPPED;
      exp_drops++;
      exp_drop_class[c]++;
      if (!lossy) lossless_drops++;
      m_used -= f.alloc;
      return;
    end
    no_desc = m_dtot + k > DESCS;
    in_min = m_cc[c] + n <= cell_min[c];
    voq_limit = (CELLS - m_ctot) >> voq_alpha;
    voq_over = 1'b0;
    for (int o = 0; o < N; o++) if (f.mask[o] && m_q[o][c] + n > voq_limit) voq_over = 1'b1;
    fail_cell = !in_min && (m_cc[c] + n > cell_max[c] || (f.de && m_ctot + n > de_limit) ||
                            voq_over);
    fail_desc = (m_dc[c] + k > desc_min[c]) && (m_dc[c] + k > desc_max[c]);
    if (no_desc) hits_no_desc++;
    if (lossy && !in_min && m_cc[c] + n > cell_max[c]) hits_cell_max++;
    if (lossy && !in_min && f.de && m_ctot + n > de_limit) hits_de++;
    if (lossy && !in_min && voq_over) hits_voq++;
    if (lossy && fail_desc) hits_desc++;
    if (lossy && in_min && (m_cc[c] + n > cell_max[c] || (f.de && m_ctot + n > de_limit) || voq_over))
      hits_min++;
    if (!lossy && (fail_cell || fail_desc)) hits_lossless++;
    if (no_desc || (lossy && (fail_cell || fail_desc))) begin
      f.outcome = DROPPED;
      exp_drops++;
      exp_drop_class[c]++;
      if (!lossy) lossless_drops++;
      m_used -= f.alloc;
      if (!exact_mode) begin
        errors++;
        $error("frame %0d would be dropped in a test that expects no drops", f.id);
      end
      return;
    end
    f.outcome = ACCEPTED;
    accepted++;
    f.copies_left = k;
    copies_expected += k;
    m_cc[c] += n;
    m_ctot += n;
    m_dc[c] += k;
    m_dtot += k;
    for (int o = 0; o < N; o++) begin
      if (f.mask[o]) begin
        m_q[o][c] += n;
        vq[o][c].push_back(f);
      end
    end
  endfunction

  bit verbose = 1'b0;

  function automatic void model_process();
    while (proc_idx < frames.size() && frames[proc_idx].complete && frames[proc_idx].verdict_sent)
    begin
      evaluate(frames[proc_idx]);
      if (verbose)
        $display(
            "%0d: frame %0d len %0d class %0d mask %h trunc %0b -> %s",
            cyc,
            proc_idx,
            frames[proc_idx].len,
            frames[proc_idx].cls,
            frames[proc_idx].mask,
            frames[proc_idx].trunc,
            frames[proc_idx].outcome.name()
        );
      proc_idx++;
    end
  endfunction

  function automatic frame_t make_frame();
    frame_t f = new();
    int pick;
    f.id   = frames.size();
    f.len  = fixed_len != 0 ? fixed_len : $urandom_range(len_max, len_min);
    f.need = (f.len + 63) / 64;
    f.data = new[f.len];
    foreach (f.data[i]) f.data[i] = 8'($urandom);
    pick  = $urandom_range(class_pool.size() - 1);
    f.cls = class_pool[pick];
    if (fixed_mask != 0) begin
      f.mask = fixed_mask;
    end else if ($urandom_range(99) < mcast_pct) begin
      f.mask = 16'($urandom) & ~(16'd1 << PORT_ID);
      if (f.mask == 0) f.mask = 16'd1;
    end else begin
      int o;
      do o = $urandom_range(N - 1); while (o == PORT_ID);
      f.mask = 16'd1 << o;
    end
    f.de = $urandom_range(99) < de_pct;
    f.ptp = $urandom_range(99) < ptp_pct;
    f.vdrop = $urandom_range(99) < vdrop_pct;
    f.err = $urandom_range(99) < err_pct;
    // runts come with the error flag, as the receive side sends them
    if (fixed_len == 0 && $urandom_range(99) < runt_pct) begin
      f.len  = $urandom_range(63, 1);
      f.need = 1;
      f.data = new[f.len];
      foreach (f.data[i]) f.data[i] = 8'($urandom);
      f.err = 1'b1;
    end
    if ($urandom_range(99) < empty_pct) f.mask = '0;
    f.outcome = PENDING;
    return f;
  endfunction

  // beats
  task automatic drive_frame(frame_t f, bit armed = 1'b0);
    int beats = (f.len + 7) / 8;
    int avail = CELLS - m_used;
    int most = avail < `ALK_FRAME_CELLS_MAX ? avail : `ALK_FRAME_CELLS_MAX;
    f.alloc = f.need <= most ? f.need : most;
    f.trunc = f.need > most;
    m_used += f.alloc;
    for (int b = 0; b < beats; b++) begin
      // the first beat waits on init_done itself, so it lands in the first ready cycle
      if (armed && b == 0) begin
        for (int i = 0; i < 8; i++) begin
          s_beat_data[i*8+:8] <= f.data[i];
          s_beat_keep[i] <= 1'b1;
        end
        s_beat_last <= 1'b0;
        arm_first   <= 1'b1;
        do @(posedge clk); while (!init_done);
        arm_first <= 1'b0;
        f.started = 1'b1;
        continue;
      end
      while ($urandom_range(
          99
      ) < idle_pct) begin
        s_beat_valid <= 1'b0;
        @(posedge clk);
      end
      s_beat_valid <= 1'b1;
      for (int i = 0; i < 8; i++) begin
        s_beat_data[i*8+:8] <= (b * 8 + i < f.len) ? f.data[b*8+i] : 8'($urandom);
        s_beat_keep[i] <= (b * 8 + i < f.len);
      end
      s_beat_last  <= (b == beats - 1);
      s_beat_error <= (b == beats - 1) && f.err;
      @(posedge clk);
      f.started = 1'b1;
    end
  endtask

  // Valid is assigned once per cycle: the caller drops it only where no beat
  // follows, so two assignments never meet in one time step.
  task automatic idle_beats(int cycles);
    s_beat_valid <= 1'b0;
    s_beat_last  <= 1'b0;
    s_beat_error <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // Staging model: a word is stored at a frame's fourth beat of each word or
  // its last beat, four words at most, one written at each of phases 3 and 7.
  int rx_idx = 0;
  int rx_beat = 0;
  bit rx_trunc = 1'b0;
  int stage_count = 0;
  int stage_truncs = 0;

  always @(posedge clk) begin
    if (rst) begin
      rx_beat = 0;
      rx_trunc = 1'b0;
      stage_count = 0;
    end else begin
      automatic bit full = stage_count == 4;
      automatic bit pushed = 1'b0;
      automatic bit popped = stage_count > 0 && (slot_phase == 3'd3 || slot_phase == 3'd7);
      if (dut.s_beat_valid && init_done) begin
        automatic frame_t f = frames[rx_idx];
        if (!rx_trunc && (rx_beat % 4 == 3 || s_beat_last)) begin
          if (full) begin
            automatic int got = rx_beat / 8 + 1;
            rx_trunc = 1'b1;
            stage_truncs++;
            if (!f.trunc) begin
              m_used -= f.alloc - got;
              f.alloc = got;
              f.trunc = 1'b1;
            end
          end else begin
            pushed = 1'b1;
          end
        end
        rx_beat++;
        if (s_beat_last) begin
          rx_beat  = 0;
          rx_trunc = 1'b0;
          rx_idx++;
          f.complete = 1'b1;
          model_process();
        end
      end
      stage_count = stage_count + int'(pushed) - int'(popped);
    end
  end

  // pfc as seen by the MAC, within one frame and the synchronizer of the model's counts
  localparam int PFC_SLACK = 40;
  realtime pfc_rise_time = 0;
  logic pfc_mac = 1'b0;
  always @(posedge mac_clk) begin
    if (pause_req[pfc_class] && !pfc_mac) begin
      pfc_rise_time = $realtime;
      pfc_rises++;
      if (honour_pfc) begin
        `CHECK(
            (m_dc[pfc_class] >= desc_xoff[pfc_class] - PFC_SLACK || m_cc[pfc_class] >= cell_xoff[pfc_class] - PFC_SLACK) && m_dc[pfc_class] <= desc_xoff[pfc_class] + PFC_SLACK && m_cc[pfc_class] <= cell_xoff[pfc_class] + PFC_SLACK,
            ("pfc rose with %0d descriptors and %0d cells", m_dc[pfc_class], m_cc[pfc_class]))
      end
    end
    if (!pause_req[pfc_class] && pfc_mac && honour_pfc) begin
      `CHECK(
          m_dc[pfc_class] <= desc_xon[pfc_class] + PFC_SLACK && m_cc[pfc_class] <= cell_xon[pfc_class] + PFC_SLACK && (m_dc[pfc_class] >= desc_xon[pfc_class] - PFC_SLACK || m_cc[pfc_class] >= cell_xon[pfc_class] - PFC_SLACK),
          ("pfc fell with %0d descriptors and %0d cells", m_dc[pfc_class], m_cc[pfc_class]))
    end
    pfc_mac <= pause_req[pfc_class];
  end

  // requests raised, as the MAC sees them
  // the synchronizer may start from drawn values, so its first cycles are not counted
  int mac_settle = 0;
  always @(posedge mac_clk) begin
    if (port_rst_mac || rst) mac_settle = 0;
    else if (mac_settle < 8) mac_settle++;
    if (mac_settle == 8 && |(pause_req & ~pfc_seen)) mac_raises++;
    pfc_seen <= pause_req;
  end

  // The request follows every settled change with no hold of its own, since transmission selection
  // paces pfc_req, so changes closer than PFC_HOLD MAC cycles must be seen. A settled request must
  // reach pause_req within PFC_LATENCY MAC cycles.
  localparam int PFC_HOLD = 24;
  localparam int PFC_LATENCY = 28;
  bit hold_checks = 1'b0;
  bit pause_checks = 1'b0;
  bit hold_after_reset = 1'b1;
  int hold_since = PFC_HOLD;
  int hold_changes = 0;
  int hold_short = 0;
  logic [NC-1:0] hold_prev = '0;
  always @(posedge mac_clk) begin
    if (hold_after_reset) begin
      hold_since = PFC_HOLD;
    end else begin
      hold_since++;
      if (pause_req !== hold_prev) begin
        hold_changes++;
        if (hold_checks && hold_since < PFC_HOLD) hold_short++;
        hold_since = 0;
      end
    end
    if (pause_checks && !port_rst_mac) begin
      `CHECK(pause_req == '0 || pause_req == '1, ("pause_req %b in PAUSE mode", pause_req))
    end
    hold_prev = pause_req;
    hold_after_reset = port_rst_mac;
  end

  function automatic bit sender_paused();
    if (!honour_pfc || !pfc_mac) return 1'b0;
    return ($realtime - pfc_rise_time) >= pfc_reaction * 6.4;
  endfunction

  // flow control against the model at quiet points, where its counts are exact
  bit flow_checks = 1'b0;
  bit exp_xoff[NC];
  bit exp_pause = 1'b0;
  int flow_compares = 0;

  function automatic void flow_update();
    bit on, off;
    for (int c = 0; c < NC; c++) begin
      on  = m_cc[c] >= cell_xoff[c] || m_dc[c] >= desc_xoff[c];
      off = m_cc[c] <= cell_xon[c] && m_dc[c] <= desc_xon[c];
      if (!cfg_lossless_mask[c]) exp_xoff[c] = 1'b0;
      else if (on) exp_xoff[c] = 1'b1;
      else if (off) exp_xoff[c] = 1'b0;
    end
    on  = m_ctot >= cell_xoff[0] || m_dtot >= desc_xoff[0];
    off = m_ctot <= cell_xon[0] && m_dtot <= desc_xon[0];
    if (on) exp_pause = 1'b1;
    else if (off) exp_pause = 1'b0;
  endfunction

  task automatic check_flow();
    logic [NC-1:0] want;
    repeat (PFC_LATENCY) @(posedge mac_clk);
    flow_update();
    for (int c = 0; c < NC; c++) want[c] = cfg_pause_mode ? exp_pause : exp_xoff[c];
    `CHECK(
        pause_req == want,
        ("pause_req %b, model %b with %0d cells and %0d descriptors", pause_req, want, m_ctot, m_dtot))
    flow_compares++;
  endtask

  task automatic send_frames(int count, int time_limit);
    int start_cyc = cyc;
    for (int i = 0; i < count; i++) begin
      frame_t f;
      int gap = $urandom_range(gap_max, gap_min);
      if (gap > 0) idle_beats(gap);
      while (sender_paused() || (frames.size() - verdict_idx) > 8 ||
             (!exact_mode && (m_used > throttle_cells || m_dtot > throttle_descs))) begin
        idle_beats(1);
        if (time_limit > 0 && cyc - start_cyc > time_limit) return;
      end
      f = make_frame();
      frames.push_back(f);
      drive_frame(f);
      if (quiet_mode) begin
        idle_beats(1);
        while (f.outcome == PENDING) @(posedge clk);
        repeat (40) @(posedge clk);
        if (flow_checks) check_flow();
      end
    end
    idle_beats(1);
  endtask

  // verdicts in frame order, before or after the last beat
  initial begin
    forever begin
      @(posedge clk);
      if (!rst && verdict_idx < frames.size() && frames[verdict_idx].started) begin
        automatic frame_t f = frames[verdict_idx];
        automatic logic [`ALK_VER_W-1:0] v = '0;
        automatic int my_epoch = epoch;
        // a runt has no lookup, so no verdict comes for it
        if (f.len < 64) begin
          f.verdict_sent = 1'b1;
          verdict_idx++;
          model_process();
          continue;
        end
        repeat ($urandom_range(verdict_delay_max)) @(posedge clk);
        if (my_epoch != epoch || rst) continue;
        v[`ALK_VER_DROP] = f.vdrop;
        v[`ALK_VER_REASON] = f.vdrop ? `ALK_DROP_GATE : `ALK_DROP_NONE;
        v[`ALK_VER_MASK] = f.mask;
        v[`ALK_VER_CLASS] = 3'(f.cls);
        v[`ALK_VER_DE] = f.de;
        v[`ALK_VER_PTP] = f.ptp;
        v[`ALK_VER_LEN] = 11'(f.len);
        s_verdict_valid <= 1'b1;
        s_verdict_data  <= v;
        @(posedge clk);
        s_verdict_valid <= 1'b0;
        f.verdict_sent = 1'b1;
        verdict_idx++;
        model_process();
      end
    end
  end

  // scheduler model and cell monitor
  always @(posedge clk) begin
    if (rst) begin
      grant_valid <= 1'b0;
    end else begin
      cyc++;
      if (evt_drop) begin
        got_drops++;
        got_drop_class[evt_drop_class]++;
      end
      if (evt_pfc) got_pfc_events++;
      if (evt_pause) got_pause_events++;
      if (verbose && dut.s_beat_valid)
        $display(
            "%0d: beat last %0b keep %h stage %0d", cyc, s_beat_last, s_beat_keep, stage_count
        );

      // delivered cell against the model
      if (expect_q.size() > 0 && cyc >= expect_q[0].start) begin
        automatic delivery_t d = expect_q[0];
        automatic int b = cyc - d.start;
        `CHECK(
            m_cell_valid && (m_cell_first == (b == 0)),
            ("cell beat %0d of frame %0d missing (valid %0b first %0b)", b, d.frame.id, m_cell_valid, m_cell_first))
        begin
          automatic logic [`ALK_CH_W-1:0] want = '0;
          if (b == 0) begin
            want[`ALK_CH_FIRST] = d.cell_index == 0;
            want[`ALK_CH_LAST]  = d.cell_index == d.frame.need - 1;
            want[`ALK_CH_SRC]   = 4'(PORT_ID);
            want[`ALK_CH_CLASS] = 3'(d.cls);
            want[`ALK_CH_LEN]   = 11'(d.frame.len);
            want[`ALK_CH_PTP]   = d.frame.ptp;
            want[`ALK_CH_DE]    = d.frame.de;
          end
          `CHECK(m_cell_hdr == want,
                 ("header %h on beat %0d, expected %h, frame %0d cell %0d",
                                      m_cell_hdr, b, want, d.frame.id, d.cell_index))
        end
        for (int i = 0; i < 8; i++) begin
          automatic int at = d.cell_index * 64 + b * 8 + i;
          if (at < d.frame.len) begin
            `CHECK(
                m_cell_data[i*8+:8] == d.frame.data[at],
                ("frame %0d byte %0d is %h, expected %h", d.frame.id, at, m_cell_data[i*8+:8], d.frame.data[at]))
          end
        end
        if (b == 7) begin
          void'(expect_q.pop_front());
          cells_delivered++;
        end
      end else begin
        `CHECK(!m_cell_valid, ("unexpected cell beat at cycle %0d", cyc))
      end

      // the granted VOQ against the model
      if (grant_valid) begin
        automatic int o = grant_out;
        automatic int c = grant_class;
        `CHECK(elig[o*NC+c], ("grant to VOQ %0d/%0d that is not eligible", o, c))
        if (vq[o][c].size() == 0) begin
          errors++;
          $error("VOQ %0d/%0d eligible but empty in the model", o, c);
        end else begin
          automatic frame_t f = vq[o][c][0];
          automatic int ci = vq_cell[o][c];
          automatic delivery_t d = new();
          `CHECK(head_first[o*NC+c] == (ci == 0) && head_last[o*NC+c] == (ci == f.need - 1),
                 ("VOQ %0d/%0d head flags %0b%0b, model cell %0d of %0d", o, c,
                  head_first[o*NC+c], head_last[o*NC+c], ci, f.need))
          if (ci == 0) begin
            `CHECK(obuf_ready[o*NC+c], ("first cell granted while obuf not ready"))
          end
          d.start = cyc + 8;
          d.frame = f;
          d.cell_index = ci;
          d.out = o;
          d.cls = c;
          expect_q.push_back(d);
          m_q[o][c]--;
          if (ci == f.need - 1) begin
            void'(vq[o][c].pop_front());
            vq_cell[o][c] = 0;
            m_dc[c]--;
            m_dtot--;
            copies_delivered++;
            f.copies_left--;
            if (f.copies_left == 0) begin
              m_cc[c] -= f.need;
              m_ctot -= f.need;
              m_used -= f.need;
            end
          end else begin
            vq_cell[o][c] = ci + 1;
          end
        end
      end

      // next slot's grant is driven for phase 7
      grant_valid <= 1'b0;
      if (slot_phase == 3'd6 && grants_on && init_done && $urandom_range(99) < grant_pct) begin
        automatic int cand[$];
        for (int v = 0; v < NV; v++) if (elig[v] && !paused[v/NC]) cand.push_back(v);
        if (cand.size() > 0) begin
          automatic int v = cand[$urandom_range(cand.size()-1)];
          grant_valid <= 1'b1;
          grant_out   <= 4'(v / NC);
          grant_class <= 3'(v % NC);
        end
      end

      // obuf ready changes take effect from phase 0
      if (slot_phase == 3'd7) begin
        for (int v = 0; v < NV; v++) begin
          if (paused[v/NC]) obuf_ready[v] <= 1'b0;
          else if ($urandom_range(999) < ready_flip_pct * 10) obuf_ready[v] <= ~obuf_ready[v];
          else if (ready_flip_pct == 0) obuf_ready[v] <= 1'b1;
        end
      end
    end
  end

  // helpers
  task automatic config_default();
    cfg_lossless_mask = '0;
    cfg_pause_mode = 1'b0;
    for (int c = 0; c < NC; c++) begin
      cell_min[c]  = 0;
      cell_max[c]  = CELLS;
      cell_xoff[c] = 2047;
      cell_xon[c]  = 2047;
      desc_min[c]  = 0;
      desc_max[c]  = DESCS;
      desc_xoff[c] = 4095;
      desc_xon[c]  = 4095;
    end
    de_limit  = 2047;
    voq_alpha = 0;
  endtask

  task automatic reset_model();
    frames.delete();
    rx_idx = 0;
    proc_idx = 0;
    verdict_idx = 0;
    m_used = 0;
    m_ctot = 0;
    m_dtot = 0;
    expect_q.delete();
    for (int c = 0; c < NC; c++) begin
      m_cc[c] = 0;
      m_dc[c] = 0;
      for (int o = 0; o < N; o++) begin
        m_q[o][c] = 0;
        vq[o][c].delete();
        vq_cell[o][c] = 0;
      end
    end
  endtask

  task automatic wait_processed();
    while (proc_idx < frames.size()) @(posedge clk);
  endtask

  task automatic drain();
    int guard = 0;
    wait_processed();
    // let the DUT finish its own verdicts before anything is freed
    repeat (100) @(posedge clk);
    paused = '0;
    grants_on = 1'b1;
    grant_pct = 100;
    ready_flip_pct = 0;
    while (guard < 400000) begin
      bit busy = expect_q.size() > 0;
      for (int o = 0; o < N; o++) for (int c = 0; c < NC; c++) if (vq[o][c].size() > 0) busy = 1;
      if (!busy) break;
      @(posedge clk);
      guard++;
    end
    repeat (100) @(posedge clk);
  endtask

  task automatic check_empty();
    `CHECK(expect_q.size() == 0, ("cells still expected"))
    for (int o = 0; o < N; o++)
      for (int c = 0; c < NC; c++)
        `CHECK(vq[o][c].size() == 0, ("VOQ %0d/%0d not drained in the model", o, c))
    `CHECK(dut.u_free.used_reg == 0, ("%0d cells still used", dut.u_free.used_reg))
    `CHECK(dut.u_free.count_reg + dut.u_free.spare_level == CELLS,
           ("free list holds %0d cells", dut.u_free.count_reg + dut.u_free.spare_level))
    `CHECK(
        dut.u_voq.u_pool.ram_count_reg + dut.u_voq.u_pool.spare_count_reg == DESCS,
        ("descriptor pool holds %0d", dut.u_voq.u_pool.ram_count_reg + dut.u_voq.u_pool.spare_count_reg))
    `CHECK(dut.u_admit.total_cells_reg == 0 && dut.u_admit.total_descs_reg == 0,
           ("occupancy counters not zero"))
    `CHECK(dut.elig == '0, ("eligible VOQ left after drain"))
    `CHECK(got_drops == exp_drops,
           ("evt_drop pulsed %0d times, model expects %0d", got_drops, exp_drops))
    for (int c = 0; c < NC; c++)
      `CHECK(got_drop_class[c] == exp_drop_class[c],
             ("class %0d: %0d drop events, model expects %0d", c, got_drop_class[c], exp_drop_class[c]))
    // a request seen at the MAC was counted in the core
    `CHECK(mac_raises == 0 || got_pfc_events + got_pause_events > 0,
           ("%0d requests raised at the MAC, no pfc or pause event", mac_raises))
    `CHECK(copies_delivered == copies_expected,
           ("%0d copies delivered, %0d expected", copies_delivered, copies_expected))
  endtask

  task automatic start_up();
    rst = 1'b1;
    port_rst_mac = 1'b1;
    repeat (5) @(posedge clk);
    rst <= 1'b0;
    port_rst_mac <= 1'b0;
    @(posedge clk);
    while (!init_done) @(posedge clk);
  endtask

  // tests
  task automatic test_random();
    class_pool = '{0, 1, 2, 3, 4, 5, 6, 7};
    mcast_pct = 15;
    vdrop_pct = 5;
    err_pct = 5;
    runt_pct = 5;
    empty_pct = 2;
    de_pct = 20;
    ready_flip_pct = 5;
    idle_pct = 40;
    send_frames(220, 0);
    drain();
  endtask

  task automatic test_mcast();
    class_pool = '{1, 4, 6};
    mcast_pct = 90;
    len_min = 64;
    len_max = 300;
    vdrop_pct = 3;
    err_pct = 3;
    ready_flip_pct = 10;
    idle_pct = 20;
    gap_min = 3;
    gap_max = 6;
    send_frames(250, 0);
    drain();
  endtask

  task automatic test_limits();
    exact_mode = 1'b1;
    for (int round = 0; round < 6; round++) begin
      config_default();
      cfg_lossless_mask = 8'b0000_1000;
      for (int c = 0; c < NC; c++) begin
        cell_min[c] = $urandom_range(12);
        cell_max[c] = $urandom_range(120, 10);
        desc_min[c] = $urandom_range(6);
        desc_max[c] = $urandom_range(90, 8);
        // minimums above the maximums on some classes
        if (round >= 3 && c % 2 == 0) begin
          cell_min[c] = $urandom_range(80, 30);
          cell_max[c] = $urandom_range(20, 4);
          desc_min[c] = $urandom_range(40, 15);
          desc_max[c] = $urandom_range(10, 2);
        end
        // the VOQ limit dominates
        if (round == 5) begin
          cell_min[c] = 0;
          cell_max[c] = CELLS;
          desc_max[c] = DESCS;
        end
      end
      de_limit  = $urandom_range(300, 80);
      voq_alpha = round == 5 ? 4 : round % 3;
      if (round == 5) de_limit = 2047;
      class_pool = '{0, 1, 2, 3, 4, 5, 6, 7};
      mcast_pct = 30;
      len_max = 700;
      de_pct = 30;
      vdrop_pct = 5;
      err_pct = 5;
      grants_on = 1'b0;
      idle_pct = 30;
      for (int i = 0; i < 200 && m_used < 700; i++) send_frames(1, 0);
      wait_processed();
      drain();
    end
    $display(
        "rule hits: cell max %0d, de %0d, voq %0d, desc %0d, within min %0d, lossless exempt %0d",
        hits_cell_max, hits_de, hits_voq, hits_desc, hits_min, hits_lossless);
    `CHECK(
        hits_cell_max > 0 && hits_de > 0 && hits_voq > 0 && hits_desc > 0 && hits_min > 0 && hits_lossless > 0,
        ("a limit rule was never reached"))

    // no free cell: lossless frames fill the buffer one at a time
    config_default();
    cfg_lossless_mask = 8'b0000_1000;
    class_pool = '{3};
    fixed_len = 1500;
    vdrop_pct = 0;
    err_pct = 0;
    de_pct = 0;
    grants_on = 1'b0;
    quiet_mode = 1'b1;
    send_frames(46, 0);
    `CHECK(hits_trunc > 0, ("the buffer never ran out of cells"))
    quiet_mode = 1'b0;
    fixed_len  = 0;
    drain();

    // a frame past 32 cells is cut at its 33rd
    begin
      int drops_before = exp_drops;
      fixed_len  = 2100;
      quiet_mode = 1'b1;
      send_frames(2, 0);
      quiet_mode = 1'b0;
      fixed_len  = 0;
      `CHECK(exp_drops == drops_before + 2, ("oversized frames not dropped by the model"))
      drain();
    end
  endtask

  task automatic test_lossy_flood();
    exact_mode = 1'b1;
    cell_max[1] = 2047;
    desc_max[1] = 4095;
    class_pool = '{1};
    fixed_len = 64;
    fixed_mask = 16'hffff & ~(16'd1 << PORT_ID);
    grants_on = 1'b0;
    idle_pct = 0;
    gap_min = 20;
    gap_max = 28;
    send_frames(200, 0);
    wait_processed();
    `CHECK(exp_drops == 200 - DESCS / 15, ("model drops %0d", exp_drops))

    // fill to exactly the last descriptor, then one more
    fixed_mask = 16'h00ff & ~(16'd1 << PORT_ID);
    fixed_mask = fixed_mask | 16'h0100;
    send_frames(1, 0);
    fixed_mask = 16'h0001;
    send_frames(2, 0);
    wait_processed();
    `CHECK(m_dtot == DESCS && exp_drops == 202 - DESCS / 15, ("descriptor boundary not reached"))
    drain();
  endtask

  task automatic test_pfc_flood();
    cfg_lossless_mask = 8'b0010_0000;
    pfc_class = 5;
    cell_xoff[5] = 700;
    cell_xon[5] = 500;
    desc_xoff[5] = 1200;
    desc_xon[5] = 900;
    honour_pfc = 1'b1;
    class_pool = '{5};
    fixed_len = 64;
    fixed_mask = 16'hffff & ~(16'd1 << PORT_ID);
    paused = 16'h0204;
    grant_pct = 100;
    idle_pct = 0;
    gap_min = 20;
    gap_max = 28;
    throttle_cells = CELLS;
    throttle_descs = 4 * DESCS;
    send_frames(400, 120000);
    `CHECK(pfc_rises > 0, ("pfc never asserted"))
    `CHECK(got_drops == 0 && lossless_drops == 0, ("lossless frames lost"))
    $display("flood phase: %0d frames sent, pfc rose %0d times", frames.size(), pfc_rises);
    drain();
    send_frames(20, 0);
    drain();
    `CHECK(pause_req == '0, ("pfc still asserted after the drain"))
  endtask

  // Two lossless classes that request at one cell and release at none, so that every frame raises
  // and lowers its class and pause_req would change in close or consecutive MAC cycles. First frames
  // at random gaps, then one at a time with grants held and the drain in steps, compared with the
  // model, then PAUSE mode at random gaps.
  task automatic test_pfc_hold();
    cfg_lossless_mask = 8'b0001_1000;
    for (int c = 3; c <= 4; c++) begin
      cell_xoff[c] = 1;
      cell_xon[c]  = 0;
      desc_xoff[c] = 1;
      desc_xon[c]  = 0;
    end
    class_pool = '{3, 4};
    mcast_pct = 0;
    len_min = 64;
    len_max = 192;
    grant_pct = 100;
    idle_pct = 0;
    gap_min = 0;
    gap_max = 60;
    hold_checks = 1'b1;
    send_frames(300, 0);
    drain();
    repeat (PFC_LATENCY) @(posedge mac_clk);
    `CHECK(pause_req == '0, ("pause_req %b after the drain", pause_req))
    `CHECK(hold_short > 10,
           ("only %0d of %0d changes came within %0d cycles of the one before", hold_short,
            hold_changes, PFC_HOLD))
    $display("random gaps: %0d changes of pause_req, %0d within %0d cycles of the one before",
             hold_changes, hold_short, PFC_HOLD);

    exact_mode  = 1'b1;
    quiet_mode  = 1'b1;
    flow_checks = 1'b1;
    grants_on   = 1'b0;
    for (int c = 3; c <= 4; c++) begin
      cell_xoff[c] = 4;
      cell_xon[c]  = 2;
      desc_xoff[c] = 6;
      desc_xon[c]  = 3;
    end
    send_frames(24, 0);
    drain_in_steps();
    quiet_mode  = 1'b0;
    flow_checks = 1'b0;
    exact_mode  = 1'b0;
    drain();

    cfg_pause_mode = 1'b1;
    cfg_lossless_mask = '0;
    cell_xoff[0] = 1;
    cell_xon[0] = 0;
    desc_xoff[0] = 1;
    desc_xon[0] = 0;
    repeat (PFC_LATENCY) @(posedge mac_clk);
    pause_checks  = 1'b1;
    hold_changes  = 0;
    hold_short    = 0;
    send_frames(200, 0);
    drain();
    repeat (PFC_LATENCY) @(posedge mac_clk);
    `CHECK(pause_req == '0, ("pause_req %b after the drain in PAUSE mode", pause_req))
    `CHECK(hold_short > 10,
           ("PAUSE mode: only %0d of %0d changes came within %0d cycles of the one before",
            hold_short, hold_changes, PFC_HOLD))
    $display("PAUSE mode: %0d changes of pause_req, %0d within %0d cycles of the one before",
             hold_changes, hold_short, PFC_HOLD);
    `CHECK(flow_compares > 10, ("only %0d flow control comparisons", flow_compares))
  endtask

  task automatic test_hotspot();
    class_pool = '{2};
    fixed_len = 64;
    mcast_pct = 0;
    fixed_mask = 16'h0008;
    grant_pct = 100;
    idle_pct = 0;
    gap_min = 3;
    gap_max = 40;
    verdict_delay_max = 12;
    send_frames(300, 0);
    fixed_mask = 16'h0009;
    send_frames(300, 0);
    drain();
  endtask

  task automatic test_burst();
    exact_mode = 1'b1;
    class_pool = '{0, 3, 6};
    mcast_pct = 10;
    len_min = 64;
    len_max = 260;
    gap_min = 0;
    gap_max = 2;
    idle_pct = 0;
    verdict_delay_max = 4;
    grant_pct = 100;
    send_frames(300, 0);
    drain();
    `CHECK(stage_truncs > 0, ("the staging buffer never filled"))
    $display("staging buffer full in %0d frames", stage_truncs);
  endtask

  task automatic drain_in_steps();
    wait_processed();
    repeat (100) @(posedge clk);
    grant_pct = 100;
    while (1) begin
      bit busy = 1'b0;
      for (int o = 0; o < N; o++) for (int c = 0; c < NC; c++) if (vq[o][c].size() > 0) busy = 1'b1;
      if (!busy) break;
      grants_on = 1'b1;
      repeat (8 * $urandom_range(12, 2)) @(posedge clk);
      grants_on = 1'b0;
      repeat (60) @(posedge clk);
      check_flow();
    end
  endtask

  task automatic test_pause();
    exact_mode = 1'b1;
    quiet_mode = 1'b1;
    flow_checks = 1'b1;
    grants_on = 1'b0;
    class_pool = '{0, 2, 6};
    mcast_pct = 30;
    len_max = 400;

    // PFC: class 2 trips on cells, class 6 on descriptors, lossy class 0 never
    cfg_lossless_mask = 8'b0100_0100;
    for (int c = 0; c < NC; c++) begin
      cell_xoff[c] = 1;
      cell_xon[c]  = 0;
      desc_xoff[c] = 1;
      desc_xon[c]  = 0;
    end
    cell_xoff[2] = 30;
    cell_xon[2]  = 15;
    desc_xoff[2] = 1000;
    desc_xon[2]  = 900;
    cell_xoff[6] = 500;
    cell_xon[6]  = 400;
    desc_xoff[6] = 12;
    desc_xon[6]  = 6;
    send_frames(30, 0);
    drain_in_steps();

    // PAUSE: every bit follows the totals against the class 0 levels
    cfg_pause_mode = 1'b1;
    cfg_lossless_mask = '0;
    cell_xoff[0] = 40;
    cell_xon[0] = 20;
    desc_xoff[0] = 30;
    desc_xon[0] = 10;
    send_frames(30, 0);
    drain_in_steps();
    `CHECK(flow_compares > 40, ("only %0d flow control comparisons", flow_compares))
    $display("flow control compared %0d times", flow_compares);
  endtask

  task automatic test_reset();
    frame_t f;
    class_pool = '{0, 2, 5};
    mcast_pct  = 20;
    idle_pct   = 30;
    fork
      send_frames(60, 0);
      begin
        repeat (3000) @(posedge clk);
      end
    join_any
    disable fork;

    // core reset in mid-traffic
    s_beat_valid <= 1'b0;
    rst <= 1'b1;
    grants_on = 1'b0;
    epoch++;
    repeat (4) @(posedge clk);
    reset_model();
    accepted = 0;
    freed = 0;
    copies_expected = 0;
    copies_delivered = 0;
    cells_delivered = 0;
    exp_drops = 0;
    got_drops = 0;
    rst <= 1'b0;
    @(posedge clk);
    f = make_frame();
    frames.push_back(f);
    drive_frame(f, 1'b1);
    idle_beats(1);
    grants_on = 1'b1;
    send_frames(40, 0);
    drain();
    `CHECK(cells_delivered > 0 && frames[0].outcome == ACCEPTED && frames[0].copies_left == 0,
           ("first frame after reset not delivered"))

    // a MAC reset clears the requests in the MAC domain only
    cfg_lossless_mask = 8'b0000_0001;
    cell_xoff[0] = 1;
    cell_xon[0] = 0;
    desc_xoff[0] = 1;
    desc_xon[0] = 0;
    class_pool = '{0};
    grants_on = 1'b0;
    send_frames(2, 0);
    wait_processed();
    repeat (40) @(posedge clk);
    `CHECK(pause_req[0], ("pause_req not asserted with class 0 held"))
    port_rst_mac <= 1'b1;
    repeat (20) @(posedge clk);
    `CHECK(pause_req == '1, ("pause_req %b in a MAC reset, all ones expected", pause_req))
    port_rst_mac <= 1'b0;
    repeat (40) @(posedge clk);
    `CHECK(pause_req[0], ("pause_req not restored after the MAC reset"))
    `CHECK(dut.u_admit.total_cells_reg != 0, ("MAC reset disturbed the core side"))
    drain();
    repeat (40) @(posedge clk);
    `CHECK(pause_req == '0, ("pause_req still asserted after the drain"))
  endtask

  initial begin
    automatic int watchdog_cycles = 2000000;
    config_default();
    reset_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    verbose = $test$plusargs("verbose");
    start_up();
    fork
      begin
        case (test_name)
          "random": test_random();
          "mcast": test_mcast();
          "limits": test_limits();
          "lossy_flood": test_lossy_flood();
          "pfc_flood": test_pfc_flood();
          "pfc_hold": test_pfc_hold();
          "hotspot": test_hotspot();
          "burst": test_burst();
          "pause": test_pause();
          "reset": test_reset();
          default: begin
            errors++;
            $error("unknown test %s", test_name);
          end
        endcase
      end
      begin
        repeat (watchdog_cycles) @(posedge clk);
        errors++;
        $error("watchdog: test %s did not finish", test_name);
      end
    join_any
    disable fork;
    check_empty();
    $display(
        "%s: %0d frames, %0d accepted, %0d freed by verdict, %0d admission drops, %0d copies, %0d cells",
        test_name, frames.size(), accepted, freed, exp_drops, copies_delivered, cells_delivered);
    if (errors == 0 && frames.size() > 0 && cells_delivered > 0) $display("TEST PASSED");
    else $error("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
