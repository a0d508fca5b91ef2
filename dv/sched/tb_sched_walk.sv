`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_sched_walk #(
    parameter int NUM_PORTS = 16
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int RW = `ALK_RSV_PAIR_W;
  localparam int LSB = `ALK_RSV_PAIR_LSB;
  localparam int EW = LSB + N * RW;
  localparam int SLOT = `ALK_CELL_BEATS;
  localparam int L_IBUF = `ALK_L_IBUF;
  localparam int RING = 256;
  // the slot sampled in cycle S takes its time in cycle S - CAPTURE_BEFORE, the first beat of its
  // cells is at the crossbar in cycle S + SLOT - 1 + L_IBUF
  localparam int CAPTURE_BEFORE = 2 * SLOT + 1;
  localparam int BEAT_AFTER = SLOT - 1 + L_IBUF;
  localparam longint LEAD_NS = (CAPTURE_BEFORE + BEAT_AFTER) * 15 / 8;
  localparam longint FS_PER_NS = 1_000_000;
  localparam longint LOOKAHEAD_NS = 10240;

  logic clk = 1'b0;
  logic rst = 1'b1;

  always #0.9375 clk = ~clk;

  // unit under test
  logic [`ALK_SLOT_W-1:0] slot_phase = '0;
  logic [63:0] sched_now = '0;
  logic [3:0] sched_epoch = '0;
  logic cycle_valid = 1'b0;
  logic cycle_ready;
  logic [63:0] cycle_start = '0;
  logic [63:0] cycle_end = '0;
  logic [63:0] cycle_from = '0;
  logic cycle_bank = 1'b0;
  logic [`ALK_LEN_W-1:0] cycle_len = '0;
  logic cycle_idle = 1'b0;
  logic [3:0] cycle_epoch = '0;
  logic restart = 1'b0;
  logic land_valid = 1'b0;
  logic land_ready;
  logic [63:0] land_start = '0;
  logic [63:0] land_end = '0;
  logic [63:0] land_from = '0;
  logic land_bank = 1'b0;
  logic [`ALK_LEN_W-1:0] land_len = '0;
  logic [3:0] land_epoch = '0;
  logic cut_valid = 1'b0;
  logic [63:0] cut_end = '0;
  logic [3:0] cut_epoch = '0;
  logic [63:0] view_time = '0;
  logic [3:0] view_epoch = '0;
  logic step_pending = 1'b0;
  logic [63:0] step_at = '0;
  logic [63:0] step_offset = '0;
  logic [3:0] step_epoch = '0;
  logic walk_req;
  logic walk_bank;
  logic [9:0] walk_index;
  logic walk_grant;
  logic [EW-1:0] walk_rdata;
  logic resv_valid;
  logic [NC-1:0] resv_classes;
  logic [N*N-1:0] resv_map;
  logic tbl_cmd_valid = 1'b0;
  logic [`ALK_TBL_ID_W-1:0] tbl_cmd_table = '0;
  logic [`ALK_TBL_OP_W-1:0] tbl_cmd_op = '0;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index = '0;
  logic [`ALK_TBL_DATA_W-1:0] tbl_cmd_data = '0;
  logic tbl_done;
  logic [`ALK_TBL_ST_W-1:0] tbl_status;
  logic [`ALK_TBL_INDEX_W-1:0] tbl_index;
  logic [`ALK_TBL_DATA_W-1:0] tbl_rdata;
  logic pending = 1'b0;
  logic bank_swap = 1'b0;
  logic admin_bank;
  logic init_done;

  alk_sched_table #(
      .NUM_PORTS(N)
  ) u_table (
      .clk          (clk),
      .rst          (rst),
      .tbl_cmd_valid(tbl_cmd_valid),
      .tbl_cmd_table(tbl_cmd_table),
      .tbl_cmd_op   (tbl_cmd_op),
      .tbl_cmd_index(tbl_cmd_index),
      .tbl_cmd_data (tbl_cmd_data),
      .tbl_done     (tbl_done),
      .tbl_status   (tbl_status),
      .tbl_index    (tbl_index),
      .tbl_rdata    (tbl_rdata),
      .pending      (pending),
      .bank_swap    (bank_swap),
      .walk_req     (walk_req),
      .walk_bank    (walk_bank),
      .walk_index   (walk_index),
      .walk_grant   (walk_grant),
      .walk_rdata   (walk_rdata),
      .admin_bank   (admin_bank),
      .init_done    (init_done)
  );

  alk_sched_walk #(
      .NUM_PORTS(N)
  ) u_walk (
      .clk         (clk),
      .rst         (rst),
      .slot_phase  (slot_phase),
      .sched_now   (sched_now),
      .sched_epoch (sched_epoch),
      .step_pending(step_pending),
      .step_at     (step_at),
      .step_offset (step_offset),
      .step_epoch  (step_epoch),
      .view_time   (view_time),
      .view_epoch  (view_epoch),
      .cycle_valid (cycle_valid),
      .cycle_ready (cycle_ready),
      .cycle_start (cycle_start),
      .cycle_end   (cycle_end),
      .cycle_from  (cycle_from),
      .cycle_bank  (cycle_bank),
      .cycle_len   (cycle_len),
      .cycle_idle  (cycle_idle),
      .cycle_epoch (cycle_epoch),
      .land_valid  (land_valid),
      .land_ready  (land_ready),
      .land_start  (land_start),
      .land_end    (land_end),
      .land_from   (land_from),
      .land_bank   (land_bank),
      .land_len    (land_len),
      .land_idle   (1'b0),
      .land_epoch  (land_epoch),
      .cut_valid   (cut_valid),
      .cut_end     (cut_end),
      .cut_epoch   (cut_epoch),
      .restart     (restart),
      .walk_req    (walk_req),
      .walk_bank   (walk_bank),
      .walk_index  (walk_index),
      .walk_grant  (walk_grant),
      .walk_rdata  (walk_rdata),
      .resv_valid  (resv_valid),
      .resv_classes(resv_classes),
      .resv_map    (resv_map)
  );

  // reference: windows of each list and the cycles in time order
  typedef struct {
    longint start;
    longint stop;
    longint from;
    int     list;
    int     epoch;
    bit     restart;
  } cycle_t;

  int unsigned durations[2][$];
  logic [NC-1:0] classes[2][$];
  int pair_in[2][$][N];
  cycle_t timeline[$];
  int handed;
  bit list_bank[2];

  string test_name;
  int errors;
  longint checks;
  longint cyc;
  longint time_fs;
  longint step_fs;
  int ppm;
  longint now_at[RING];
  bit pending_at[RING];
  int epoch_at[RING];
  int epoch;
  bit stepping;
  longint step_time;
  longint step_by;
  int land_window;
  longint land_into;
  // the landing cycle of the step, handed over on its own, and a cut of it
  int land_k;
  bit land_taken;
  longint land_taken_at;
  bit cut_pending;
  longint land_offer_end;
  // a time set: the old time at which it lands, its value, and the restart that follows it
  bit setting;
  longint set_time;
  longint set_value;
  int set_restart_in;
  longint check_from;
  longint check_until;
  longint slots_checked;
  longint valid_slots;
  longint stepped_slots;
  // slots after the step that miss their window, and the last of them
  longint missed_after_step;
  longint stale_after_step;
  longint last_bad_after_step;

  // slot counts per window occurrence
  int run_list;
  int run_cycle;
  int run_index;
  int run_slots;
  int min_slots_seen[2][$];
  int max_slots_seen[2][$];

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cyc, what);
  endtask

  function automatic logic [`ALK_TBL_DATA_W-1:0] window_word(int unsigned duration,
                                                             logic [NC-1:0] cls, int ins[N]);
    logic [`ALK_TBL_DATA_W-1:0] w = '0;
    w[`ALK_RSV_DURATION] = duration;
    w[`ALK_RSV_CLASSES] = cls;
    for (int o = 0; o < N; o++) begin
      if (ins[o] >= 0) w[LSB+o*RW+:RW] = {1'b1, 4'(ins[o])};
    end
    return w;
  endfunction

  task automatic table_cmd(input logic [`ALK_TBL_OP_W-1:0] op, input int index,
                           input logic [`ALK_TBL_DATA_W-1:0] data,
                           output logic [`ALK_TBL_ST_W-1:0] status,
                           output logic [`ALK_TBL_DATA_W-1:0] rdata);
    int waited = 0;
    @(posedge clk);
    tbl_cmd_valid <= 1'b1;
    tbl_cmd_table <= `ALK_TBL_RESV;
    tbl_cmd_op    <= op;
    tbl_cmd_index <= 16'(index);
    tbl_cmd_data  <= data;
    @(posedge clk);
    tbl_cmd_valid <= 1'b0;
    while (!tbl_done) begin
      @(posedge clk);
      if (++waited > 3000) begin
        fail("table command never answered");
        break;
      end
    end
    status = tbl_status;
    rdata  = tbl_rdata;
    if (tbl_index !== 16'(index)) fail($sformatf("answer index %0h for %0h", tbl_index, index));
  endtask

  // a list of random windows in the admin bank, checked by reading it back
  task automatic load_list(int list, int count, int unsigned min_ns, int unsigned max_ns);
    logic [`ALK_TBL_ST_W-1:0] st;
    logic [`ALK_TBL_DATA_W-1:0] rd;
    list_bank[list] = admin_bank;
    durations[list].delete();
    classes[list].delete();
    pair_in[list].delete();
    for (int k = 0; k < count; k++) begin
      int ins[N];
      int perm[N];
      logic [NC-1:0] cls;
      foreach (perm[p]) perm[p] = p;
      perm.shuffle();
      foreach (ins[o]) ins[o] = ($urandom_range(99) < 60) ? perm[o] : -1;
      do cls = NC'($urandom()); while (cls == 0 || (k > 0 && cls == classes[list][k-1]));
      durations[list].push_back($urandom_range(max_ns, min_ns));
      classes[list].push_back(cls);
      pair_in[list].push_back(ins);
      table_cmd(`ALK_TBL_OP_WRITE, k, window_word(durations[list][k], cls, ins), st, rd);
      if (st !== `ALK_TBL_ST_OK) fail($sformatf("write of window %0d refused", k));
    end
    for (int k = 0; k < count; k += (count > 64 ? 37 : 1)) begin
      table_cmd(`ALK_TBL_OP_READ, k, '0, st, rd);
      if (st !== `ALK_TBL_ST_OK || rd !== window_word(durations[list][k], classes[list][k],
                                                      pair_in[list][k]))
        fail($sformatf("read back of window %0d: status %0d data %h", k, st, rd));
    end
  endtask

  task automatic swap_banks();
    @(posedge clk);
    bank_swap <= 1'b1;
    @(posedge clk);
    bank_swap <= 1'b0;
    @(posedge clk);
  endtask

  function automatic longint list_sum(int list);
    longint s = 0;
    foreach (durations[list][k]) s += durations[list][k];
    return s;
  endfunction

  // 802.1Qbv cycle timer: normal cycles of the old list until the change, whose last cycle is
  // extended or truncated to end at the change time, then cycles of the new list
  task automatic build_timeline(longint first_start, longint first_from, longint old_cycle,
                                longint old_ext, longint change, longint new_cycle, int new_cycles);
    longint s = first_start;
    bit first = 1;
    timeline.delete();
    while (1) begin
      cycle_t c;
      c.start = s;
      c.from = first ? first_from : s;
      c.list = 0;
      c.epoch = 0;
      c.restart = 0;
      first = 0;
      if (change > s + old_cycle + old_ext) begin
        c.stop = s + old_cycle;
        timeline.push_back(c);
        s += old_cycle;
      end else begin
        c.stop = change;
        timeline.push_back(c);
        break;
      end
    end
    for (int k = 0; k < new_cycles; k++) begin
      cycle_t c;
      c.start = change + k * new_cycle;
      c.stop = c.start + new_cycle;
      c.from = c.start;
      c.list = 1;
      c.epoch = 0;
      c.restart = 0;
      timeline.push_back(c);
    end
  endtask

  task automatic single_timeline(longint first_start, longint first_from, longint cycle_time,
                                 int cycles);
    timeline.delete();
    for (int k = 0; k < cycles; k++) begin
      cycle_t c;
      c.start = first_start + k * cycle_time;
      c.stop = c.start + cycle_time;
      c.from = (k == 0) ? first_from : c.start;
      c.list = 0;
      c.epoch = 0;
      c.restart = 0;
      timeline.push_back(c);
    end
  endtask

  // cycles of one list cut at the step instant, then the cycle in progress at the landing in the
  // next epoch, offered with a restart once the view passes the step instant
  task automatic step_timeline(longint first_start, longint cycle_time, longint at, longint offset,
                               int cycles_after, int after_list, longint cut_after);
    longint s = first_start;
    longint landing = at + offset;
    timeline.delete();
    while (s < at) begin
      cycle_t c;
      c.start = s;
      c.stop = (s + cycle_time < at) ? s + cycle_time : at;
      c.from = s;
      c.list = 0;
      c.epoch = 0;
      c.restart = 0;
      timeline.push_back(c);
      s += cycle_time;
    end
    s = first_start + ((landing - first_start) / cycle_time) * cycle_time;
    land_k = timeline.size();
    land_taken = 1'b0;
    for (int k = 0; k < cycles_after; k++) begin
      cycle_t c;
      c.start = s + k * cycle_time;
      c.stop = c.start + cycle_time;
      c.from = (k == 0) ? landing : c.start;
      c.list = after_list;
      c.epoch = 1;
      c.restart = (k == 0);
      if (k == 0) land_offer_end = c.stop;
      // a change cuts the landing cycle and starts the list again
      if (cut_after > 0) begin
        if (k == 0) c.stop = landing + cut_after;
        else begin
          c.start = landing + cut_after + (k - 1) * cycle_time;
          c.stop = c.start + cycle_time;
          c.from = c.start;
        end
      end
      timeline.push_back(c);
    end
  endtask

  // list 0 up to a change to list 1 at change_at, list 1 from there cut at the step, and the landing
  // cycle of list 1 in epoch 1
  task automatic change_step_timeline(longint first_start, longint change_at, longint at,
                                      longint landing);
    longint s = first_start;
    longint cycle0 = list_sum(0);
    longint cycle1 = list_sum(1);
    timeline.delete();
    while (s < change_at) begin
      cycle_t c;
      c.start = s;
      c.stop = (s + cycle0 < change_at) ? s + cycle0 : change_at;
      c.from = s;
      c.list = 0;
      c.epoch = 0;
      c.restart = 0;
      timeline.push_back(c);
      s += cycle0;
    end
    s = change_at;
    while (s < at) begin
      cycle_t c;
      c.start = s;
      c.stop = (s + cycle1 < at) ? s + cycle1 : at;
      c.from = s;
      c.list = 1;
      c.epoch = 0;
      c.restart = 0;
      timeline.push_back(c);
      s += cycle1;
    end
    s = change_at + ((landing - change_at) / cycle1) * cycle1;
    land_k = timeline.size();
    land_taken = 1'b0;
    for (int k = 0; k < 3; k++) begin
      cycle_t c;
      c.start = s + k * cycle1;
      c.stop = c.start + cycle1;
      c.from = (k == 0) ? landing : c.start;
      c.list = 1;
      c.epoch = 1;
      c.restart = (k == 0);
      if (k == 0) land_offer_end = c.stop;
      timeline.push_back(c);
    end
  endtask

  // a second step in epoch 1: its cycles are cut at the step and the landing cycle follows in epoch 2
  task automatic second_step_timeline(longint first_start, longint cycle_time, longint at,
                                      longint offset);
    longint landing = at + offset;
    longint s = first_start + ((landing - first_start) / cycle_time) * cycle_time;
    while (timeline[$].epoch == 1 && timeline[$].start >= at) void'(timeline.pop_back());
    foreach (timeline[k]) if (timeline[k].epoch == 1 && timeline[k].stop > at) timeline[k].stop = at;
    land_k = timeline.size();
    land_taken = 1'b0;
    for (int k = 0; k < 3; k++) begin
      cycle_t c;
      c.start = s + k * cycle_time;
      c.stop = c.start + cycle_time;
      c.from = (k == 0) ? landing : c.start;
      c.list = 0;
      c.epoch = 2;
      c.restart = (k == 0);
      if (k == 0) land_offer_end = c.stop;
      timeline.push_back(c);
    end
  endtask

  // window in force at t in epoch e: -1 before the schedule, else the cycle and index
  function automatic void window_at(longint t, int e, output int cyc_index, output int list,
                                    output int index);
    cyc_index = -1;
    list = 0;
    index = -1;
    foreach (timeline[k]) begin
      if (timeline[k].epoch == e && t >= timeline[k].from && t >= timeline[k].start &&
          t < timeline[k].stop) begin
        longint offset = t - timeline[k].start;
        longint sum = 0;
        cyc_index = k;
        list = timeline[k].list;
        index = durations[list].size() - 1;
        foreach (durations[list][w]) begin
          sum += durations[list][w];
          if (offset < sum) begin
            index = w;
            break;
          end
        end
        return;
      end
    end
  endfunction

  function automatic logic [N*N-1:0] expected_map(int list, int index);
    logic [N*N-1:0] m = '0;
    for (int o = 0; o < N; o++) begin
      if (pair_in[list][index][o] >= 0) m[o*N+pair_in[list][index][o]] = 1'b1;
    end
    return m;
  endfunction

  // close a run of slots of one window occurrence
  task automatic close_run(int list, int cycle_index, int index);
    if (run_index >= 0 && (list != run_list || cycle_index != run_cycle || index != run_index)) begin
      cycle_t c = timeline[run_cycle];
      longint wstart = c.start;
      longint wend;
      for (int w = 0; w < run_index; w++) wstart += durations[run_list][w];
      wend = (run_index == durations[run_list].size() - 1) ? c.stop :
          wstart + durations[run_list][run_index];
      // only whole windows, neither cut by the cycle end nor by the start of the check
      if (wend <= c.stop && wstart >= c.from && wstart > check_from + 60 &&
          !(c.epoch < epoch && set_value != 0 && wend > set_time)) begin
        real slot_ns = 15.0 * (1.0 + ppm * 1.0e-6);
        int lo = int'($floor(real'(wend - wstart) / slot_ns));
        int hi = int'($ceil(real'(wend - wstart) / slot_ns));
        if (run_slots < lo || run_slots > hi)
          fail($sformatf("window %0d of list %0d (%0d ns) got %0d slots, expected %0d or %0d",
                         run_index, run_list, wend - wstart, run_slots, lo, hi));
        if (run_index < min_slots_seen[run_list].size()) begin
          if (run_slots < min_slots_seen[run_list][run_index])
            min_slots_seen[run_list][run_index] = run_slots;
          if (run_slots > max_slots_seen[run_list][run_index])
            max_slots_seen[run_list][run_index] = run_slots;
        end
      end
      run_slots = 0;
    end
    run_list  = list;
    run_cycle = cycle_index;
    run_index = index;
    run_slots++;
  endtask

  // per cycle: time, phase, cycle hand-over and the slot check
  always @(posedge clk) begin
    if (rst) begin
      cyc = 0;
      handed = 0;
    end else begin
      now_at[int'(cyc % RING)] = sched_now;
      pending_at[int'(cyc % RING)] = step_pending;
      epoch_at[int'(cyc % RING)] = int'(sched_epoch);

      if (cyc % SLOT == 0 && cyc >= CAPTURE_BEFORE + 2 * SLOT) begin
        longint t;
        int e;
        int ci;
        int list;
        int index;
        t = now_at[int'((cyc-CAPTURE_BEFORE) % RING)] + LEAD_NS;
        e = epoch_at[int'((cyc-CAPTURE_BEFORE) % RING)];
        if (pending_at[int'((cyc-CAPTURE_BEFORE) % RING)] && t >= step_time) begin
          t += step_by;
          e++;
        end
        window_at(t, e, ci, list, index);
        if (t >= check_from && t < check_until) begin
          checks++;
          slots_checked++;
          if (e > 0) stepped_slots++;
          if (ci < 0) begin
            if (resv_valid !== 1'b0) fail($sformatf("slot time %0d: window before the schedule", t));
          end else begin
            valid_slots++;
            if (resv_valid !== 1'b1) begin
              fail($sformatf("slot time %0d: no window, expected %0d of list %0d", t, index, list));
              if (e > 0) begin
                missed_after_step++;
                last_bad_after_step = t;
              end
            end else if (resv_classes !== classes[list][index] ||
                         resv_map !== expected_map(list, index)) begin
              fail($sformatf("slot time %0d: window classes %h, expected %0d of list %0d (%h)", t,
                             resv_classes, index, list, classes[list][index]));
              if (e > 0) begin
                stale_after_step++;
                last_bad_after_step = t;
              end
            end
            close_run(list, ci, index);
          end
        end
      end

      // the beat time that the slot time stands for
      if ((cyc - BEAT_AFTER) % SLOT == 0 && cyc >= CAPTURE_BEFORE + BEAT_AFTER) begin
        longint t;
        longint beat;
        int e;
        t = now_at[int'((cyc-BEAT_AFTER-CAPTURE_BEFORE) % RING)] + LEAD_NS;
        e = epoch_at[int'((cyc-BEAT_AFTER-CAPTURE_BEFORE) % RING)];
        if (pending_at[int'((cyc-BEAT_AFTER-CAPTURE_BEFORE) % RING)] && t >= step_time) begin
          t += step_by;
          e++;
        end
        beat = now_at[int'(cyc % RING)];
        if (e == epoch_at[int'(cyc % RING)]) begin
          checks++;
          if (t - beat > 1 || beat - t > 1)
            fail($sformatf("slot time %0d and beat time %0d differ", t, beat));
        end
      end

      // cycles for the walker
      if (cycle_valid && cycle_ready) handed++;
      if (land_valid && land_ready) begin
        land_taken = 1'b1;
        land_taken_at = sched_now;
      end
      cyc++;
    end

    // the master jumps in the cycle whose advance reaches the step instant
    time_fs += step_fs;
    if (stepping && time_fs / FS_PER_NS >= step_time) begin
      time_fs += step_by * FS_PER_NS;
      stepping = 1'b0;
      epoch++;
    end
    // a set lands at a chosen slot phase, between the capture of a slot's time and phase 5
    if (setting && time_fs / FS_PER_NS >= set_time && cyc % SLOT == 1) begin
      time_fs = set_value * FS_PER_NS;
      setting = 1'b0;
      // a set drops a pending step and takes the epoch after it
      epoch += stepping ? 2 : 1;
      stepping = 1'b0;
      set_restart_in = 3;
    end
    sched_now <= 64'(time_fs / FS_PER_NS);
    sched_epoch <= 4'(epoch);
    step_pending <= stepping;
    if (stepping && time_fs / FS_PER_NS + LOOKAHEAD_NS >= step_time) begin
      view_time  <= 64'(time_fs / FS_PER_NS + LOOKAHEAD_NS + step_by);
      view_epoch <= 4'(epoch + 1);
    end else begin
      view_time  <= 64'(time_fs / FS_PER_NS + LOOKAHEAD_NS);
      view_epoch <= 4'(epoch);
    end
    slot_phase <= rst ? 3'd0 : 3'(cyc % SLOT);
    restart <= 1'b0;
    if (set_restart_in > 0) set_restart_in--;

    // after a set the cycles of the old epoch are dropped, and the new epoch waits for the restart,
    // which comes alone
    while (!rst && handed < timeline.size() && timeline[handed].epoch < epoch) handed++;
    if (!rst && land_k >= 0 && handed == land_k && land_taken) handed++;

    // the landing cycle of a step goes to the walker on its own once the view passes step_at
    land_valid <= !rst && land_k >= 0 && !land_taken && stepping &&
        time_fs / FS_PER_NS + LOOKAHEAD_NS >= step_time;
    if (land_k >= 0) begin
      land_start <= timeline[land_k].start;
      land_end   <= land_offer_end;
      land_from  <= timeline[land_k].from;
      land_bank  <= list_bank[timeline[land_k].list];
      land_len   <= `ALK_LEN_W'(durations[timeline[land_k].list].size());
      land_epoch <= 4'(timeline[land_k].epoch);
    end
    cut_valid <= 1'b0;
    if (cut_pending && land_taken) begin
      cut_valid   <= 1'b1;
      cut_end     <= timeline[land_k].stop;
      cut_epoch   <= 4'(timeline[land_k].epoch);
      cut_pending = 1'b0;
    end

    if (set_restart_in == 1) begin
      restart <= 1'b1;
      cycle_valid <= 1'b0;
    end else if (!rst && handed < timeline.size() &&
                 (timeline[handed].epoch > epoch && !stepping || set_restart_in > 0)) begin
      cycle_valid <= 1'b0;
    end else if (!rst && handed < timeline.size() && handed == land_k) begin
      cycle_valid <= 1'b0;
    end else if (!rst && handed < timeline.size()) begin
      cycle_epoch <= 4'(timeline[handed].epoch);
      cycle_valid <= 1'b1;
      cycle_start <= timeline[handed].start;
      cycle_end   <= timeline[handed].stop;
      cycle_from  <= timeline[handed].from;
      cycle_bank  <= list_bank[timeline[handed].list];
      cycle_len   <= `ALK_LEN_W'(durations[timeline[handed].list].size());
    end else begin
      cycle_valid <= 1'b0;
    end
  end

  // when the landing record waits at the head of the free context, for the figures only
  bit land_record_seen;
  longint land_record_at;

  always @(posedge clk) begin
    if (!land_taken) begin
      land_record_seen <= 1'b0;
    end else if (!land_record_seen && u_walk.ctx_head_valid[!u_walk.active_reg]) begin
      land_record_seen <= 1'b1;
      land_record_at   <= longint'(sched_now);
    end
  end

  // table refusals
  task automatic run_refuse();
    logic [`ALK_TBL_ST_W-1:0] st;
    logic [`ALK_TBL_DATA_W-1:0] rd;
    int ins[N];
    logic [`ALK_TBL_DATA_W-1:0] good;
    logic [`ALK_TBL_DATA_W-1:0] w;
    foreach (ins[o]) ins[o] = -1;
    ins[0] = 1;
    ins[N-1] = 0;
    good = window_word(32, 8'h80, ins);
    table_cmd(`ALK_TBL_OP_WRITE, 5, good, st, rd);
    if (st !== `ALK_TBL_ST_OK) fail("a 32 ns window is refused");
    table_cmd(`ALK_TBL_OP_WRITE, 6, window_word(31, 8'h80, ins), st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a 31 ns window is taken");
    ins[2] = 1;
    table_cmd(`ALK_TBL_OP_WRITE, 6, window_word(100, 8'h80, ins), st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a window with a shared input is taken");
    ins[2] = -1;
    ins[1] = N - 1;
    table_cmd(`ALK_TBL_OP_WRITE, 6, window_word(100, 8'h80, ins), st, rd);
    if (st !== `ALK_TBL_ST_OK) fail("a window with distinct inputs is refused");
    w = window_word(100, 8'h80, ins);
    w[LSB+1*RW+:RW] = 5'h10 | 5'(N - 1);
    w[LSB+3*RW+:RW] = 5'h10 | 5'(N - 1);
    table_cmd(`ALK_TBL_OP_WRITE, 7, w, st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a window with input N-1 twice is taken");
    if (N < 16) begin
      w = window_word(100, 8'h80, ins);
      w[LSB+N*RW+:RW] = 5'h12;
      table_cmd(`ALK_TBL_OP_WRITE, 7, w, st, rd);
      if (st !== `ALK_TBL_ST_REFUSED) fail("a window naming an output past the ports is taken");
      w = window_word(100, 8'h80, ins);
      w[LSB+2*RW+:RW] = 5'h10 | 5'(N);
      table_cmd(`ALK_TBL_OP_WRITE, 7, w, st, rd);
      if (st !== `ALK_TBL_ST_REFUSED) fail("a window naming an input past the ports is taken");
    end
    table_cmd(`ALK_TBL_OP_WRITE, 16'h8006, good, st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a write to the operational bank is taken");
    table_cmd(`ALK_TBL_OP_WRITE, 16'h0406, good, st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a write past window 1023 is taken");
    table_cmd(`ALK_TBL_OP_INSERT, 6, good, st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("an insert is taken");
    pending = 1'b1;
    table_cmd(`ALK_TBL_OP_WRITE, 8, good, st, rd);
    if (st !== `ALK_TBL_ST_REFUSED) fail("a write while pending is taken");
    table_cmd(`ALK_TBL_OP_READ, 5, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== good) fail("a read while pending fails");
    pending = 1'b0;
    table_cmd(`ALK_TBL_OP_READ, 7, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== '0) fail("a refused write changed window 7");
    table_cmd(`ALK_TBL_OP_READ, 8, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== '0) fail("a write while pending changed window 8");
    table_cmd(`ALK_TBL_OP_READ, 16'h8005, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== '0) fail("the operational bank holds a window not written");
    swap_banks();
    table_cmd(`ALK_TBL_OP_READ, 16'h8005, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== good) fail("window 5 not in the operational bank after a swap");
    table_cmd(`ALK_TBL_OP_READ, 5, '0, st, rd);
    if (st !== `ALK_TBL_ST_OK || rd !== '0) fail("the new admin bank is not the old operational one");
    checks += 18;
  endtask

  task automatic run_schedule(longint until_ns);
    while (longint'(sched_now) < until_ns) @(posedge clk);
    check_until = until_ns;
    repeat (4 * SLOT) @(posedge clk);
  endtask

  initial begin
    longint base;
    longint t0;
    errors = 0;
    checks = 0;
    slots_checked = 0;
    valid_slots = 0;
    stepped_slots = 0;
    missed_after_step = 0;
    stale_after_step = 0;
    last_bad_after_step = 0;
    run_index = -1;
    run_slots = 0;
    check_from = 0;
    check_until = 64'h7fff_ffff_ffff_ffff;
    if (!$value$plusargs("test=%s", test_name)) test_name = "bounds";
    if (!$value$plusargs("ppm=%d", ppm)) ppm = 0;
    if (!$value$plusargs("offset=%d", step_by)) step_by = -700;
    if (!$value$plusargs("land=%d", land_window)) land_window = 1023;
    if (!$value$plusargs("into=%d", land_into)) land_into = 5;
    epoch = 0;
    stepping = 1'b0;
    step_time = 0;
    land_k = -1;
    land_taken = 1'b0;
    land_taken_at = 0;
    cut_pending = 1'b0;
    setting = 1'b0;
    set_time = 0;
    set_value = 0;
    set_restart_in = 0;
    step_fs = 1_875_000 + 1_875 * ppm / 1000;
    base = 1_000_000_000_000 + longint'($urandom_range(999_999));
    time_fs = base * FS_PER_NS;
    sched_now = 64'(base);

    repeat (3) @(posedge clk);
    rst <= 1'b0;
    wait (init_done);

    case (test_name)
      "refuse": run_refuse();
      "bounds", "ppm": begin
        load_list(0, 40, 32, (test_name == "ppm") ? 47 : 160);
        swap_banks();
        t0 = sched_now + 3000;
        check_from = sched_now + 200;
        single_timeline(t0, t0, list_sum(0) + ((test_name == "ppm") ? 0 : 70), 6);
        for (int k = 0; k < 40; k++) begin
          min_slots_seen[0].push_back(1000);
          max_slots_seen[0].push_back(0);
        end
        run_schedule(timeline[5].stop - 100);
        if (test_name == "ppm") begin
          foreach (min_slots_seen[0][k])
          if (min_slots_seen[0][k] < 2) fail($sformatf("window %0d got %0d slots", k, min_slots_seen[0][k]));
        end
      end
      "past": begin
        // the schedule started long ago, the walker joins in the middle of a cycle
        load_list(0, 24, 100, 300);
        swap_banks();
        t0 = sched_now - 50 * list_sum(0) - 17;
        check_from = sched_now + 1500;
        single_timeline(t0 + 50 * list_sum(0), sched_now + 1500, list_sum(0), 4);
        run_schedule(timeline[3].stop - 50);
      end
      "extend", "truncate": begin
        longint old_cycle;
        longint change;
        load_list(0, 12, 32, 120);
        swap_banks();
        load_list(1, 9, 32, 90);
        old_cycle = list_sum(0) + 40;
        t0 = sched_now + 2000;
        check_from = sched_now + 200;
        // the change falls inside the extension after the third cycle, or inside the third cycle
        if (test_name == "extend") change = t0 + 3 * old_cycle + old_cycle / 3;
        else change = t0 + 2 * old_cycle + old_cycle / 2;
        build_timeline(t0, t0, old_cycle, (test_name == "extend") ? old_cycle / 2 : old_cycle / 4,
                       change, list_sum(1) + 25, 4);
        if (test_name == "extend" && timeline[2].stop - timeline[2].start <= old_cycle)
          fail("the timeline did not extend");
        if (test_name == "truncate" && timeline[2].stop - timeline[2].start >= old_cycle)
          fail("the timeline did not truncate");
        run_schedule(timeline[$].stop - 100);
      end
      "one": begin
        load_list(0, 1, 32, 32);
        swap_banks();
        t0 = sched_now + 2000;
        check_from = sched_now + 200;
        single_timeline(t0, t0, 64, 60);
        run_schedule(timeline[59].stop - 40);
      end
      "step": begin
        // a list dense enough to fill the record FIFO when the view passes the step instant, so
        // the cut cycle still has windows to send at the restart
        load_list(0, 12, 100, 300);
        swap_banks();
        t0 = sched_now + 3000;
        check_from = sched_now + 200;
        step_time = t0 + 6 * (list_sum(0) + 40) + (list_sum(0) + 40) / 2 + 37;
        step_at <= 64'(step_time);
        step_offset <= 64'(step_by);
        step_epoch <= 4'd1;
        stepping = 1'b1;
        step_timeline(t0, list_sum(0) + 40, step_time, step_by, 6, 0, 0);
        while (stepping) @(posedge clk);
        $display("step at %0d by %0d ns", step_time, step_by);
        run_schedule(timeline[$].stop - 100);
        if (stepped_slots < 100) fail($sformatf("%0d slots checked after the step", stepped_slots));
      end
      "step_deep": begin
        // a full table of 32 ns windows, and a step of about the given offset adjusted so that the
        // landing falls land_into ns into window land_window of its cycle; step_at lies at_ns into
        // its cycle, and the step may land in the other bank, be cut, run beside table commands or
        // be followed by a second step
        longint cycle_time;
        longint landing;
        longint first;
        longint at_ns;
        longint cut_after;
        int after_list;
        int commands;
        bit second;
        bit set_during;
        longint change_before;
        load_list(0, 1024, 32, 32);
        swap_banks();
        if (!$value$plusargs("land_list=%d", after_list)) after_list = 0;
        if (!$value$plusargs("change=%d", change_before)) change_before = 0;
        if (change_before > 0) after_list = 1;
        if (after_list == 1) load_list(1, 1024, 32, 32);
        cycle_time = list_sum(0);
        if (!$value$plusargs("at=%d", at_ns)) at_ns = cycle_time / 2 + 37;
        if (!$value$plusargs("cut=%d", cut_after)) cut_after = 0;
        if (!$value$plusargs("commands=%d", commands)) commands = 0;
        second = $test$plusargs("second");
        set_during = $test$plusargs("set_during");
        t0 = sched_now + 3000;
        check_from = sched_now + 200;
        step_time = t0 + 2 * cycle_time + at_ns;
        landing = step_time + step_by - t0;
        if (landing < 0) $fatal(1, "landing before the first cycle");
        landing = t0 + (landing / cycle_time) * cycle_time + land_window * 32 + land_into;
        step_by = landing - step_time;
        step_at <= 64'(step_time);
        step_offset <= 64'(step_by);
        step_epoch <= 4'd1;
        stepping = 1'b1;
        cut_pending = cut_after > 0;
        if (change_before > 0) begin
          // the landing falls in the same window of list 1, counted from the change
          longint change_at;
          change_at = step_time - change_before;
          landing = change_at + ((step_time + step_by - change_at) / list_sum(1)) * list_sum(1) +
              land_window * 32 + land_into;
          step_by = landing - step_time;
          step_offset <= 64'(step_by);
          change_step_timeline(t0, change_at, step_time, landing);
        end else begin
          step_timeline(t0, cycle_time, step_time, step_by, 3, after_list, cut_after);
        end
        first = -1;
        foreach (timeline[k]) if (timeline[k].restart) first = k;
        if (first < 0 || timeline[first].from != landing ||
            (landing - timeline[first].start) / 32 != land_window)
          fail("the reference timeline does not land in the chosen window");

        // reads of both banks back to back while the walker skips
        if (commands > 0) begin
          fork
            begin
              logic [`ALK_TBL_ST_W-1:0] st;
              logic [`ALK_TBL_DATA_W-1:0] rd;
              int k;
              k = 0;
              while (stepping) begin
                table_cmd(`ALK_TBL_OP_READ, (k % 2) ? (16'h8000 | (k % 1024)) : (k % 1024), '0,
                          st, rd);
                if (st !== `ALK_TBL_ST_OK) fail("a table read during the step failed");
                k++;
              end
              $display("%0d table reads during the step", k);
              if (k < 1000) fail("too few table reads during the step");
            end
          join_none
        end

        // a set drops the step while the free context still skips into the landing cycle
        if (set_during) begin
          longint from;
          wait (land_taken);
          repeat (200) @(posedge clk);
          if (u_walk.ctx_head_valid[!u_walk.active_reg])
            fail("the landing record is ready before the set, the set does not meet the skip");
          set_time = sched_now;
          set_value = sched_now + 5_000_000;
          from = set_value + LOOKAHEAD_NS;
          for (int k = 0; k < 3; k++) begin
            cycle_t c;
            c.start = t0 + ((from - t0) / cycle_time + k) * cycle_time;
            c.stop = c.start + cycle_time;
            c.from = (k == 0) ? from : c.start;
            c.list = 0;
            c.epoch = 2;
            c.restart = 0;
            timeline.push_back(c);
          end
          land_k = -1;
          setting = 1'b1;
          while (setting) @(posedge clk);
          $display("set at %0d to %0d ns while the landing cycle was skipped", set_time, set_value);
        end

        while (stepping) @(posedge clk);
        if (!set_during)
          $display("step at %0d by %0d ns, landing %0d ns into window %0d, landing cycle taken %0d ns and its record ready %0d ns before the step",
                 step_time, step_by, land_into, land_window, step_time - land_taken_at,
                 step_time - land_record_at);
        if (second) begin
          longint at2;
          longint landing2;
          repeat (32) @(posedge clk);
          at2 = sched_now + 32_768;
          landing2 = at2 + 1_100_000;
          landing2 = t0 + ((landing2 - t0) / cycle_time) * cycle_time + 1023 * 32 + 5;
          second_step_timeline(t0, cycle_time, at2, landing2 - at2);
          step_time = at2;
          step_by = landing2 - at2;
          step_at <= 64'(at2);
          step_offset <= 64'(step_by);
          step_epoch <= 4'd2;
          stepping = 1'b1;
          while (stepping) @(posedge clk);
          $display("second step at %0d by %0d ns, %0d ns into its cycle, landing cycle taken %0d ns and its record ready %0d ns before the step",
                   step_time, step_by, (step_time - t0) % cycle_time, step_time - land_taken_at,
                   step_time - land_record_at);
        end
        run_schedule(timeline[$].stop - 100);
        if (stepped_slots < 1000) fail($sformatf("%0d slots checked after the step", stepped_slots));
        $display("after the step: %0d slots without a window, %0d with a stale one, the last %0d ns after the landing",
                 missed_after_step, stale_after_step,
                 (missed_after_step + stale_after_step > 0) ? last_bad_after_step - landing : 0);
      end
      "set": begin
        // the same list before and after a set of 5 ms forward; the new epoch starts at the view time
        // of the set, and the slots in between have no window
        longint cycle_time;
        longint from;
        int old_cycles;
        load_list(0, 12, 100, 300);
        swap_banks();
        cycle_time = list_sum(0) + 40;
        t0 = sched_now + 3000;
        check_from = sched_now + 200;
        set_time = t0 + 6 * cycle_time + cycle_time / 3;
        set_value = set_time + 5_000_000;
        single_timeline(t0, t0, cycle_time, 12);
        old_cycles = timeline.size();
        from = set_value + LOOKAHEAD_NS;
        for (int k = 0; k < 6; k++) begin
          cycle_t c;
          c.start = t0 + ((from - t0) / cycle_time + k) * cycle_time;
          c.stop = c.start + cycle_time;
          c.from = (k == 0) ? from : c.start;
          c.list = 0;
          c.epoch = 1;
          c.restart = 0;
          timeline.push_back(c);
        end
        setting = 1'b1;
        while (setting) @(posedge clk);
        $display("set at %0d to %0d ns", set_time, set_value);
        run_schedule(timeline[$].stop - 100);
        if (stepped_slots < 100) fail($sformatf("%0d slots checked after the set", stepped_slots));
        if (old_cycles == 0) fail("no cycle before the set");
      end
      "full": begin
        load_list(0, 1024, 32, 64);
        swap_banks();
        t0 = sched_now + 3000;
        check_from = sched_now + 200;
        single_timeline(t0, t0, list_sum(0), 2);
        run_schedule(timeline[1].stop - 100);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    $display("slots checked %0d, in a window %0d, checks %0d", slots_checked, valid_slots, checks);
    if (test_name != "refuse" && valid_slots < 20) fail("too few slots in a window");
    if (errors == 0 && checks > 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(20_000_000);
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
