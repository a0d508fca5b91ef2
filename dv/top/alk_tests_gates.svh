// Gate lists while the MAC inserts control frames for changes of pfc_req.
class alk_gate_pfc_tests extends alk_sched_tests;
  // a control frame that goes ahead of a frame delays it by up to 11 MAC cycles
  localparam real ControlDelay = 70.4;
  localparam real DecisionLead = 12.8;

  // A frame fetched ahead is decided within its channel's backlog of 32 cycles and the two control frames
  // that may come after its fetch, 56 cycles, and the flush that returns it follows its decision.
  localparam real FetchWindow = 360.0;

  // A returned frame's beats are dropped at 8 bytes per cycle, up to 1.2 us for the longest frame, ahead of
  // a class 7 frame fetched up to 256 ns before its opening.
  localparam real DropWindow = 1500.0;

  // a flush shows in TSEL_STATUS after the status crossing and the polling interval
  localparam real FlushShown = 500.0;

  // channel flushes of the gated port as TSEL_STATUS showed them, with the schedule time of each read
  bit polling;
  real flush_time[$];

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "gate_pfc";
  endfunction

  task run(string name, int frames);
    case (name)
      "gate_pfc": gate_pfc(frames > 0 ? frames : 30);
      default: fail($sformatf("unknown gate test %s", name));
    endcase
    env.slot_obs = null;
    env.errors += errors;
  endtask

  // TSEL_STATUS of port p read every 50 core cycles, the time of every read that shows a new flush kept
  task poll_flushes(int p);
    bit [31:0] status;
    bit [7:0] last;
    env.axil.read_ok(ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE * p + ALK_REG_TSEL_STATUS, status);
    last = status[23:16];
    while (polling) begin
      env.core_cycles(50);
      env.axil.read_ok(ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE * p + ALK_REG_TSEL_STATUS, status);
      for (bit [7:0] n = last; n != status[23:16]; n++) flush_time.push_back(ptp_now());
      last = status[23:16];
    end
  endtask

  // changes of pfc_req on port p with their control frames, waiting ones included
  function void all_controls(int p, ref alk_control_frame list[$]);
    list.delete();
    foreach (env.tx[p].controls[i]) list.push_back(env.tx[p].controls[i]);
    foreach (env.tx[p].control_wait[i]) list.push_back(env.tx[p].control_wait[i]);
  endfunction

  // Control frames that may delay a frame decided a lead before its first offer: those whose change
  // appeared from its decision up to its first beat.
  function int changes_in_decision(alk_control_frame list[$], alk_capture c);
    int n = 0;
    foreach (list[i])
      if (list[i].change_ptp >= c.offered_ptp - DecisionLead - 0.5 && list[i].change_ptp <= c.first_ptp + 0.5) n++;
    return n;
  endfunction

  // The delay the interface allows a class 7 frame of port p waiting for its opening at open_at: a control
  // frame delay for each change from its decision to its first beat, for each change from the decision of
  // the last frame before the opening to its own decision, and for a change shortly before a channel flush
  // that may have returned a frame fetched ahead of it, with 6.4 ns for every 8 bytes of that frame, taken
  // as the longest frame the port sent from the flush to a cycle of the gate list after this frame.
  function real start_allowance(int p, alk_capture c, real open_at, real cycle, ref int cases[3]);
    alk_control_frame list[$];
    alk_capture previous = null;
    int in_decision;
    int after_previous = 0;
    int returned = 0;
    real flushed_at = 0.0;
    real allowance;
    all_controls(p, list);
    in_decision = changes_in_decision(list, c);
    foreach (env.tx[p].frames[i])
      if (env.tx[p].frames[i].first_ptp < open_at && env.tx[p].frames[i] != c &&
          (previous == null || env.tx[p].frames[i].first_ptp > previous.first_ptp))
        previous = env.tx[p].frames[i];
    foreach (list[i]) begin
      real t = list[i].change_ptp;
      if (t >= c.offered_ptp - DecisionLead - 0.5) continue;
      if (previous != null && t >= previous.offered_ptp - DecisionLead - 0.5) after_previous++;
      else
        foreach (flush_time[k])
          if (flush_time[k] >= open_at - DropWindow && flush_time[k] <= c.first_ptp + FlushShown &&
              t >= flush_time[k] - FlushShown - FetchWindow && t <= flush_time[k]) begin
            returned = 1;
            flushed_at = flush_time[k] - FlushShown;
          end
    end
    allowance = ControlDelay * (in_decision + after_previous);
    if (returned) begin
      int longest = 0;
      foreach (env.tx[p].frames[i])
        if (env.tx[p].frames[i].first_ptp > flushed_at && env.tx[p].frames[i].first_ptp < c.first_ptp + cycle &&
            env.tx[p].frames[i] != c &&
            env.tx[p].frames[i].data.size() > longest)
          longest = env.tx[p].frames[i].data.size();
      allowance += ControlDelay + 6.4 * ((longest + 7) / 8);
    end
    if (in_decision > 0) cases[0]++;
    if (after_previous > 0) cases[1]++;
    if (returned) cases[2]++;
    return allowance;
  endfunction

  // One round per gate cycle: a lossless frame into port 1, ending at a point that sweeps the class 7
  // window, raises pfc_req of port 1 when the input buffer takes it and lowers it once it has left. Each
  // change makes the MAC of port 1 send a control frame on its line. A class 7 frame waits for every
  // window of port 1.
  task pfc_rounds(int rounds, longint change, longint cycle, longint window_offset);
    for (int k = 0; k < rounds; k++) begin
      longint cycle_start = change + ((longint'(ptp_now()) - change) / cycle + 2) * cycle;
      real window = real'(cycle_start + window_offset);
      alk_frame f = frame_to(1, 2, $urandom_range(512, 64), 3);
      send_ending_at(1, f, window - 1500.0 + 45.0 * (k % 40));
    end
  endtask

  // Port 1 runs a gate list with a 400 ns class 7 window in every 3 us while inputs 2 and 3 load it with
  // best-effort frames of every length and input 0 sends one class 7 frame for each window. Lossless
  // frames into port 1 make its pfc_req change around the windows, first in PFC mode (class 3) and then
  // in PAUSE mode. Every frame on port 1 must start with its gate open and end before its close, and
  // every class 7 frame must start within 6.4 ns of its window's opening, except by the delays that the
  // interface allows for control frames. The MAC's control frames must carry class 3 alone in PFC mode
  // and all eight classes in PAUSE mode.
  task gate_pfc(int rounds);
    alk_list_config cfgs[int];
    alk_tsel_options opt = new();
    bit refused;
    longint now;
    longint change;
    real check_start;
    int lost;
    int excused = 0;
    int near_open = 0;
    int phase_controls[2];
    int cases[3] = '{0, 0, 0};
    localparam longint Cycle = 3000;
    localparam longint WindowOffset = 1000;

    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd0, 5'd0, 11'd1});
    env.teach(1);
    write_tsel(1, opt);
    reserve_class_space(7, 64);
    cfgs[3] = gate_pattern(future_base(40000), Cycle, WindowOffset, 400);
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    change = model.gcl[1].configs[model.gcl[1].configs.size()-1].change_time;
    wait_change(cfgs);

    // best-effort load of every length from inputs 2 and 3, classes 0 to 2
    foreach (be_dest[p]) be_dest[p].delete();
    for (int p = 2; p < num_ports; p++) begin
      be_dest[p].push_back(1);
      be_on[p] = 1;
      env.rx[p].idle_min = 40;
      env.rx[p].idle_max = 160;
    end
    be_pcp_low = 0;
    be_pcp_high = 2;
    be_len_low = 64;
    be_len_high = 1518;
    start_feeders();
    check_start = ptp_now();
    polling = 1;
    fork
      class7_per_window(0, 1, 1.0e15);
      poll_flushes(1);
    join_none

    pfc_rounds(rounds, change, Cycle, WindowOffset);
    env.core_cycles(4000);
    phase_controls[0] = env.tx[1].controls.size();

    // PAUSE mode on the total occupancy, with the class 0 levels
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC, {5'd0, 11'd0, 5'd0, 11'd1});
    env.axil.write_ok(ALK_REG_CTRL, 32'h3);
    env.core_cycles(2000);
    begin
      int from = env.tx[1].controls.size();
      pfc_rounds(rounds, change, Cycle, WindowOffset);
      env.core_cycles(4000);
      phase_controls[1] = env.tx[1].controls.size() - from;
      for (int i = from; i < env.tx[1].controls.size(); i++)
        if (env.tx[1].controls[i].value != 8'h00 && env.tx[1].controls[i].value != 8'hFF)
          fail($sformatf("PAUSE mode: control frame with pfc_req %02h at %.1f", env.tx[1].controls[i].value,
                         env.tx[1].controls[i].change_ptp));
    end
    for (int i = 0; i < phase_controls[0]; i++)
      if (env.tx[1].controls[i].value != 8'h00 && env.tx[1].controls[i].value != 8'h08)
        fail($sformatf("PFC mode: control frame with pfc_req %02h at %.1f", env.tx[1].controls[i].value,
                       env.tx[1].controls[i].change_ptp));
    class7_stop = 1;
    env.core_cycles(4000);
    polling = 0;
    stop_feeders();
    env.drain();
    env.axil.write_ok(ALK_REG_CTRL, 32'h1);

    // frames that control frames may delay past their close, and class 7 frames they may delay past their
    // opening, by the cases of the interface
    begin
      alk_control_frame list[$];
      all_controls(1, list);
      foreach (env.tx[1].frames[i]) begin
        alk_capture c = env.tx[1].frames[i];
        int unsigned id = alk_frame::tag_of(c.data);
        int n;
        if (c.first_ptp < check_start) continue;
        n = changes_in_decision(list, c);
        if (n > 0) gate_check.close_extra[id] = ControlDelay * n;
        if (sched_open.exists(id)) begin
          real allowance = start_allowance(1, c, sched_open[id], real'(Cycle), cases);
          if (allowance > 0.0) begin
            sched_latest[id] = sched_open[id] + 6.4 + allowance;
            excused++;
          end
        end
      end
    end

    // control frames sent in the last microsecond before a class 7 opening
    foreach (env.tx[1].controls[i]) begin
      real t = env.tx[1].controls[i].start_ptp;
      longint open_at;
      longint close_at;
      model.gcl[1].open_interval(7, longint'(t), open_at, close_at);
      if (real'(open_at) - t < 1000.0 && real'(open_at) > t) near_open++;
    end

    finish_gate_checks(check_start);
    check_starts(lost);

    // the control frames near each late class 7 frame, for the report
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      if (!sched_open.exists(id) || c.first_ptp - sched_open[id] <= 6.4) continue;
      foreach (env.tx[1].frames[k])
        if (env.tx[1].frames[k].last_ptp > c.first_ptp - 300.0 && env.tx[1].frames[k] != c &&
            env.tx[1].frames[k].first_ptp < c.first_ptp)
          $display("  class 7 frame %0d (first beat at %.1f): %0d B frame offered at %.1f, on the line %.1f to %.1f",
                   id, c.first_ptp, env.tx[1].frames[k].data.size(), env.tx[1].frames[k].offered_ptp,
                   env.tx[1].frames[k].first_ptp, env.tx[1].frames[k].last_ptp);
      foreach (flush_time[k])
        if (flush_time[k] > c.first_ptp - 2000.0 && flush_time[k] < c.first_ptp + FlushShown)
          $display("  class 7 frame %0d (first beat at %.1f): channel flush seen at %.1f", id, c.first_ptp,
                   flush_time[k]);
      foreach (env.tx[1].controls[k])
        if (env.tx[1].controls[k].start_ptp > c.first_ptp - 2000.0 && env.tx[1].controls[k].start_ptp < c.first_ptp)
          $display("  class 7 frame %0d (offered at %.1f, first beat at %.1f): control frame %02h, %s",
                   id, c.offered_ptp, c.first_ptp, env.tx[1].controls[k].value,
                   $sformatf("change at %.1f, start at %.1f", env.tx[1].controls[k].change_ptp,
                             env.tx[1].controls[k].start_ptp));
    end
    $display("gate and PFC: %0d control frames in PFC mode and %0d in PAUSE mode, %0d %s",
             phase_controls[0], phase_controls[1], near_open, "started within 1 us before an opening");
    $display("gate and PFC: %0d class 7 frames, worst start error %.2f ns, %0d late, %0d lost", sched_open.size(),
             worst_start, sched_late, lost);
    $display("gate and PFC: %0d class 7 frames may start late, %0d %s, %0d %s, %0d by a returned frame",
             excused, cases[0], "by a change after their decision", cases[1],
             "by one after the decision of the frame before", cases[2]);
    $display("gate and PFC: %0d gaps of three idle cycles ahead of a waiting frame on port 1, %0d channel flushes",
             env.tx[1].worst_gaps, flush_time.size());
    if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost");
    if (phase_controls[0] < rounds || phase_controls[1] < rounds)
      fail("too few changes of pfc_req on port 1");
    if (near_open == 0) fail("no control frame came just before a window");
    if (env.tx[1].worst_gaps == 0) fail("the MAC's longest gap never delayed a waiting frame");
  endtask
endclass
