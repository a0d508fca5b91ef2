// Time steps against pending schedule changes: stream gates across steps, and commits and steps
// whose leads meet.
class alk_step_tests extends alk_sched_tests;
  alk_psfp_tests psfp;

  localparam int GatesPerPort = 4;
  localparam int CommitStatusLead = 3;

  int senders;

  function new(alk_env env);
    super.new(env);
    psfp = new(env);
  endfunction

  static function bit known(string name);
    return name == "sgate_step" || name == "commit_step";
  endfunction

  task run(string name, int frames);
    case (name)
      "sgate_step": sgate_step(frames > 0 ? frames : 6);
      "commit_step": commit_step();
      default: fail($sformatf("unknown step test %s", name));
    endcase
    env.slot_obs = null;
    env.errors += errors + psfp.errors;
  endtask

  // A step request that must be refused, leaving any pending step and the epoch as they were.
  task step_refused(longint offset, bit pending, string what);
    bit [31:0] status;
    write64(ALK_REG_STEP_OFFSET_LO, offset);
    env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (!status[8]) begin
      fail($sformatf("%s: step not refused, STEP_STATUS %08h", what, status));

      // the ideal clock follows a step that was taken, so the later checks stay meaningful
      if (status[0] && !pending) begin
        longint step_at;
        read64(ALK_REG_STEP_TIME_LO, step_at);
        void'(env.ptp.step($realtime, real'(step_at), real'(offset)));
        step_marks.push_back(real'(step_at));
        step_marks.push_back(real'(step_at + offset));
        step_epoch = (step_epoch + 1) % 16;
        wait_step_done();
        return;
      end
    end
    if (status[0] != pending) fail($sformatf("%s: STEP_STATUS.PENDING %0d, expected %0d", what, status[0], pending));
    if (status[7:4] != step_epoch) fail($sformatf("%s: epoch %0d, expected %0d", what, status[7:4], step_epoch));
    expect_irq(ALK_IRQ_STEP_REFUSED, "STEP_REFUSED");
  endtask

  task expect_lead(bit value, string when);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[CommitStatusLead] != value)
      fail($sformatf("COMMIT_STATUS.LEAD %0d %s, expected %0d", status[CommitStatusLead], when, value));
  endtask

  // stream gates

  // a frame whose first beat's cycle begins within half a MAC cycle of stamp, waiting across steps
  task send_stamped(alk_frame f, real stamp);
    int p = f.src;
    env.wait_ptp(stamp - env.mac_period[p] / 2.0);
    env.rx[p].send(f);
    while (!f.sent) env.mac_cycles(p, 1);
  endtask

  // Frames on every stream stamped at random times in [from, to) of schedule time, spaced so that each
  // port sends one at a time. A step may lie inside the span, so the waits follow the ideal clock.
  task stream_traffic(real from, real to, int per_stream);
    senders = num_ports;
    for (int p = 0; p < num_ports; p++) begin
      automatic int q = p;
      fork
        begin
          real spacing = (to - from) / (per_stream * GatesPerPort);
          for (int i = 0; i < per_stream * GatesPerPort; i++) begin
            alk_psfp_stream s = psfp.port_streams[q][$urandom_range(GatesPerPort - 1, 0)];
            real stamp = from + i * spacing + $urandom_range(int'(spacing) / 2, 0);
            send_stamped(psfp.stream_frame(s, $urandom_range(256, 64)), stamp);
          end
          senders--;
        end
      join_none
    end
    wait (senders == 0);
  endtask

  // Frames of the given gates stamped in [from, to), and how many of them find their gate in the
  // model in a state other than the one the gate's previous configuration would give if it had run on.
  function void stamped_in(real from, real to, int slot, output int frames, output int distinct);
    frames = 0;
    distinct = 0;
    foreach (env.rx[p])
      foreach (env.rx[p].record[i]) begin
        alk_frame f = env.rx[p].record[i];
        int h = psfp.model.handle_of(f);
        int n;
        bit stopped;
        alk_sgate gate;
        alk_sgate_config old;
        alk_sgate_state now_state;
        alk_sgate_state old_state;
        longint t = longint'($floor(f.start_ptp));
        if (!f.sent || f.start_ptp < from || f.start_ptp >= to || h < 0) continue;
        if ((h % GatesPerPort == 3) != (slot == 3)) continue;
        frames++;
        gate = psfp.model.gates[h];
        n = gate.configs.size();
        if (n < 2) continue;
        now_state = gate.state_at(t);
        old = gate.configs[n-2];
        stopped = old.stopped;
        old.stopped = 0;
        old_state = old.enable ? old.list_state(t) : old.initial_state(t, t + 1);
        old.stopped = stopped;
        if (now_state.open != old_state.open) distinct++;
      end
  endfunction

  // list of gate g in configuration version v: open for open_ns from offset in every cycle
  function alk_sgate_config sgate_list(int g, int v, longint base, longint cycle, longint offset, longint open_ns,
                                       bit init_open = 1);
    alk_sgate_config c = new();
    c.base = base;
    c.cycle = cycle;
    c.start = 256 * v + 4 * g;
    c.init_open = init_open;
    if (offset > 0) void'(c.add(offset, 0));
    void'(c.add(open_ns, 1));
    if (cycle - offset - open_ns > 0) void'(c.add(cycle - offset - open_ns, 0));
    return c;
  endfunction

  // A forward step that jumps over a pending change of the stream gates, and a backward step that lands
  // inside a later commit's lead. Every gate has one stream per port. After the forward step every
  // gate of the change must run its new list from the stepped time, so frames stamped from 100 ns after
  // the step get the new list's state there. After the backward step the gates that the later commit
  // enables must show their old state (open) until the commit's CurrentTime comes round again, and
  // their new initial state (closed) only from then on. Every frame's verdict and every counter are
  // compared with the policing model.
  task sgate_step(int per_stream);
    int gates = num_ports * GatesPerPort;
    longint base;
    longint current_time;
    longint change;
    longint at;
    bit refused;
    real landing;
    int frames;
    int distinct;
    env.check_counters = 0;
    env.teach(1);

    // one stream and one gate for each port and slot
    for (int p = 0; p < num_ports; p++)
      for (int k = 0; k < GatesPerPort; k++) begin
        int g = GatesPerPort * p + k;
        alk_psfp_stream s = psfp.make_stream(g, p, (p + 1 + k % (num_ports - 1)) % num_ports, 8 + k, k, 0, g);
        psfp.add_stream(s);
        psfp.port_streams[p].push_back(s);
        env.rx[s.dst].send(env.make(s.dst, 48'hFFFFFFFFFFFF, s.da, 64));
      end
    env.drain(3000.0);

    // lists of 8 us cycles, open for half of each
    base = future_base(40000);
    for (int g = 0; g < gates; g++) psfp.write_gate(g, sgate_list(g, 0, base + 500 * g, 8000, 0, 4000));
    psfp.commit_gates(current_time, refused);
    if (refused) fail("first stream gate commit refused");
    psfp.wait_gates();
    psfp.clear_counters();

    // New lists of 6 us cycles for the gates of slots 0 to 2, changing 50 us after CurrentTime, and the
    // gates of slot 3 disabled at CurrentTime.
    begin
      longint lead_end = longint'(ptp_now()) + CommitLead + 1000;
      change = ((lead_end + 50000 + 999) / 1000) * 1000;
      for (int g = 0; g < gates; g++) begin
        if (g % GatesPerPort == 3) begin
          alk_sgate_config c = new();
          c.enable = 0;
          c.cycle = 8000;
          c.start = 256 + 4 * g;
          psfp.write_gate(g, c);
        end else begin
          psfp.write_gate(g, sgate_list(g, 1, change + 300 * g, 6000, 2000, 2000));
        end
      end
    end
    psfp.commit_gates(current_time, refused);
    if (refused) fail("stream gate commit ahead of the forward step refused");
    env.wait_ptp(real'(current_time) + 1000.0);
    expect_lead(0, "before a step after the lead");

    // the step jumps from before the change to 7 us after it
    begin
      longint step_at_guess = longint'(ptp_now()) + StepLead;
      longint offset = change + 7000 - step_at_guess;
      step(offset, at);
      landing = real'(at + offset);
      if (at >= change || at + offset <= change)
        fail($sformatf("the step from %0d to %0d does not jump over the change at %0d", at, at + offset, change));
    end
    stream_traffic(real'(at) - 4000.0, real'(at) - 200.0, per_stream / 3 + 1);
    wait_step_done();
    stream_traffic(landing + 100.0, landing + 12100.0, per_stream);
    stamped_in(landing + 100.0, landing + 12100.0, 0, frames, distinct);
    $display("forward step: %0d of %0d frames after the step stamped where the old list differs", distinct,
             frames);
    if (distinct == 0) fail("no frame after the forward step tells the new lists from the old");
    psfp.wait_gates();
    psfp.compare_counters("after the forward step");

    // The gates of slot 3 are enabled closed, with a list that starts long after the commit. A backward
    // step requested after the lead lands 12 us before CurrentTime.
    begin
      longint far;
      far = ((longint'(ptp_now()) + CommitLead + 200000) / 1000) * 1000;
      for (int g = 3; g < gates; g += GatesPerPort)
        psfp.write_gate(g, sgate_list(g, 2, far, 8000, 0, 4000, 0));
    end
    psfp.commit_gates(current_time, refused);
    if (refused) fail("stream gate commit ahead of the backward step refused");
    env.wait_ptp(real'(current_time) + 1000.0);
    expect_lead(0, "before a step after the lead");
    begin
      longint step_at_guess = longint'(ptp_now()) + StepLead;
      longint offset = current_time - 12000 - step_at_guess;
      step(offset, at);
      landing = real'(at + offset);
      if (!(landing < real'(current_time) && landing > real'(current_time - CommitLead)))
        fail($sformatf("the step lands at %.0f, outside the lead before %0d", landing, current_time));
    end
    stream_traffic(real'(at) - 4000.0, real'(at) - 200.0, per_stream / 3 + 1);
    wait_step_done();
    stream_traffic(landing + 100.0, real'(current_time) + 8000.0, per_stream);
    begin
      int closed_after;
      int ignored;
      stamped_in(landing + 100.0, real'(current_time) - 100.0, 3, frames, ignored);
      stamped_in(real'(current_time) + 100.0, real'(current_time) + 8000.0, 3, closed_after, ignored);
      $display("backward step: %0d frames of the enabled gates stamped before CurrentTime, %0d after it",
               frames, closed_after);
      if (frames == 0 || closed_after == 0) fail("no frame checks the gates on both sides of CurrentTime");
    end
    psfp.compare_counters("after the backward step");
  endtask

  // commits and steps

  // A commit and a step whose leads meet, at the reservation table and the gate list of port 3, with
  // traffic on the reserved pair and class 7 frames in port 3's windows, every slot and frame checked
  // against the model. A step requested in a commit's lead is refused and the commit goes ahead. A
  // commit while a step is pending is refused and the step applies. A step requested after a commit's
  // lead that jumps over the change time takes effect, and the new schedules are in force from the
  // step.
  task commit_step();
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint at;
    longint change;
    real check_start;
    env.teach(1);
    reserve_class_space(5, 96);
    reserve_class_space(7, 64);
    begin
      longint base = future_base(40000);
      cfgs[0] = resv_pattern(base, 600);
      cfgs[5] = gate_pattern(base, 3000, 1000, 400);
      commit(cfgs, refused, now);
      if (refused) fail("first commit refused");
      wait_change(cfgs);
    end
    competing_load(64, 1518);
    start_feeders();
    start_slot_checks();
    check_start = ptp_now();
    fork
      class7_per_window(1, 3, 1.0e15);
      scheduled_pair_traffic(0, 1, 5, 3, 120);
    join_none

    // a step requested in the lead of a commit
    cfgs.delete();
    begin
      longint base = future_base(CommitLead + 30000);
      cfgs[0] = resv_config(base, 4000);
      void'(add_window(cfgs[0], 300));
      void'(add_window(cfgs[0], 900, 8'h20, 0, 1));
      void'(add_window(cfgs[0], 2800));
      cfgs[5] = gate_pattern(base, 4000, 1500, 800);
    end
    commit(cfgs, refused, now);
    if (refused) fail("commit refused with no step pending");
    expect_lead(1, "after a commit");
    step_refused(1000, 0, "step in a commit's lead");
    env.wait_ptp(real'(now) - 2000.0);
    expect_lead(1, "2 us before the commit time");
    step_refused(-1000, 0, "step at the end of a commit's lead");
    env.wait_ptp(real'(now) + 200.0);
    expect_lead(0, "after the commit time");
    wait_change(cfgs);

    // a commit while a step is pending
    cfgs.delete();
    begin
      longint base = future_base(CommitLead + 80000);
      alk_list_config refused_cfgs[int];
      refused_cfgs[5] = gate_pattern(base, 3000, 500, 600);
      program_schedule(5, refused_cfgs[5]);
      step(-700, at);
      commit(refused_cfgs, refused, now, 0);
      if (!refused) begin
        fail("a commit while a step is pending was not refused");
        wait_change(refused_cfgs);
      end else expect_irq(ALK_IRQ_COMMIT_REFUSED, "COMMIT_REFUSED");
      wait_step_done();
      expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
      check_sched_time("after a step with a refused commit");
    end

    // a step after the lead that jumps over the change time
    begin
      longint base = future_base(CommitLead + 60000);
      cfgs[0] = resv_config(base, 3000);
      void'(add_window(cfgs[0], 1200));
      void'(add_window(cfgs[0], 600, 8'h20, 0, 1));
      void'(add_window(cfgs[0], 1200));
      cfgs[5] = gate_pattern(base, 3000, 2000, 500);
      commit(cfgs, refused, now);
      if (refused) fail("commit after the step refused");
      change = base;
      env.wait_ptp(real'(now) + 1000.0);
      expect_lead(0, "before a step after the lead");
      begin
        longint step_at_guess = longint'(ptp_now()) + StepLead;
        longint offset = change + 3000 * 4 + 2200 - step_at_guess;
        step(offset, at);
        if (at >= change || at + offset <= change)
          fail($sformatf("the step from %0d to %0d does not jump over the change at %0d", at, at + offset, change));
      end
      wait_step_done();
      expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
      wait_change(cfgs);
      check_sched_time("after a step over a change");
    end
    env.wait_ptp(ptp_now() + 30000.0);
    class7_stop = 1;
    env.core_cycles(4000);
    stop_feeders();
    env.drain();
    finish_slot_checks();
    finish_gate_checks(check_start);
    begin
      int lost;
      check_starts(lost);
      $display("commit and step: %0d class 7 windows on port 3, worst start error %.2f ns, %0d late, %0d lost",
               sched_open.size(), worst_start, sched_late, lost);
      if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost across commits and steps");
    end
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask
endclass
