// Gate lists while the MAC inserts control frames for changes of pfc_req.
class alk_gate_pfc_tests extends alk_sched_tests;
  // a control frame ahead of a frame delays it by up to 11 MAC cycles
  localparam real ControlDelay = 70.4;

  // From the input buffer's decision, pfc_req changes within a core cycle, the synchronizer and 150
  // pending cycles, and the control frame starts within the worst delay of the interface. One MAC cycle
  // is added to each for the cycle in which the MAC model samples pfc_req.
  localparam real ChangeBound = 1.9 + 25.6 + 960.0 + 6.4 + 6.4;
  localparam real StartBound = 2709.1 + 6.4;

  // a flush shows in TSEL_STATUS after the status crossing and the polling interval
  localparam real FlushShown = 500.0;

  // channel flushes of the gated port as TSEL_STATUS showed them, with the schedule time of each read
  bit polling;
  real flush_time[$];

  // the lossless frame of each round
  alk_frame round_frames[$];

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

  // One round per gate cycle: a lossless frame into port 1, ending at a point that sweeps the class 7
  // window, raises pfc_req of port 1 when the input buffer takes it and lowers it once it has left. Each
  // change makes the MAC of port 1 send a control frame on its line. A class 7 frame waits for every
  // window of port 1.
  task pfc_rounds(int rounds, longint change, longint cycle, longint window_offset);
    for (int k = 0; k < rounds; k++) begin
      longint cycle_start = change + ((longint'(ptp_now()) - change) / cycle + 2) * cycle;
      real window = real'(cycle_start + window_offset);
      alk_frame f = frame_to(1, 2, $urandom_range(512, 64), 3);
      round_frames.push_back(f);
      send_ending_at(1, f, window - 1500.0 + 45.0 * (k % 40));
    end
  endtask

  // Port 1 runs a gate list with a 400 ns class 7 window in every 3 us while inputs 2 and 3 load it with
  // best-effort frames of every length and input 0 sends one class 7 frame for each window. Lossless
  // frames into port 1 make its pfc_req change around the windows, first in PFC mode (class 3) and then
  // in PAUSE mode. Every frame on port 1 must start with its gate open and end before its close, and
  // every class 7 frame must start within 6.4 ns of its window's opening. The MAC's control frames must
  // carry class 3 alone in PFC mode and all eight classes in PAUSE mode, and each must start within the
  // worst delay of the interface.
  task gate_pfc(int rounds);
    alk_list_config cfgs[int];
    alk_tsel_options opt = new();
    bit refused;
    longint now;
    longint change;
    real check_start;
    int lost;
    int near_open = 0;
    int phase_controls[2];
    int forced;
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

    // In PAUSE mode input 0 pauses its partner whenever it holds a class 7 frame. Its partner answers
    // within 64 cycles, so that the XON after each frame resumes it before the next frame is due 1.5 us
    // ahead of its window. A partner at the worst response could hold that frame past its window.
    env.rx[0].answer_worst = 64;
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

    check_forced(forced);
    check_controls();
    check_rounds();
    check_offered();
    if (forced > 0) allow_forced(forced);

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
        if (env.tx[1].controls[k].start_ptp > sched_open[id] - 2000.0 && env.tx[1].controls[k].start_ptp < c.first_ptp)
          $display("  class 7 frame %0d (offered at %.1f, first beat at %.1f): control frame %02h, %s",
                   id, c.offered_ptp, c.first_ptp, env.tx[1].controls[k].value,
                   $sformatf("change at %.1f, start at %.1f", env.tx[1].controls[k].change_ptp,
                             env.tx[1].controls[k].start_ptp));
    end
    $display("gate and PFC: %0d control frames in PFC mode and %0d in PAUSE mode, %0d %s",
             phase_controls[0], phase_controls[1], near_open, "started within 1 us before an opening");
    $display("gate and PFC: %0d class 7 frames, worst start error %.2f ns, %0d late, %0d lost", sched_open.size(),
             worst_start, sched_late, lost);
    $display("gate and PFC: %0d gaps of three idle cycles ahead of a waiting frame on port 1, %0d channel flushes",
             env.tx[1].worst_gaps, flush_time.size());
    if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost");
    if (flush_time.size() > 2 * forced) fail("fetched frames returned without a forced release");
    if (phase_controls[0] < rounds || phase_controls[1] < rounds)
      fail("too few changes of pfc_req on port 1");
    if (near_open == 0) fail("no control frame came just before a window");
    if (env.tx[1].worst_gaps == 0) fail("the MAC's longest gap never delayed a waiting frame");
  endtask

  // Best-effort frames of up to 1,518 bytes run for longer than 150 MAC cycles right up to the class 7
  // openings, so the list does not meet the schedule condition of the interface and releases may be forced.
  // The count must agree between the port counter and the interrupt, and no other port changes pfc_req.
  task check_forced(output int forced);
    bit [31:0] status;
    bit [31:0] count;
    forced = 0;
    for (int p = 0; p < num_ports; p++) begin
      env.axil.read_ok(env.counter_reg(p, ALK_REG_CNT_PFC_FORCED), count);
      if (p == 1) forced = count;
      else if (count != 0) fail($sformatf("port %0d counted %0d forced releases without a change", p, count));
    end
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (status[13] != (forced > 0))
      fail($sformatf("IRQ_STATUS.PFC_FORCED %0d with %0d forced releases", status[13], forced));
    if (forced > env.tx[1].controls.size())
      fail($sformatf("%0d forced releases for %0d control frames", forced, env.tx[1].controls.size()));
    $display("gate and PFC: %0d forced releases on port 1", forced);
  endtask

  // Each control frame starts within 254 MAC cycles of its change, plus 12 for each control frame waiting
  // or on the line at the change.
  task check_controls();
    real worst = 0.0;
    foreach (env.tx[1].controls[i]) begin
      alk_control_frame c = env.tx[1].controls[i];
      int ahead = 0;
      real bound;
      for (int k = 0; k < i; k++)
        if (env.tx[1].controls[k].start_ptp + 12 * 6.4 > c.change_ptp) ahead++;
      bound = 6.4 * (254 + 12 * ahead) + 6.4;
      if (c.start_ptp - c.change_ptp > worst) worst = c.start_ptp - c.change_ptp;
      if (c.start_ptp - c.change_ptp > bound)
        fail($sformatf("control frame %02h changed at %.1f starts at %.1f, after %.1f ns with %0d ahead", c.value,
                       c.change_ptp, c.start_ptp, c.start_ptp - c.change_ptp, ahead));
    end
    if (env.tx[1].control_wait.size() > 0) fail("control frames still waiting at the end");
    $display("gate and PFC: worst delay from a change of pfc_req to its control frame %.1f ns", worst);
  endtask

  // The input buffer decides XON for a round's frame before the frame's first beat leaves port 2. Unless
  // the next round's frame arrives first, pfc_req returns to zero within ChangeBound of that beat, after
  // the XOFF change, and its control frame starts within StartBound.
  task check_rounds();
    int checked = 0;
    int merged = 0;
    foreach (round_frames[k]) begin
      alk_frame f = round_frames[k];
      real arrived = env.ptp.at(f.end_time);
      real left = -1.0;
      real xoff_change = -1.0;
      bit released = 0;
      foreach (env.tx[2].frames[i])
        if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) left = env.tx[2].frames[i].first_ptp;
      if (left < 0.0) begin
        fail($sformatf("lossless frame %0d of round %0d never left port 2", f.id, k));
        continue;
      end
      if (k + 1 < round_frames.size() && env.ptp.at(round_frames[k+1].end_time) <= left + ChangeBound) continue;
      foreach (env.tx[1].controls[i]) begin
        alk_control_frame c = env.tx[1].controls[i];
        if (c.change_ptp <= arrived || c.change_ptp > left + ChangeBound) continue;
        if (c.value != 0) xoff_change = c.change_ptp;
        else if (xoff_change >= 0.0 && c.start_ptp <= left + StartBound) released = 1;
      end
      if (xoff_change < 0.0) begin
        merged++;
        continue;
      end
      checked++;
      if (!released)
        fail($sformatf("round %0d: XOFF at %.1f, frame left port 2 at %.1f, no XON control frame by %.1f", k,
                       xoff_change, left, left + StartBound));
    end
    $display("gate and PFC: %0d rounds with XOFF and XON checked, %0d without a control frame, %0d not checked",
             checked, merged, round_frames.size() - checked - merged);
    if (checked == 0) fail("no round could be checked for its XON");
  endtask

  // A frame decided before a release is offered before the change reaches pfc_req, two cycles after its
  // decision, and its control frame must not start ahead of it. Frames decided after the release allow for
  // the control frame and may wait behind it.
  task check_offered();
    int ahead = 0;
    int behind = 0;
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      foreach (env.tx[1].controls[k]) begin
        alk_control_frame x = env.tx[1].controls[k];
        if (x.start_ptp < c.offered_ptp - 0.5 || x.start_ptp >= c.first_ptp - 0.5) continue;
        if (c.offered_ptp >= x.change_ptp - 0.5) begin
          behind++;
          continue;
        end
        ahead++;
        if (ahead <= 10)
          $display("  control frame %02h changed at %.1f, started at %.1f, ahead of a frame offered at %.1f, %s",
                   x.value, x.change_ptp, x.start_ptp, c.offered_ptp, $sformatf("first beat at %.1f", c.first_ptp));
      end
    end
    $display("gate and PFC: %0d control frames went ahead of a frame decided before them, %0d of one decided after",
             ahead, behind);
    if (ahead > 0) fail("control frames went ahead of decided frames");
  endtask

  // A forced release can delay the frame at the next opening by one control frame. Each class 7 frame that
  // follows a control frame within the 150 cycles before its opening gets that allowance, and no more
  // frames may use it than releases were forced.
  task allow_forced(int forced);
    int used = 0;
    foreach (env.tx[1].frames[i]) begin
      alk_capture c = env.tx[1].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      if (!sched_open.exists(id) || c.first_ptp - sched_open[id] <= 6.4) continue;
      foreach (env.tx[1].controls[k])
        if (env.tx[1].controls[k].change_ptp > sched_open[id] - 960.0 && env.tx[1].controls[k].start_ptp < c.first_ptp) begin
          sched_latest[id] = sched_open[id] + 6.4 + ControlDelay;
          used++;
          break;
        end
    end
    $display("gate and PFC: %0d class 7 frames later than 6.4 ns after a forced release", used);
    if (used > forced) fail($sformatf("%0d class 7 frames delayed by %0d forced releases", used, forced));
  endtask
endclass
