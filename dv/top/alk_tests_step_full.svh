// Slot checks limited to spans of real time, with a record of every slot checked in them.
class alk_step_slot_log extends alk_resv_checker;
  realtime span_from[$];
  realtime span_to[$];

  realtime slot_time[$];
  longint slot_cycle[$];
  int slot_entry[$];
  int slot_checked[$];
  int slot_errors[$];

  function new(alk_env env, alk_sched_model model);
    super.new(env, model);
  endfunction

  function void watch(realtime from, realtime to);
    span_from.push_back(from);
    span_to.push_back(to);
  endfunction

  virtual function void on_slot(realtime t, bit [15:0] valid, bit [63:0] sel);
    int served_before = served;
    int missed_before = missed;
    int errors_before = errors;
    bit watched = 0;
    alk_list_piece w;
    foreach (span_from[i]) if (t >= span_from[i] && t <= span_to[i]) watched = 1;
    if (!watched) return;
    super.on_slot(t, valid, sel);
    w = model.window_at(env.ptp.at(t));
    slot_time.push_back(t);
    slot_cycle.push_back(w.cycle_start);
    slot_entry.push_back(w.entry);
    slot_checked.push_back(served - served_before + missed - missed_before);
    slot_errors.push_back(errors - errors_before);
  endfunction
endclass

// Steps that land at the ends of a full reservation table and of full gate lists.
class alk_step_full_tests extends alk_sched_tests;
  localparam int Windows = 1024;
  localparam int Entries = 256;
  localparam longint MinWindow = 32;
  localparam longint MinInterval = 128;

  // the run of minimum windows or intervals before the last one
  localparam int WindowRun = 960;
  localparam int EntryRun = 192;

  // gate list regions: scheduled classes 4 to 7 rotate through entries 1 to 63 and the run, and the
  // best-effort classes 0 to 3 alone are open from entry 64 to the run
  localparam int BestEffortFrom = 64;
  localparam longint EndEntry = 512;
  localparam longint GateEntry = 160;
  localparam int PortShift = 16;

  alk_step_slot_log slot_log;
  longint resv_cycle;
  longint resv_change;

  // frames of classes 4 to 7 that wait across a step, and their ports
  alk_frame waiting[$];
  int waiting_port[$];

  // best-effort senders of the gate list tests
  bit best_effort_on;
  int best_effort_running;

  // table shadow words as last written, so that a full list loads with few writes
  bit [31:0] shadow[4];
  bit shadow_valid;

  function new(alk_env env);
    super.new(env);
    slot_log = new(env, model);
    resv_check = slot_log;
  endfunction

  static function bit known(string name);
    case (name)
      "step_full_resv_forward", "step_full_resv_back", "step_full_gates_forward", "step_full_gates_back":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    case (name)
      "step_full_resv_forward": step_full_resv(0);
      "step_full_resv_back": step_full_resv(1);
      "step_full_gates_forward": step_full_gates(0);
      "step_full_gates_back": step_full_gates(1);
      default: fail($sformatf("unknown full step test %s", name));
    endcase
    env.slot_obs = null;
    env.errors += errors;
  endtask

  // table loading

  task table_write(int table_id, int index, bit [127:0] data, output int code);
    bit [31:0] status;
    bit done = 0;
    for (int w = 0; w < 4; w++)
      if (!shadow_valid || shadow[w] != data[32*w+:32]) begin
        env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
        shadow[w] = data[32*w+:32];
      end
    shadow_valid = 1;
    env.axil.write_ok(ALK_REG_TBL_INDEX, index);
    env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpWrite), 4'(table_id)});
    for (int i = 0; i < 200 && !done; i++) begin
      env.axil.read_ok(ALK_REG_TBL_STATUS, status);
      done = !status[ALK_TBL_STATUS_BUSY] && status[ALK_TBL_STATUS_DONE];
    end
    if (!done) fail($sformatf("table %0d write of entry %0d did not complete", table_id, index));
    code = status[3:2];
  endtask

  // Every entry of schedule s and its admin words. Bus stalls are left out to keep the load short.
  task load_schedule(int s, alk_list_config c);
    int saved = env.axil.stall_max;
    env.axil.stall_max = 0;
    shadow_valid = 0;
    foreach (c.entries[i]) begin
      alk_list_entry e = c.entries[i];
      bit [127:0] data = 0;
      int code;
      if (s == 0) begin
        data[31:0] = e.interval[31:0];
        data[39:32] = e.classes;
        for (int o = 0; o < 16; o++) if (e.pair[o] >= 0) data[40+5*o+:5] = {1'b1, 4'(e.pair[o])};
        table_write(TableResv, i, data, code);
      end else begin
        data[7:0] = e.states;
        data[9:8] = e.op[1:0];
        data[63:32] = e.interval[31:0];
        table_write(TableGcl, (s - 2) * 256 + i, data, code);
      end
      if (code != 0) fail($sformatf("schedule %0d entry %0d refused (code %0d)", s, i, code));
    end
    env.axil.stall_max = saved;
    write64(block_reg(s, ALK_REG_SCH_ADMIN_BASE_LO), c.base);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CYCLE), c.cycle[31:0]);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CYCLE_EXT), c.ext[31:0]);
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_LEN), c.entries.size());
    env.axil.write_ok(block_reg(s, ALK_REG_SCH_ADMIN_CTRL), {23'd0, c.enable, c.admin_states});
  endtask

  // steps

  // A step requested so that it applies near schedule time at, with the offset that takes at to
  // landing. The request goes out without bus stalls, so it applies within a few ns of the aim.
  task aimed_step(longint at, longint landing, output longint step_at, output realtime step_real);
    bit [31:0] status;
    real span_start;
    real span_end;
    int saved = env.axil.stall_max;
    longint offset = landing - at;
    write64(ALK_REG_STEP_OFFSET_LO, offset);
    env.wait_ptp(real'(at - StepLead) - 4.0);
    env.axil.stall_max = 0;
    span_start = ptp_now();
    env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
    span_end = ptp_now();
    env.axil.stall_max = saved;
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[8] || !status[0]) fail($sformatf("step of %0d ns not taken, STEP_STATUS %08h", offset, status));
    read64(ALK_REG_STEP_TIME_LO, step_at);
    if (step_at - StepLead < longint'($floor(span_start)) - 1 || step_at - StepLead > longint'($ceil(span_end)) + 1)
      fail($sformatf("step time %0d, the write was between %.1f and %.1f plus the lead", step_at, span_start,
                     span_end));
    step_real = env.ptp.step($realtime, real'(step_at), real'(offset));
    step_marks.push_back(real'(step_at));
    step_marks.push_back(real'(step_at + offset));
    step_epoch = (step_epoch + 1) % 16;
    $display("step of %0d ns at schedule time %0d (aimed at %0d), lands at %0d, epoch %0d", offset, step_at, at,
             step_at + offset, step_epoch);
  endtask

  task finish_step(string what);
    wait_step_done();
    expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
    check_sched_time(what);
  endtask

  function longint cycle_start(longint change, longint cycle, longint t);
    return change + ((t - change) / cycle) * cycle;
  endfunction

  // reservation table

  // The inputs that window w gives outputs 1 and 0: input 0 or 2 for output 1, input 1 or 3 for output 0.
  // Windows 1,022 and 0 give inputs 0 and 1, windows 1,023 and 1 inputs 2 and 3, so a slot that takes a
  // neighbour of a landing window connects other inputs.
  function alk_list_config full_table(longint base);
    alk_list_config c = resv_config(base, 0);
    for (int w = 0; w < Windows; w++) begin
      longint duration;
      bit [1:0] upper;
      alk_list_entry e;
      if (w == 0 || w == Windows - 1) duration = 96;
      else if (w >= WindowRun) duration = MinWindow;
      else duration = $urandom_range(48, 32);
      case (w)
        0, Windows - 2: upper = 2'b00;
        1, Windows - 1: upper = 2'b11;
        default: upper = 2'($urandom);
      endcase
      e = add_window(c, duration, 8'h20, upper[1] ? 2 : 0, 1);
      e.pair[0] = upper[0] ? 3 : 1;
    end
    c.cycle = c.list_sum();
    return c;
  endfunction

  // Class 5 frames of 1518 B from inputs 0 and 2 to output 1 and from inputs 1 and 3 to output 0, ending at
  // schedule time t. From about 130 ns before t each of the two outputs holds cells of both of its inputs
  // for some 40 slots, and the slots of that span are watched.
  task pair_burst(real t);
    int sources[4] = '{0, 2, 1, 3};
    int outputs[4] = '{1, 1, 0, 0};
    env.wait_ptp(t - 3000.0);
    slot_log.watch($realtime + 1500.0, $realtime + 4500.0);
    for (int k = 0; k < 4; k++) begin
      automatic int source = sources[k];
      automatic alk_frame f = frame_to(source, outputs[k], 1518, 5);
      resv_check.track(f, outputs[k], 5);
      fork
        send_ending_at(source, f, t);
      join_none
    end
  endtask

  // A window at or after t that gives output 1 another input than the landing window does, long enough
  // to aim a step into.
  function longint resv_aim(longint t, int landing_input);
    alk_list_piece p = model.resv.piece_at(t);
    while (p.pair[1] == landing_input || p.finish - p.start < 40 || p.start < t) p = model.resv.piece_at(p.finish);
    return p.start + (p.finish - p.start) / 2;
  endfunction

  // Slots of one step: the first slot after it must check both reserved outputs, and the landing window
  // and the next ones must each have a checked slot. Each checked slot passed or failed in the checker.
  function void check_step_slots(realtime step_real, longint landing, string what, int windows);
    alk_step_slot_log slots = slot_log;
    int first = -1;
    longint last_cycle = -1;
    int last_entry = -1;
    int window_checks[$];
    int window_entries[$];
    int landing_entry = model.window_at(real'(landing)).entry;
    foreach (slots.slot_time[i]) begin
      if (slots.slot_time[i] < step_real + 3.0) continue;
      if (first < 0) first = i;
      if (slots.slot_cycle[i] != last_cycle || slots.slot_entry[i] != last_entry) begin
        if (window_checks.size() == windows) break;
        window_checks.push_back(0);
        window_entries.push_back(slots.slot_entry[i]);
        last_cycle = slots.slot_cycle[i];
        last_entry = slots.slot_entry[i];
      end
      window_checks[window_checks.size()-1] += slots.slot_checked[i];
    end
    if (first < 0) begin
      fail($sformatf("%s: no slot watched after the step", what));
      return;
    end
    $display("%s: first slot %.1f ns after the step in window %0d, %0d outputs checked, %0d slot errors", what,
             slots.slot_time[first] - step_real, slots.slot_entry[first], slots.slot_checked[first],
             slots.slot_errors[first]);
    if (landing_entry != window_entries[0])
      fail($sformatf("%s: first slot after the step is not in the landing window %0d", what, landing_entry));
    if (slots.slot_checked[first] != 2)
      fail($sformatf("%s: first slot after the step checked %0d outputs, not both", what, slots.slot_checked[first]));
    foreach (window_checks[k]) begin
      $display("%s: window %0d after the step, %0d outputs checked", what, window_entries[k], window_checks[k]);
      if (window_checks[k] == 0) fail($sformatf("%s: no slot of window %0d checked", what, window_entries[k]));
    end
    if (window_checks.size() < windows)
      fail($sformatf("%s: only %0d windows watched after the step", what, window_checks.size()));
  endfunction

  function int slot_errors_total();
    int n = 0;
    foreach (slot_log.slot_errors[i]) n += slot_log.slot_errors[i];
    return n;
  endfunction

  // Rule used (Schedules, time step): a step applies at the master time of the write plus 32,768 ns, and
  // every slot whose schedule time is at or after step_at takes the window of its time in the new epoch.
  // A full table of 1,024 windows, 32 to 48 ns, then 63 windows of 32 ns and a last window of 96 ns, runs
  // with a cycle of about 40.6 us. Each step is aimed at a window that gives output 1 another input than
  // its landing window does. The first step lands about 30 ns into window 1,023 and the second about
  // 30 ns into window 0. Forward, they are about +1.2 ms and +80 us. Backward, the first lands in the last
  // window of the cycle two before that of its instant and the second in the first window of the cycle
  // before it, both after the change. A burst on the reserved pairs ends 230 ns before each step and
  // another 2 us after its landing, and every slot around them is checked against the window the model
  // gives at its time.
  task step_full_resv(bit backward);
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint at;
    longint landing;
    longint step_at;
    realtime step_real;
    string names[2] = '{"landing in window 1023", "landing in window 0"};
    env.teach(1);
    reserve_class_space(5, 96);
    cfgs[0] = full_table(future_base(CommitLead + 2000));
    resv_cycle = cfgs[0].cycle;
    load_schedule(0, cfgs[0]);
    cfgs[0].base = future_base(CommitLead + 2000);
    write64(block_reg(0, ALK_REG_SCH_ADMIN_BASE_LO), cfgs[0].base);
    commit(cfgs, refused, now, 0);
    if (refused) fail("full reservation table commit refused");
    resv_change = model.resv.configs[model.resv.configs.size()-1].change_time;
    $display("full table: %0d windows, cycle %0d ns, change at %0d", Windows, resv_cycle, resv_change);
    wait_change(cfgs);
    env.slot_obs = slot_log;

    for (int k = 0; k < 2; k++) begin
      longint earliest = longint'(ptp_now()) + StepLead + 3000;
      longint target_start;
      int landing_input = (k == 0) ? 2 : 0;
      if (backward && earliest < resv_change + 2 * resv_cycle + 1000) earliest = resv_change + 2 * resv_cycle + 1000;
      at = resv_aim(earliest, landing_input);
      if (!backward) begin
        longint jump = (k == 0) ? 1200000 : 50000;
        target_start = cycle_start(resv_change, resv_cycle, at + jump) + resv_cycle;
      end else begin
        target_start = cycle_start(resv_change, resv_cycle, at) - resv_cycle;
        if (k == 0) target_start -= resv_cycle;
      end
      landing = (k == 0) ? target_start + resv_cycle - 96 + 30 : target_start + 30;
      if (landing < resv_change) fail("a landing before the change, the test needs a new timing");
      fork
        pair_burst(real'(at) - 230.0);
      join_none
      aimed_step(at, landing, step_at, step_real);
      begin
        alk_list_piece old_window = model.window_at(real'(step_at) - 1.0);
        alk_list_piece new_window = model.window_at(real'(step_at + landing - at));
        $display("%s: step from window %0d (inputs %0d, %0d) to window %0d (inputs %0d, %0d), %0d ns into it",
                 names[k], old_window.entry, old_window.pair[1], old_window.pair[0], new_window.entry,
                 new_window.pair[1], new_window.pair[0], step_at + landing - at - new_window.start);
        if (new_window.entry != ((k == 0) ? Windows - 1 : 0))
          fail($sformatf("%s: the step lands in window %0d", names[k], new_window.entry));
        if (old_window.pair[1] == new_window.pair[1])
          $display("%s: the windows on both sides share their inputs", names[k]);
        landing = step_at + landing - at;
      end

      // after a step back the old time passes the landing too, so the next burst is timed from the step
      finish_step(names[k]);
      fork
        pair_burst(real'(landing) + 2000.0);
      join_none
      env.wait_ptp(real'(landing) + 6000.0);
      check_step_slots(step_real, landing, names[k], 8);
    end
    env.drain();
    finish_slot_checks();
    resv_check.report();
    $display("full table: %0d slots watched, %0d with errors", slot_log.slot_time.size(), slot_errors_total());
    if (resv_check.served == 0) fail("no reserved slot was served with cells waiting");
  endtask

  // gate control lists

  // Entry 0 opens class 7 and entry 255 class 6 for 512 ns. Entries 1 to 63 (160 ns) and the run of 128 ns
  // entries from 192 open classes 6, 5, 4 and 7 in turn, one class each, and entries 64 to 191 (160 ns) open
  // classes 0 to 3. A 64 to 100 B frame fits one to an entry. Port p starts 16 p ns later.
  function alk_list_config full_gates(longint base, int port);
    alk_list_config c = new();
    c.base = base + PortShift * port;
    c.admin_states = 8'hFF;
    for (int k = 0; k < Entries; k++) begin
      if (k == 0) void'(c.add(EndEntry, 8'h80));
      else if (k == Entries - 1) void'(c.add(EndEntry, 8'h40));
      else if (k < BestEffortFrom) void'(c.add(GateEntry, 8'h80 >> (k % 4)));
      else if (k < EntryRun) void'(c.add(GateEntry, 8'h0F));
      else void'(c.add(MinInterval, 8'h80 >> (k % 4)));
    end
    c.cycle = c.list_sum();
    return c;
  endfunction

  function longint region_start();
    return EndEntry + (BestEffortFrom - 1) * GateEntry;
  endfunction

  function longint region_end();
    return region_start() + (EntryRun - BestEffortFrom) * GateEntry;
  endfunction

  // A time at or after t at least 12 us into the best-effort region of a cycle, where classes 4 to 7 have
  // been closed long enough for their frames to arrive and wait, and at least 1 us before its end.
  function longint gate_aim(longint change, longint cycle, longint t);
    longint start = cycle_start(change, cycle, t);
    longint offset = t - start;
    if (offset < region_start() + 12000) return start + region_start() + 12000;
    if (offset > region_end() - 1000) return start + cycle + region_start() + 12000;
    return t;
  endfunction

  // One frame of each class 4 to 7 for every port, queued at the head of its input 10 us before the step,
  // each from another input. An input sends them right after the best-effort frame on its line.
  task waiting_frames(real step_at);
    env.wait_ptp(step_at - 10000.0);
    for (int p = 0; p < num_ports; p++)
      for (int c = 4; c < 8; c++) begin
        int src = (p + 1 + c % 3) % num_ports;
        alk_frame f = frame_to(src, p, $urandom_range(100, 64), c);
        waiting.push_back(f);
        waiting_port.push_back(p);
        env.rx[src].pending.push_front(f);
      end
  endtask

  // Best-effort frames of classes 0 to 3 and 64 to 1518 B from input p to the other ports, one every 1.5 to
  // 4.5 us, about 2 Gb/s. The gaps are kept here and not in the receive model, so that the frames of
  // classes 4 to 7 queued at the input go out back to back.
  task best_effort(int p);
    best_effort_running++;
    while (best_effort_on) begin
      if (env.rx[p].pending.size() == 0) begin
        alk_frame f = frame_to(p, other_port(p), $urandom_range(1518, 64), $urandom_range(3, 0));
        env.model.whole_drop_allowed[f.id] = 1;
        env.rx[p].send(f);
      end
      env.core_cycles($urandom_range(2400, 800));
    end
    best_effort_running--;
  endtask

  // Rule used (Schedules, gate control list and time step): from the first MAC cycle after the step the
  // gate states are those of the list in the new epoch, and a frame waiting for its gate starts within
  // 6.4 ns of the opening. A frame whose gate is open at the landing must start after the step and still
  // fit before that entry closes (R + 6.4 D + 11 < C).
  function void check_waiting(real landing, realtime step_real, string what, ref real worst);
    foreach (waiting[i]) begin
      alk_frame f = waiting[i];
      int p = waiting_port[i];
      int cls = env.model.frame_class(f);
      alk_capture seen = null;
      longint open_at;
      longint close_at;
      longint probe = longint'($ceil(landing));
      foreach (env.tx[p].frames[k]) if (alk_frame::tag_of(env.tx[p].frames[k].data) == f.id) seen = env.tx[p].frames[k];
      if (seen == null) begin
        fail($sformatf("%s: class %0d frame %0d for port %0d never left", what, cls, f.id, p));
        continue;
      end
      if (seen.first_time < step_real) begin
        fail($sformatf("%s: class %0d frame %0d left port %0d before the step", what, cls, f.id, p));
        continue;
      end
      model.gcl[p].open_interval(cls, probe, open_at, close_at);
      if (open_at == probe) begin
        // decided two cycles before the beat is offered, which the MAC may take two cycles later
        real latest = real'(close_at) - 6.4 * alk_sched_model::frame_cycles(f.len()) - 11.0 + 25.6 + 1.0;
        $display("%s: port %0d class %0d open at the landing, frame starts %.1f ns after it", what, p, cls,
                 seen.first_ptp - landing);
        if (seen.first_ptp < landing || seen.first_ptp > latest) begin
          fail($sformatf("%s: port %0d class %0d frame %0d starts at %.1f, open from the landing %.1f to %0d", what,
                         p, cls, f.id, seen.first_ptp, landing, close_at));
          $display("  received %.1f ns before the step", step_real - f.end_time);
          line_near(p, landing - 1000.0, seen.first_ptp);
        end
      end else begin
        real error = seen.first_ptp - real'(open_at);
        if ((error < 0 ? -error : error) > (worst < 0 ? -worst : worst)) worst = error;
        if (error > 6.4 || error < -6.4) begin
          fail($sformatf("%s: port %0d class %0d frame %0d starts at %.2f, %.2f ns from its opening at %0d", what, p,
                         cls, f.id, seen.first_ptp, error, open_at));
          $display("  received %.1f ns before the step", step_real - f.end_time);
          line_near(p, real'(open_at) - 1000.0, seen.first_ptp);
        end
      end
    end
  endfunction

  // frames on the line of port p from one time to another, for the report of a late start
  function void line_near(int p, real from, real to);
    foreach (env.tx[p].frames[i]) begin
      alk_capture c = env.tx[p].frames[i];
      if (c.last_ptp < from || c.first_ptp > to) continue;
      $display("  port %0d: frame %0d of class %0d, %0d B on channel %0d, offered at %.1f, on the line %.1f to %.1f", p,
               alk_frame::tag_of(c.data), pcp_of(c.data), c.data.size(), c.channel, c.offered_ptp, c.first_ptp,
               c.last_ptp);
    end
  endfunction

  // A frame still on the line at the step must find its class open at the landing up to its end, because
  // the gate states of the new epoch hold from the first MAC cycle after the step.
  function void check_crossing(realtime step_real, real landing, string what, output int crossing);
    crossing = 0;
    for (int p = 0; p < num_ports; p++)
      foreach (env.tx[p].frames[i]) begin
        alk_capture c = env.tx[p].frames[i];
        realtime last_time = c.first_time + ((c.data.size() + 7) / 8) * env.mac_period[p];
        int cls;
        longint probe = longint'($ceil(landing));
        bit [7:0] states;
        if (c.first_time >= step_real || last_time <= step_real) continue;
        crossing++;
        cls = pcp_of(c.data);
        states = model.gcl[p].states_at(probe);
        if (!states[cls] || real'(model.gcl[p].close_after(cls, probe)) < c.last_ptp)
          fail($sformatf("%s: port %0d class %0d frame of %0d B on the line across the step, closed at the landing",
                         what, p, cls, c.data.size()));
      end
  endfunction

  // Full lists of 256 entries on every port, with a cycle of 39,648 ns. Best-effort frames of classes 0 to 3
  // load every port. Each step applies 12 us or more into the best-effort region, and one frame of each class
  // 4 to 7 per port waits across it. The first step lands 150 ns into entry 255 (less 16 ns per port),
  // where only class 6 is open, so the class 7, 5 and 4 frames wait for entries 0, 2 and 3 of the next cycle.
  // The second lands 100 ns into entry 0, where only class 7 is open, and the class 6, 5 and 4 frames wait
  // for entries 1 to 3. Forward the steps are about +1.2 ms and +57 us, backward about -23 us and -62 us,
  // both landing after the change. Every frame start is checked against the model's gates.
  task step_full_gates(bit backward);
    alk_list_config cfgs[int];
    alk_tsel_options opt = new();
    bit refused;
    longint now;
    longint change;
    longint cycle;
    real check_start;
    real worst = 0.0;
    string names[2] = '{"landing in entry 255", "landing in entry 0"};
    env.teach(1);
    for (int c = 4; c < 8; c++) reserve_class_space(c, 40);
    for (int p = 0; p < num_ports; p++) begin
      write_tsel(p, opt);
      cfgs[2+p] = full_gates(0, p);
      load_schedule(2 + p, cfgs[2+p]);
    end
    begin
      longint base = future_base(CommitLead + 2000);
      for (int p = 0; p < num_ports; p++) begin
        cfgs[2+p].base = base + PortShift * p;
        write64(block_reg(2 + p, ALK_REG_SCH_ADMIN_BASE_LO), cfgs[2+p].base);
      end
    end
    commit(cfgs, refused, now, 0);
    if (refused) fail("full gate list commit refused");
    change = model.gcl[0].configs[model.gcl[0].configs.size()-1].change_time;
    cycle = cfgs[2].cycle;
    $display("full gate lists: %0d entries, cycle %0d ns, change at %0d", Entries, cycle, change);
    wait_change(cfgs);

    best_effort_on = 1;
    for (int p = 0; p < num_ports; p++) begin
      automatic int q = p;
      fork
        best_effort(q);
      join_none
    end
    check_start = real'(change);

    for (int k = 0; k < 2; k++) begin
      longint earliest = longint'(ptp_now()) + StepLead + 5000;
      longint at;
      longint target_start;
      longint landing;
      longint step_at;
      realtime step_real;
      int crossing;
      if (backward && earliest < change + cycle + 1000) earliest = change + cycle + 1000;
      at = gate_aim(change, cycle, earliest);
      if (!backward) begin
        longint jump = (k == 0) ? 1200000 : 50000;
        target_start = cycle_start(change, cycle, at + jump) + cycle;
      end else begin
        target_start = cycle_start(change, cycle, at) - cycle;
      end
      landing = (k == 0) ? target_start + cycle - EndEntry + 150 : target_start + 100;
      if (landing < change) fail("a landing before the change, the test needs a new timing");
      waiting.delete();
      waiting_port.delete();
      fork
        waiting_frames(real'(at));
      join_none
      aimed_step(at, landing, step_at, step_real);
      landing = step_at + landing - at;
      for (int p = 0; p < num_ports; p++) begin
        alk_list_piece x = model.gcl[p].piece_at(landing);
        if (x.entry != ((k == 0) ? Entries - 1 : 0))
          fail($sformatf("%s: port %0d lands in entry %0d", names[k], p, x.entry));
      end
      finish_step(names[k]);
      env.wait_ptp(real'(landing) + 3000.0);
      check_waiting(real'(landing), step_real, names[k], worst);
      check_crossing(step_real, real'(landing), names[k], crossing);
      $display("%s: %0d frames waited across the step, %0d frames on the line across it", names[k],
               waiting.size(), crossing);
      for (int p = 0; p < num_ports; p++) begin
        bit [31:0] status;
        env.axil.read_ok(ALK_REG_TSEL_BASE + ALK_REG_TSEL_STRIDE * p + ALK_REG_TSEL_STATUS, status);
        $display("%s: port %0d, %0d channel flushes so far", names[k], p, status[23:16]);
      end
    end
    best_effort_on = 0;
    wait (best_effort_running == 0);
    env.drain();
    finish_gate_checks(check_start);
    $display("full gate lists: worst start error at an opening after a step %.2f ns", worst);
  endtask
endclass
