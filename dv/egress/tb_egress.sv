`timescale 1ns / 1fs
`include "alk_defs.vh"

module tb_egress;

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int LW = `ALK_LEN_W;
  localparam int RW = `ALK_TSREC_W;
  localparam real LINE_GBPS = 10.0;

  int errors = 0;
  string test_name;

  // clocks and resets
  real mac_ppm;
  logic clk_core = 1'b0;
  logic mac_clk = 1'b0;
  logic rst_core = 1'b1;
  logic mac_rst = 1'b1;
  wire port_rst_core;
  wire port_rst_mac;

  initial begin
    #(($urandom % 1000) * 0.001);
    forever #(1.875 / 2.0) clk_core = ~clk_core;
  end

  initial begin
    mac_ppm = real'(int'($urandom % 201) - 100);
    #(($urandom % 6400) * 0.001);
    forever #(6.4 * (1.0 + mac_ppm * 1e-6) / 2.0) mac_clk = ~mac_clk;
  end

  alk_port_reset u_port_reset (
      .clk_core     (clk_core),
      .rst_core     (rst_core),
      .mac_clk      (mac_clk),
      .mac_rst      (mac_rst),
      .port_rst_core(port_rst_core),
      .port_rst_mac (port_rst_mac)
  );

  // design under test: transmission selection without its walker, and the transmit path of one port
  logic [`ALK_TIME_W-1:0] mac_time = '0;
  logic [63:0] mac_sched_ns = '0;
  logic [3:0] mac_epoch = '0;
  logic mac_step_pending = 1'b0;
  logic [63:0] mac_step_at = '0;
  logic mac_time_valid = 1'b0;
  logic [`ALK_MACCFG_W-1:0] mac_cfg = '0;
  logic [NC-1:0] pause_req = '1;
  wire [NC-1:0] pfc_req;
  wire [1:0] chan_first_waiting;
  logic [NC-1:0] head_valid = '0;
  logic [NC*LW-1:0] head_len = '0;
  logic [3:0] head_count = '0;
  wire fetch_valid;
  logic fetch_ready = 1'b0;
  wire [2:0] fetch_class;
  wire fetch_channel;
  logic gev_valid = 1'b0;
  wire gev_ready;
  logic [`ALK_GEV_W-1:0] gev_data = '0;
  logic [12*32-1:0] cfg_tsel = '0;
  wire [31:0] tsel_status;
  wire tsel_evt_hold;
  wire [2:0] tsel_evt_hold_class;
  wire [1:0] launch;
  wire [2*LW-1:0] launch_len;
  wire [1:0] flush;
  wire [3:0] flush_frames;
  wire [1:0] chan_head_ready;
  wire [1:0] chan_frame_done;
  wire [1:0] chan_busy;
  wire tx_hold;
  logic s_tx_valid = 1'b0;
  wire [1:0] s_tx_ready;
  logic s_tx_channel = 1'b0;
  logic [63:0] s_tx_data = '0;
  logic [7:0] s_tx_keep = '0;
  logic s_tx_last = 1'b0;
  logic [`ALK_TXU_W-1:0] s_tx_user = '0;
  wire commit_valid;
  wire [2:0] commit_class;
  wire commit_channel;
  wire [LW-1:0] commit_len;
  wire flush_valid;
  wire flush_channel;
  wire [1:0] flush_count_core;
  wire [1:0] tvalid;
  logic [1:0] tready = 2'b11;
  wire [63:0] tdata[2];
  wire [7:0] tkeep[2];
  wire [1:0] tlast;
  wire txts_valid;
  wire [RW-1:0] txts_data;

  alk_tsel_egress u_tsel (
      .clk_core           (clk_core),
      .port_rst_core      (port_rst_core),
      .head_valid         (head_valid),
      .head_len           (head_len),
      .head_count         (head_count),
      .m_fetch_valid      (fetch_valid),
      .m_fetch_ready      (fetch_ready),
      .m_fetch_class      (fetch_class),
      .m_fetch_channel    (fetch_channel),
      .s_gev_valid        (gev_valid),
      .s_gev_ready        (gev_ready),
      .s_gev_data         (gev_data),
      .cfg_tsel           (cfg_tsel),
      .tsel_status        (tsel_status),
      .tsel_evt_hold      (tsel_evt_hold),
      .tsel_evt_hold_class(tsel_evt_hold_class),
      .mac_clk            (mac_clk),
      .port_rst_mac       (port_rst_mac),
      .mac_sched_ns       (mac_sched_ns),
      .mac_epoch          (mac_epoch),
      .mac_step_pending   (mac_step_pending),
      .mac_step_at        (mac_step_at),
      .mac_time_valid     (mac_time_valid),
      .mac_cfg            (mac_cfg),
      .mac_pause_req      (pause_req),
      .pfc_req            (pfc_req),
      .launch             (launch),
      .launch_len         (launch_len),
      .flush              (flush),
      .flush_frames       (flush_frames),
      .chan_head_ready    (chan_head_ready),
      .chan_frame_done    (chan_frame_done),
      .chan_busy          (chan_busy),
      .chan_first_waiting (chan_first_waiting),
      .tx_hold            (tx_hold)
  );

  alk_port_tx u_port_tx (
      .clk_core        (clk_core),
      .port_rst_core   (port_rst_core),
      .mac_clk         (mac_clk),
      .port_rst_mac    (port_rst_mac),
      .mac_reset_busy  (port_rst_mac),
      .mac_time        (mac_time),
      .s_tx_valid      (s_tx_valid),
      .s_tx_ready      (s_tx_ready),
      .s_tx_channel    (s_tx_channel),
      .s_tx_data       (s_tx_data),
      .s_tx_keep       (s_tx_keep),
      .s_tx_last       (s_tx_last),
      .s_tx_user       (s_tx_user),
      .m_commit_valid  (commit_valid),
      .m_commit_class  (commit_class),
      .m_commit_channel(commit_channel),
      .m_commit_len    (commit_len),
      .m_flush_valid   (flush_valid),
      .m_flush_channel (flush_channel),
      .m_flush_frames  (flush_count_core),
      .launch          (launch),
      .launch_len      (launch_len),
      .flush           (flush),
      .flush_frames    (flush_frames),
      .chan_head_ready (chan_head_ready),
      .chan_frame_done (chan_frame_done),
      .chan_busy       (chan_busy),
      .chan_first_waiting(chan_first_waiting),
      .m_txe_tvalid    (tvalid[0]),
      .m_txe_tready    (tready[0]),
      .m_txe_tdata     (tdata[0]),
      .m_txe_tkeep     (tkeep[0]),
      .m_txe_tlast     (tlast[0]),
      .m_txp_tvalid    (tvalid[1]),
      .m_txp_tready    (tready[1]),
      .m_txp_tdata     (tdata[1]),
      .m_txp_tkeep     (tkeep[1]),
      .m_txp_tlast     (tlast[1]),
      .m_txts_valid    (txts_valid),
      .m_txts_data     (txts_data)
  );

  // replica stand-in: 6.4 ns per MAC cycle, kept in tenths of a ns, so the value after any
  // edge is known in advance; a step adds its offset to the base
  longint unsigned replica_base = 64'd12345678900;
  longint mac_edges = 0;
  longint step_edge = -1;
  longint step_tenths = 0;
  bit [1:0] mac_stall = 2'b00;
  int launch_q[2][$];

  function automatic longint unsigned tenths_at(input longint count);
    return replica_base + 64 * count;
  endfunction

  function automatic longint r_at(input longint count);
    return longint'(tenths_at(count) / 10);
  endfunction

  always @(posedge mac_clk) begin
    gate_model_cycle();
    mac_edges++;
    #0.01;
    if (mac_edges == step_edge) begin
      replica_base += step_tenths;
      mac_epoch = mac_epoch + 4'd1;
      mac_step_pending = 1'b0;
    end
    mac_sched_ns = 64'(r_at(mac_edges));
    mac_time = {48'd7, 32'(r_at(mac_edges))};
  end

  // frames
  typedef struct {
    int id;
    int cls;
    int seq;
    int len;
    bit ptp;
    int msgtype;
    int seqid;
    int generation;
  } frame_t;

  frame_t frames[int];
  int inject_q[$];
  byte frame_bytes[int][];
  int next_id = 1;
  int class_seq[NC];
  int generation = 0;
  int mac_generation = 0;
  int built[int];
  int finished[int];

  function automatic void build_frame(input int cls, input int len, input int ptp_kind);
    frame_t f;
    byte b[];
    int pos;
    int l3;
    f.id = next_id++;
    f.cls = cls;
    f.seq = class_seq[cls]++;
    // a PTP frame over IPv4 needs room for the options, UDP and the whole event header
    f.len = (ptp_kind >= 3 && len < 96) ? 96 : len;
    len = f.len;
    f.ptp = (ptp_kind != 0);
    f.msgtype = $urandom % 4;
    f.seqid = $urandom % 65536;
    f.generation = generation;
    b = new[len];
    for (int i = 0; i < len; i++) b[i] = byte'((f.id * 31 + i * 7) & 8'hff);
    // identity in the destination address
    b[0] = 8'h02;
    b[1] = byte'(f.id >> 16);
    b[2] = byte'(f.id >> 8);
    b[3] = byte'(f.id);
    pos = 12;
    if (ptp_kind == 2 || ptp_kind == 4) begin
      b[12] = 8'h81;
      b[13] = 8'h00;
      b[14] = byte'(cls << 5);
      b[15] = 8'h05;
      pos = 16;
    end
    if (ptp_kind == 1 || ptp_kind == 2) begin
      b[pos] = 8'h88;
      b[pos+1] = 8'hf7;
      l3 = pos + 2;
    end else if (ptp_kind == 3 || ptp_kind == 4) begin
      // IPv4 with options, UDP to port 319
      b[pos] = 8'h08;
      b[pos+1] = 8'h00;
      b[pos+2] = 8'h46;
      b[pos+2+9] = 8'd17;
      b[pos+2+24+2] = 8'h01;
      b[pos+2+24+3] = 8'h3f;
      l3 = pos + 2 + 24 + 8;
    end else begin
      b[pos] = 8'h08;
      b[pos+1] = 8'h06;
      l3 = -1;
    end
    if (l3 >= 0) begin
      b[l3] = byte'(8'h10 | f.msgtype);
      b[l3+30] = byte'(f.seqid >> 8);
      b[l3+31] = byte'(f.seqid);
    end
    frames[f.id] = f;
    frame_bytes[f.id] = b;
    if (!built.exists(generation)) built[generation] = 0;
    built[generation]++;
    inject_q.push_back(f.id);
  endfunction

  // obuf stand-in: class queues, fetches, one beat per core cycle shared by the channels
  int class_q[NC][$];
  int stream_q[2][$];
  int fetched_q[NC][$];
  int fetch_total = 0;
  int fetch_ready_pct = 100;
  int stream_beat[2] = '{0, 0};
  int stream_delay[2] = '{0, 0};
  int cell_chan = 0;
  int slot_phase = 0;
  int cell_beats = 0;
  int commits = 0;
  int discarded = 0;
  int chan_fetched[2][$];
  int flushes_seen = 0;
  int committed_id[int];
  int frames_returned = 0;
  bit queue_fetches = 0;

  task automatic drive_beat(input int ch);
    int id;
    int beat;
    int len;
    id = stream_q[ch][0];
    beat = stream_beat[ch];
    len = frames[id].len;
    s_tx_valid = 1'b1;
    s_tx_channel = ch[0];
    for (int i = 0; i < 8; i++) begin
      s_tx_data[i*8+:8] = (beat * 8 + i < len) ? frame_bytes[id][beat*8+i] : 8'h00;
      s_tx_keep[i] = (beat * 8 + i < len);
    end
    s_tx_last = ((beat + 1) * 8 >= len);
    s_tx_user = '0;
    s_tx_user[`ALK_TXU_CLASS] = frames[id].cls[2:0];
    s_tx_user[`ALK_TXU_PTP] = frames[id].ptp;
    s_tx_user[`ALK_TXU_FIRST] = (beat == 0);
  endtask

  always @(posedge clk_core) begin
    bit beat_moved;
    bit fetch_moved;
    int ch;
    int fclass;
    int fchan;
    beat_moved = s_tx_valid && s_tx_ready[s_tx_channel];
    fetch_moved = fetch_valid && fetch_ready;
    fclass = fetch_class;
    fchan = fetch_channel;
    ch = s_tx_channel;
    #0.01;
    if (port_rst_core) begin
      // a port reset discards every frame held for the port
      for (int c = 0; c < NC; c++) begin
        discarded += class_q[c].size() + fetched_q[c].size();
        class_q[c].delete();
        fetched_q[c].delete();
      end
      discarded += inject_q.size();
      inject_q.delete();
      stream_q[0].delete();
      stream_q[1].delete();
      stream_beat = '{0, 0};
      chan_fetched[0].delete();
      chan_fetched[1].delete();
      fetch_total = 0;
      s_tx_valid = 1'b0;
      fetch_ready = 1'b0;
      head_valid = '0;
      head_count = '0;
    end else begin
      if (beat_moved) begin
        if (s_tx_last) begin
          void'(stream_q[ch].pop_front());
          stream_beat[ch] = 0;
          stream_delay[ch] = 3;
        end else begin
          stream_beat[ch]++;
        end
        cell_beats++;
      end
      if (fetch_moved) begin
        if (class_q[fclass].size() == 0) begin
          errors++;
          $error("fetch of class %0d with no frame waiting", fclass);
        end else begin
          int id;
          id = class_q[fclass].pop_front();
          stream_q[fchan].push_back(id);
          fetched_q[fclass].push_back(id);
          chan_fetched[fchan].push_back(id);
          launch_q[fchan].push_back(id);
          if (stream_q[fchan].size() == 1) stream_delay[fchan] = 3;
        end
        fetch_total++;
      end
      while (inject_q.size() > 0) begin
        int id;
        id = inject_q.pop_front();
        class_q[frames[id].cls].push_back(id);
      end

      // status with the count of the fetches it reflects
      for (int c = 0; c < NC; c++) begin
        head_valid[c] = class_q[c].size() > 0;
        head_len[c*LW+:LW] = head_valid[c] ? LW'(frames[class_q[c][0]].len) : '0;
      end
      head_count = 4'(fetch_total);
      // one fetch per slot, by default only for a channel whose reader is idle; obuf itself takes
      // fetches in order and reads one frame per channel at a time, which queue_fetches models
      slot_phase = (slot_phase + 1) % 8;
      fetch_ready = (($urandom % 100) < fetch_ready_pct) && slot_phase == 6
          && (queue_fetches || stream_q[fetch_channel].size() == 0)
          && chan_fetched[fetch_channel].size() < 4
          && !(stream_q[1-fetch_channel].size() > 0
               && frames[stream_q[1-fetch_channel][0]].cls == fetch_class);

      // cells alternate between the channels that have a frame to stream and room for it
      for (int c = 0; c < 2; c++) if (stream_delay[c] > 0) stream_delay[c]--;
      if (stream_ready(cell_chan) && cell_beats < 8) begin
      end else if (stream_ready(1 - cell_chan)) begin
        cell_chan = 1 - cell_chan;
        cell_beats = 0;
      end else begin
        cell_beats = 0;
      end
      if (stream_ready(cell_chan)) drive_beat(cell_chan);
      else s_tx_valid = 1'b0;
    end
  end

  function automatic bit stream_ready(input int ch);
    return stream_q[ch].size() > 0 && stream_delay[ch] == 0 && s_tx_ready[ch];
  endfunction

  // commits: each names the oldest fetched, uncommitted frame of its class

  always @(posedge clk_core) begin
    if (!port_rst_core && commit_valid) begin
      if (fetched_q[commit_class].size() == 0 || chan_fetched[commit_channel].size() == 0) begin
        errors++;
        $error("commit of class %0d with no fetched frame", commit_class);
      end else begin
        int id;
        id = fetched_q[commit_class].pop_front();
        if (chan_fetched[commit_channel][0] != id) begin
          errors++;
          $error("commit of frame %0d on channel %0d, oldest fetched there is %0d", id,
                 commit_channel, chan_fetched[commit_channel][0]);
        end
        void'(chan_fetched[commit_channel].pop_front());
        if (commit_len != LW'(frames[id].len)) begin
          errors++;
          $error("commit of frame %0d with length %0d, frame has %0d", id, commit_len, frames[id].len);
        end
        committed_id[id] = 1;
        commits++;
      end
    end
    // a flush returns the oldest uncommitted frames of the channel to the head of their class
    // queue and counts like a fetch in the status; a flushed frame still being read goes on into
    // the channel, which drops it
    if (!port_rst_core && flush_valid) begin
      int back[$];
      back.delete();
      for (int k = 0; k < int'(flush_count_core); k++) begin
        int id;
        if (chan_fetched[flush_channel].size() == 0) begin
          errors++;
          $error("flush of channel %0d with no uncommitted frame", flush_channel);
          break;
        end
        id = chan_fetched[flush_channel].pop_front();
        if (committed_id.exists(id)) begin
          errors++;
          $error("flush returned frame %0d, which was committed", id);
        end
        back.push_back(id);
      end
      for (int k = back.size() - 1; k >= 0; k--) begin
        int id;
        id = back[k];
        for (int i = 0; i < fetched_q[frames[id].cls].size(); i++) begin
          if (fetched_q[frames[id].cls][i] == id) begin
            fetched_q[frames[id].cls].delete(i);
            break;
          end
        end
        class_q[frames[id].cls].push_front(id);
        frames_returned++;

      end
      fetch_total++;
      flushes_seen++;
    end
  end

  // MAC models
  int tready_pct = 100;
  int delivered = 0;
  int delivered_ch[2] = '{0, 0};
  int truncated = 0;
  int last_seq[NC];
  int last_class_started = 99;
  int last_chan[NC];
  int class_moves = 0;
  int priority_errors = 0;
  bit check_priority = 0;
  bit check_channel = 0;
  int started_ids[$];
  longint first_r[int];
  real rate_start[2];
  real rate_last[2];
  longint rate_bits[2];
  int rate_frames[2] = '{0, 0};
  int rate_last_id[2];
  int rate_from = 0;
  typedef struct {
    int id;
    logic [`ALK_TIME_W-1:0] stamp;
  } stamp_t;
  stamp_t stamp_q[$];

  // One line for both channels, paced by the transmit pacing of the interface specification: the
  // bytes owed for preamble, data, gap and cut fragments, a first beat only after a cycle that ends
  // with at most 4 owed, express frames first, and a 64-byte control frame for each change of
  // pfc_req once no fragment is on the line, also between the fragments of a preempted frame. Every
  // next first beat must be possible no later than two cycles after the launcher's duration of the
  // frame before it.
  bit line_model = 0;
  logic [1:0] line_ready = 2'b00;
  int line_owed = 0;
  bit line_express = 0;
  bit line_preempt = 0;
  bit line_fragment = 0;
  int line_fragment_bytes = 0;
  int line_control_left = 0;
  int line_controls_waiting = 0;
  int line_controls_sent = 0;
  int line_cuts = 0;
  logic [NC-1:0] line_pfc_seen = '0;
  longint line_free_by = -1;
  int line_free_checked = 0;
  int line_free_errors = 0;
  int line_last_id = 0;
  bit line_check_free = 1;
  // the interface lets a MAC take the first beat of a preemptable frame while held and cut it
  // after 64 bytes; by default the model waits for the release
  bit line_hold_first = 0;
  longint line_cycle = 0;

  // each waiting control frame's change cycle and the control frames ahead of it then
  longint line_change_cycle[$];
  int line_change_ahead[$];
  int line_control_late = 0;
  longint line_control_worst = 0;
  int line_controls_between = 0;

  always @(posedge mac_clk) begin
    bit moved_e;
    bit moved_p;
    moved_e = tvalid[0] && tready[0];
    moved_p = tvalid[1] && tready[1];
    line_cycle++;
    if (port_rst_mac || !line_model) begin
      line_owed = 0;
      line_express = 0;
      line_preempt = 0;
      line_fragment = 0;
      line_control_left = 0;
      line_controls_waiting = 0;
      line_change_cycle.delete();
      line_change_ahead.delete();
      line_pfc_seen = pfc_req;
      line_free_by = -1;
      line_ready = 2'b00;
      pfc_model_reset();
    end else begin
      pfc_model_cycle(moved_e, moved_p);
      // the cycle that ends here
      if (line_control_left > 0) begin
        line_owed += (line_control_left == 8) ? 8 : 0;
        line_owed += (line_control_left == 1) ? 8 + 12 : 8;
        line_control_left--;
      end
      if (moved_e) begin
        if (!line_express) begin
          line_owed += 8;
          line_express = 1;
        end
        line_owed += tlast[0] ? $countones(tkeep[0]) + 12 : 8;
        if (tlast[0]) begin
          line_express = 0;
          line_last_id = g_mac[0].cur_id;
          line_free_by = launch_cycle.exists(line_last_id) ?
              launch_cycle[line_last_id] + frame_duration(frames[line_last_id].len) + 2 : -1;
        end
      end
      if (moved_p) begin
        if (!line_fragment) begin
          line_owed += 8;
          line_fragment = 1;
          line_fragment_bytes = 0;
          line_preempt = 1;
        end
        line_fragment_bytes += 8;
        line_owed += tlast[1] ? $countones(tkeep[1]) + 12 : 8;
        if (tlast[1]) begin
          line_preempt = 0;
          line_fragment = 0;
        end
      end
      if (line_fragment && !(moved_p && tlast[1]) && mac_cfg[`ALK_MACCFG_PREEMPT_EN]
          && line_fragment_bytes >= 64 && (tvalid[0] || tx_hold)) begin
        line_owed += 16;
        line_fragment = 0;
        line_cuts++;
      end
      if (pfc_req != line_pfc_seen) begin
        pfc_model_change();
        line_change_cycle.push_back(line_cycle);
        line_change_ahead.push_back(line_controls_waiting + (line_control_left > 0));
        line_controls_waiting++;
      end
      line_pfc_seen = pfc_req;
      line_owed = (line_owed > 8) ? line_owed - 8 : 0;

      // the next cycle
      if (line_express) line_ready = 2'b01;
      else if (line_fragment) line_ready = 2'b10;
      else if (line_control_left > 0 || line_owed > 4) line_ready = 2'b00;
      else if (line_controls_waiting > 0) begin
        longint waited;
        int limit;
        waited = line_cycle + 1 - line_change_cycle.pop_front();
        limit = frame_duration(2000) + frame_duration(64) * line_change_ahead.pop_front();
        if (waited > line_control_worst) line_control_worst = waited;
        if (waited > limit) begin
          line_control_late++;
          errors++;
          $error("control frame starts %0d cycles after its change, limit %0d", waited, limit);
        end
        if (line_preempt) line_controls_between++;
        pfc_model_start();
        line_controls_waiting--;
        line_controls_sent++;
        line_control_left = 8;
        line_ready = 2'b00;
      end else if (tvalid[0] || (!line_preempt && !tvalid[1])) line_ready = 2'b01;
      else if (!tx_hold || !mac_cfg[`ALK_MACCFG_PREEMPT_EN] || (line_hold_first && !line_preempt))
        line_ready = 2'b10;
      else line_ready = 2'b01;

      // the first cycle after an express frame in which a new frame could start
      if (line_free_by >= 0 && line_ready == 2'b01 && !line_express) begin
        if (line_check_free && line_controls_sent == 0 && !mac_cfg[`ALK_MACCFG_PREEMPT_EN]) begin
          line_free_checked++;
          if (line_cycle > line_free_by) begin
            line_free_errors++;
            errors++;
            $error("frame %0d of %0d B: next first beat possible in cycle %0d, its duration allows %0d",
                   line_last_id, frames[line_last_id].len, line_cycle, line_free_by);
          end
        end
        line_free_by = -1;
      end
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_mac
    bit in_frame = 0;
    int cur_id;
    int cur_pos;
    bit cur_bad;

    always @(posedge mac_clk) begin
      bit moved;
      moved = tvalid[ch] && tready[ch];
      if (port_rst_mac) begin
        if (in_frame) truncated++;
        in_frame = 0;
      end else if (moved) begin
        if (!in_frame) begin
          int id;
          id = {tdata[ch][15:8], tdata[ch][23:16], tdata[ch][31:24]};
          in_frame = 1;
          cur_id = id;
          cur_pos = 0;
          cur_bad = 0;
          if (!frames.exists(id) || frames[id].generation != mac_generation) begin
            errors++;
            $error("channel %0d: beat of unknown or stale frame %0d", ch, id);
            cur_bad = 1;
          end else begin
            int c;
            c = frames[id].cls;
            if (frames[id].seq <= last_seq[c]) begin
              errors++;
              $error("class %0d: frame seq %0d started after seq %0d", c, frames[id].seq, last_seq[c]);
            end
            last_seq[c] = frames[id].seq;
            if (last_chan[c] != ch && last_chan[c] >= 0) class_moves++;
            last_chan[c] = ch;
            if (check_priority && c > last_class_started) begin
              priority_errors++;
              errors++;
              $error("priority: class %0d started after class %0d", c, last_class_started);
            end
            last_class_started = c;
            if (check_channel && ch != (mac_cfg[`ALK_MACCFG_PREEMPT_EN] && mac_cfg[1+c])) begin
              errors++;
              $error("class %0d sent on channel %0d", c, ch);
            end
            if (!mac_time_valid || !mac_cfg[`ALK_MACCFG_DELIVERED] || !mac_cfg[`ALK_MACCFG_TX_EN]) begin
              errors++;
              $error("frame started without a valid replica or with transmit disabled");
            end
            started_ids.push_back(id);
            first_r[id] = longint'(mac_sched_ns);
            if (frames[id].ptp) stamp_q.push_back('{id, mac_time});
            if (delivered >= rate_from) begin
              if (rate_frames[ch] == 0) rate_start[ch] = $realtime;
              else rate_bits[ch] += longint'(frames[rate_last_id[ch]].len + 20) * 8;
              rate_last[ch] = $realtime;
              rate_last_id[ch] = id;
              rate_frames[ch]++;
            end
          end
        end
        if (!cur_bad) begin
          for (int i = 0; i < 8; i++) begin
            if (tkeep[ch][i]) begin
              if (cur_pos >= frames[cur_id].len || tdata[ch][i*8+:8] !== frame_bytes[cur_id][cur_pos]) begin
                if (!cur_bad) begin
                  errors++;
                  $error("frame %0d: byte %0d wrong", cur_id, cur_pos);
                end
                cur_bad = 1;
              end
              cur_pos++;
            end
          end
        end
        if (tlast[ch]) begin
          if (!cur_bad && cur_pos != frames[cur_id].len) begin
            errors++;
            $error("frame %0d: %0d bytes, expected %0d", cur_id, cur_pos, frames[cur_id].len);
          end
          in_frame = 0;
          delivered++;
          delivered_ch[ch]++;
          if (!cur_bad) begin
            if (!finished.exists(frames[cur_id].generation)) finished[frames[cur_id].generation] = 0;
            finished[frames[cur_id].generation]++;
          end
        end
      end else if (in_frame && !tvalid[ch]) begin
        errors++;
        $error("channel %0d: gap inside frame %0d", ch, cur_id);
      end
      #0.01;
      tready[ch] = line_model ? line_ready[ch] : (($urandom % 100) < tready_pct) && !mac_stall[ch];
    end
  end

  // egress time stamps: each PTP frame with the replica at its first beat
  int stamps_checked = 0;

  always @(posedge mac_clk) begin
    if (!port_rst_mac && txts_valid) begin
      int idx;
      idx = -1;
      foreach (stamp_q[i]) begin
        if (frames[stamp_q[i].id].seqid == txts_data[`ALK_TSREC_SEQID]) begin
          idx = i;
          break;
        end
      end
      if (idx < 0) begin
        errors++;
        $error("time stamp for unknown sequence id %0d", txts_data[`ALK_TSREC_SEQID]);
      end else begin
        if (txts_data[`ALK_TSREC_TIME] !== stamp_q[idx].stamp) begin
          errors++;
          $error("frame %0d: stamp %0d ns, replica at first beat %0d ns", stamp_q[idx].id,
                 txts_data[31:0], stamp_q[idx].stamp[31:0]);
        end
        if (txts_data[`ALK_TSREC_MSGTYPE] !== 4'(frames[stamp_q[idx].id].msgtype)) begin
          errors++;
          $error("frame %0d: message type %0d, expected %0d", stamp_q[idx].id,
                 txts_data[`ALK_TSREC_MSGTYPE], frames[stamp_q[idx].id].msgtype);
        end
        stamp_q.delete(idx);
        stamps_checked++;
      end
    end
  end

  // fetch order as the obuf takes them
  int fetch_log[$];

  always @(posedge clk_core) begin
    if (!port_rst_core && fetch_valid && fetch_ready) fetch_log.push_back(fetch_channel);
  end

`include "tb_egress_gate.svh"
`include "tb_egress_line.svh"
`include "tb_egress_fit.svh"
`include "tb_egress_pfc.svh"

  // test steps
  task automatic wait_mac(input int cycles);
    repeat (cycles) @(posedge mac_clk);
  endtask

  task automatic set_cfg(input bit tx_en, input bit preempt_en, input logic [7:0] mask);
    @(posedge mac_clk);
    #0.02;
    mac_cfg = '0;
    mac_cfg[`ALK_MACCFG_DELIVERED] = 1'b1;
    mac_cfg[`ALK_MACCFG_TX_EN] = tx_en;
    mac_cfg[`ALK_MACCFG_PREEMPT_EN] = preempt_en;
    mac_cfg[`ALK_MACCFG_PREEMPT_MASK] = mask;
  endtask

  function automatic int count_of(ref int counts[int], input int key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  task automatic wait_drained(input int limit_us);
    real start;
    start = $realtime;
    while (inject_q.size() > 0 || stamp_q.size() > 0
           || count_of(finished, generation) < count_of(built, generation)) begin
      @(posedge mac_clk);
      if ($realtime - start > limit_us * 1000.0) begin
        errors++;
        $error("not drained after %0d us: %0d of %0d frames, %0d stamps open", limit_us,
               count_of(finished, generation), count_of(built, generation), stamp_q.size());
        break;
      end
    end
    wait_mac(20);
  endtask

  task automatic start_port(input bit preempt_en, input logic [7:0] mask);
    // no frame may start before the replica is valid, even with transmit enabled
    set_cfg(1'b1, preempt_en, mask);
    start_gates(8'hff);
    build_frame(7, 64, 0);
    wait_mac(200);
    if (started_ids.size() != 0) begin
      errors++;
      $error("frame started while the replica was not valid");
    end
    @(posedge mac_clk);
    #0.02;
    mac_time_valid = 1'b1;
  endtask

  task automatic run_rate();
    check_channel = 1;
    start_port(1'b1, 8'b0000_0010);
    rate_from = 4;
    for (int i = 0; i < 300; i++) begin
      build_frame(6, 64, (i % 5 == 0) ? 1 : 0);
      build_frame(1, 64, (i % 7 == 0) ? 2 : 0);
    end
    wait_drained(200);
    report_rates(200, 200);
  endtask

  task automatic run_mixed();
    // long frames on one channel must not hold back the other
    check_channel = 1;
    start_port(1'b1, 8'b0000_0010);
    rate_from = 4;
    for (int i = 0; i < 40; i++) build_frame(6, 1518, 0);
    for (int i = 0; i < 600; i++) build_frame(1, 64, (i % 9 == 0) ? 1 : 0);
    wait_drained(300);
    report_rates(30, 500);
  endtask

  task automatic report_rates(input int min_express, input int min_preempt);
    for (int ch = 0; ch < 2; ch++) begin
      real gbps;
      if (rate_frames[ch] < (ch ? min_preempt : min_express)) begin
        errors++;
        $error("channel %0d: only %0d frames measured", ch, rate_frames[ch]);
        continue;
      end
      gbps = real'(rate_bits[ch]) / (rate_last[ch] - rate_start[ch]);
      $display("channel %0d: %0d frames at %0.3f Gb/s, %0.1f%% of line rate (MAC %0.0f ppm)",
               ch, rate_frames[ch], gbps, 100.0 * gbps / LINE_GBPS, mac_ppm);
      if (gbps < 0.99 * LINE_GBPS) begin
        errors++;
        $error("channel %0d below 99%% of line rate", ch);
      end
    end
  endtask

  task automatic run_priority();
    check_priority = 0;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    // everything queued before transmit is enabled, then sent in strict priority order
    set_cfg(1'b0, 1'b0, 8'h00);
    for (int i = 0; i < 6; i++) begin
      for (int c = 0; c < NC; c++) begin
        build_frame(c, 64 + ($urandom % 200), (c == 3) ? 1 : 0);
      end
    end
    wait_mac(100);
    last_class_started = 99;
    check_priority = 1;
    set_cfg(1'b1, 1'b0, 8'h00);
    wait_drained(100);
    check_priority = 0;
    $display("priority: %0d frames, %0d order errors", delivered, priority_errors);
  endtask

  task automatic random_traffic(input int count, input int max_len);
    for (int i = 0; i < count; i++) begin
      int c;
      int kind;
      c = $urandom % NC;
      kind = ($urandom % 4 == 0) ? 1 + ($urandom % 4) : 0;
      build_frame(c, 64 + ($urandom % (max_len - 63)), kind);
      if ($urandom % 4 == 0) wait_mac($urandom % 20);
    end
  endtask

  task automatic run_preempt();
    tready_pct = 80;
    fetch_ready_pct = 70;
    start_port(1'b0, 8'h00);
    fork
      random_traffic(600, 600);
      begin
        // preemption switched on and off, and the mask changed, in mid-traffic
        repeat (12) begin
          wait_mac(300 + $urandom % 400);
          set_cfg(1'b1, $urandom % 2, $urandom % 256);
        end
      end
    join
    wait_drained(400);
    $display("preempt: %0d frames express, %0d preemptable, %0d class moves between channels",
             delivered_ch[0], delivered_ch[1], class_moves);
    if (class_moves < 4) begin
      errors++;
      $error("too few channel moves to test the ordering rule");
    end
  endtask

  task automatic run_turns();
    // single-channel fetches between the rounds, so the turn must not follow every fetch
    int singles[3] = '{1, 0, 2};
    int rounds = 0;
    int last_winner = -1;
    check_channel = 1;
    start_port(1'b1, 8'b0000_0001);
    wait_drained(20);
    for (int round = 0; round < 12; round++) begin
      int first;
      for (int k = 0; k < singles[round%3]; k++) begin
        build_frame((k == 0) ? 7 : 0, 64 + $urandom % 100, 0);
        wait_drained(20);
        wait_mac(30);
      end

      // both channels can fetch in the same cycle once one status shows both frames
      first = fetch_log.size();
      build_frame(7, 64 + $urandom % 200, 1);
      build_frame(0, 64 + $urandom % 200, 1);
      wait_drained(20);
      wait_mac(30);
      if (fetch_log.size() != first + 2 || fetch_log[first] == fetch_log[first+1]) begin
        errors++;
        $error("round %0d: %0d fetches, expected one per channel", round, fetch_log.size() - first);
        continue;
      end
      if (fetch_log[first] == last_winner) begin
        errors++;
        $error("round %0d: channel %0d fetched first again", round, last_winner);
      end
      last_winner = fetch_log[first];
      rounds++;
    end
    $display("turns: %0d rounds checked", rounds);
    if (rounds < 10) begin
      errors++;
      $error("only %0d rounds checked", rounds);
    end
  endtask

  task automatic run_reset();
    tready_pct = 85;
    start_port(1'b1, 8'b0000_1111);
    for (int r = 0; r < 2; r++) begin
      random_traffic(80, 300);
      // wait until a frame is half sent, then reset the MAC domain alone
      do @(posedge mac_clk); while (!(tvalid != 2'b00 && (tlast & tvalid) == 2'b00));
      #0.02;
      mac_rst = 1'b1;
      generation++;
      @(posedge mac_clk);
      #0.02;
      mac_rst = 1'b0;
      fork
        begin
          // the MAC-side copy of the configuration clears in reset and comes back, with the
          // replica, in the first MAC cycle after it
          wait (port_rst_mac);
          #0.02;
          mac_generation = generation;
          mac_cfg = '0;
          mac_time_valid = 1'b0;
          if (tvalid != 2'b00) begin
            @(posedge mac_clk);
            #0.02;
          end
          stamp_q.delete();
          @(negedge port_rst_mac);
          #0.02;
          mac_cfg[`ALK_MACCFG_DELIVERED] = 1'b1;
          mac_cfg[`ALK_MACCFG_TX_EN] = 1'b1;
          mac_cfg[`ALK_MACCFG_PREEMPT_EN] = 1'b1;
          mac_cfg[`ALK_MACCFG_PREEMPT_MASK] = 8'b0000_1111;
          mac_time_valid = 1'b1;
        end
        begin
          // a frame reaches the obuf stand-in in the first core cycle after the port reset, and
          // nothing starts before the state in force has been sent again
          int started_before;
          @(negedge port_rst_core);
          build_frame($urandom % NC, 64 + $urandom % 100, 1);
          started_before = started_ids.size();
          wait_mac(300);
          if (started_ids.size() != started_before) begin
            errors++;
            $error("frame started after the port reset before the gate state was sent again");
          end
          send_now(8'hff, `ALK_GOP_SET);
        end
      join
      random_traffic(60, 300);
      wait_drained(300);
      $display("reset %0d: %0d frames sent after the reset, %0d truncated by it, %0d discarded",
               r, count_of(finished, generation), truncated, discarded);
      if (count_of(finished, generation) == 0) begin
        errors++;
        $error("no frame after the MAC reset");
      end
    end
  endtask

  initial begin
    for (int c = 0; c < NC; c++) begin
      last_seq[c] = -1;
      last_chan[c] = -1;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "rate";
    repeat (4) @(posedge mac_clk);
    repeat (4) @(posedge clk_core);
    rst_core = 1'b0;
    mac_rst = 1'b0;
    wait (!port_rst_mac && !port_rst_core);
    case (test_name)
      "rate": begin
        fetch_ready_pct = 100;
        run_rate();
      end
      "priority": run_priority();
      "mixed": run_mixed();
      "preempt": run_preempt();
      "stall": begin
        tready_pct = 60;
        fetch_ready_pct = 50;
        start_port(1'b1, 8'b1010_1010);
        random_traffic(400, 1518);
        wait_drained(600);
      end
      "reset": run_reset();
      "turns": run_turns();
      "gate_open": run_gate_open();
      "guard": run_guard();
      "hold": run_hold();
      "cbs": run_cbs();
      "cbs_second": run_cbs_second();
      "flush_express": run_flush_express();
      "flush_closed": run_flush_closed();
      "flush_nopreempt": run_flush_nopreempt();
      "flush_behind": run_flush_behind();
      "epoch": run_epoch();
      "window": run_window();
      "pacing": run_pacing();
      "fetch_lead": run_fetch_lead();
      "flush_busy": run_flush_busy();
      "flush_long": run_flush_long();
      "control_held": run_control_held();
      "control": run_control();
      "control_sweep": run_control_sweep(1'b0);
      "control_sweep_preempt": run_control_sweep(1'b1);
      "control_hold_edge": run_control_hold_edge();
      "control_packed": run_control_packed(1'b0);
      "control_conforming": run_control_packed(1'b1);
      "control_forced": run_control_forced();
      "control_reset": run_control_reset();
      "fetch_margin": run_fetch_margin();
      "fetch_window": run_fetch_window(1'b0);
      "fetch_window_preempt": run_fetch_window(1'b1);
      default: begin
        errors++;
        $error("unknown test %s", test_name);
      end
    endcase
    gate_summary();
    if (test_name != "reset" && commits != started_ids.size()) begin
      errors++;
      $error("%0d commits for %0d frames started", commits, started_ids.size());
    end
    $display("%s: %0d frames delivered, %0d commits, %0d time stamps checked, MAC %0.0f ppm",
             test_name, started_ids.size(), commits, stamps_checked, mac_ppm);
    if (started_ids.size() == 0 || stamps_checked == 0) begin
      errors++;
      $error("nothing was checked");
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #3000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
