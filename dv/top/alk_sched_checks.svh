// frames of one input-output pair whose cells the reservation must carry
class alk_pair_supply;
  int input_port;
  int output_port;
  alk_frame frames[$];
  int classes[$];
  int crossed;
  int served;

  // the first frame not wholly crossed, and the cells of the frames before it
  int head;
  int head_cells;
endclass

// Checks every slot at the crossbar against the reservation windows of the model. A slot takes the
// window in force at the schedule time of its first beat. In every slot of a window, a reserved pair
// whose input certainly holds a cell of the window's classes must be connected.
class alk_resv_checker extends alk_slot_observer;
  alk_env env;
  alk_sched_model model;
  int num_ports;

  alk_pair_supply supply[int];

  // Bound from the last beat of a frame at the MAC to its cells being eligible for the slot that is
  // decided next. The receive path, lookup, verdict and enqueue take about 70 ns when idle, and the
  // bound leaves room for the queues of the shared lookup units under load.
  real elig_max = 200.0;

  realtime check_from;
  realtime check_to;
  int slots;
  int window_slots;
  int served;
  int lent;
  int idle_reserved;
  int missed;
  int errors;
  int max_report = 20;

  // the last window of each output, to find a slot before a window served for another input
  real last_window_start[16];
  int last_conn[16];
  int before_window_other;

  // time from a tracked frame's last beat at the MAC to its first cell at the crossbar
  real first_cell_min = 1.0e9;
  real first_cell_max = -1.0e9;

  function new(alk_env env, alk_sched_model model);
    this.env = env;
    this.model = model;
    num_ports = env.num_ports;
    foreach (last_conn[o]) last_conn[o] = -1;
    foreach (last_window_start[o]) last_window_start[o] = -1.0;
  endfunction

  function void track(alk_frame f, int output_port, int cls);
    int key = f.src * 16 + output_port;
    if (!supply.exists(key)) begin
      supply[key] = new();
      supply[key].input_port = f.src;
      supply[key].output_port = output_port;
    end
    supply[key].frames.push_back(f);
    supply[key].classes.push_back(cls);
  endfunction

  // cells of the pair that are certainly eligible for a slot whose first beat is at t
  function int cells_certain(alk_pair_supply s, bit [7:0] classes, realtime t);
    int cells = s.head_cells;
    for (int i = s.head; i < s.frames.size(); i++) begin
      alk_frame f = s.frames[i];
      if (!f.sent || f.end_time + elig_max > t) break;
      if (!f.aborted && classes[s.classes[i]]) cells += (f.len() + 63) / 64;
    end
    return cells - s.crossed;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_report) $error("%s", text);
  endfunction

  virtual function void on_slot(realtime t, bit [15:0] valid, bit [63:0] sel);
    alk_list_piece wins[$];
    real now;
    if (t < check_from || (check_to > 0 && t > check_to)) return;
    slots++;
    now = env.ptp.at(t);
    model.slot_windows(env.ptp.at(t - 2.0), now, env.ptp.at(t + 2.0), wins);
    for (int o = 0; o < num_ports; o++) begin
      int conn = valid[o] ? int'(sel[4*o+:4]) : -1;
      int r = wins[0].pair[o];
      bit [7:0] classes = wins[0].classes;
      bit same = 1;
      foreach (wins[k]) if (wins[k].pair[o] != r || wins[k].classes != classes) same = 0;

      if (r >= 0 && same) begin
        window_slots++;
        if (last_window_start[o] != real'(wins[0].start)) begin
          if (last_conn[o] >= 0 && last_conn[o] != r) before_window_other++;
          last_window_start[o] = wins[0].start;
        end
        if (supply.exists(r * 16 + o) && cells_certain(supply[r*16+o], classes, t) > 0) begin
          if (conn != r) begin
            missed++;
            fail($sformatf("slot at %.1f ns (schedule time %.1f): output %0d takes %0d, window %s, input %0d",
                           t, now, o, conn, wins[0].describe(), r));
            if (errors <= max_report)
              $display("  %0d cells of input %0d were waiting", cells_certain(supply[r*16+o], classes, t), r);
          end else begin
            served++;
            supply[r*16+o].served++;
          end
        end else if (conn != r) begin
          if (conn >= 0) lent++;
          else idle_reserved++;
        end
      end
      if (conn >= 0 && supply.exists(conn * 16 + o)) begin
        alk_pair_supply x = supply[conn*16+o];
        if (x.head < x.frames.size()) begin
          alk_frame f = x.frames[x.head];
          int cells = (f.len() + 63) / 64;
          if (x.crossed == x.head_cells && f.sent) begin
            real latency = t - f.end_time;
            if (latency < first_cell_min) first_cell_min = latency;
            if (latency > first_cell_max) first_cell_max = latency;
          end
          if (x.crossed + 1 == x.head_cells + cells) begin
            x.head++;
            x.head_cells += cells;
          end
        end
        x.crossed++;
      end
      last_conn[o] = conn;
    end
  endfunction

  function void report();
    $display("crossbar: %0d slots checked, %0d reserved output slots, %0d served with cells waiting", slots,
             window_slots, served);
    $display("crossbar: %0d reserved output slots lent, %0d idle, %0d missed", lent, idle_reserved, missed);
    $display("crossbar: %0d windows followed a slot given to another input", before_window_other);
    if (first_cell_max >= 0)
      $display("crossbar: first cells of tracked frames crossed %.1f to %.1f ns after their last beat",
               first_cell_min, first_cell_max);
  endfunction
endclass

// Checks every frame that leaves a port with a gate list: its class's gate is open in the MAC cycle in
// which it starts, and it ends before the gate closes. A preemptable frame with preemption on is judged
// by the end its own beats would have from its start, because an express frame may preempt it and push
// its tail past the close. Where the port may start preemptable frames over a close that holds the
// MAC, every fragment must end by the close instead.
class alk_gate_checker;
  alk_env env;
  alk_sched_model model;
  alk_frame frames[int unsigned];
  bit preempt_on[16];
  bit guard_skip[16];
  int hold_advance[16];
  int release_advance[16];

  // the close takes effect at the MAC cycle nearest its time
  real close_tolerance = 4.2;

  // frames that a control frame may delay past their close, and by how much, by frame id
  real close_extra[int unsigned];

  int checked;
  int closed_starts;
  int overruns;
  int behind_express;
  int errors;
  int max_report = 20;

  function new(alk_env env, alk_sched_model model);
    this.env = env;
    this.model = model;
  endfunction

  function void collect();
    foreach (env.rx[p]) foreach (env.rx[p].record[i]) frames[env.rx[p].record[i].id] = env.rx[p].record[i];
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_report) $error("%s", text);
  endfunction

  function void check_port(int p, real from_ptp, real to_ptp);
    alk_list_timeline g = model.gcl[p];
    if (g.configs.size() == 0) return;
    foreach (env.tx[p].frames[i]) begin
      alk_capture c = env.tx[p].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      alk_frame f;
      int cls;
      if (!frames.exists(id) || c.first_ptp < from_ptp || c.first_ptp > to_ptp) continue;
      f = frames[id];
      cls = env.model.frame_class(f);
      checked++;
      if (model.gate_in_cycle(p, cls, c.first_ptp) == 0) begin
        closed_starts++;
        fail($sformatf("port %0d: class %0d %s starts at schedule time %.1f with its gate closed (%s)", p,
                       cls, f.describe(), c.first_ptp,
                       g.piece_at(longint'($floor(c.first_ptp + model.launch_lead))).describe()));
        continue;
      end
      if (c.channel == 1 && preempt_on[p] && !guard_skip[p]) begin
        real probe = c.first_ptp + model.launch_lead + model.replica_error;
        bit after_express = 0;
        longint close_at = g.close_after(cls, longint'($floor(probe)));
        real finish = c.first_ptp + ((c.data.size() + 7) / 8) * env.mac_period[p];

        // a preemptable frame launched behind an express frame that was not yet launched waits for it,
        // a limit of the launcher, so its start is not judged by the duration rule
        foreach (env.tx[p].frames[j])
          if (env.tx[p].frames[j].channel == 0 && env.tx[p].frames[j].last_ptp <= c.first_ptp + 1.0 &&
              env.tx[p].frames[j].last_ptp >= c.first_ptp - 26.0)
            after_express = 1;
        if (after_express) begin
          behind_express++;
          continue;
        end
        if (finish > close_at + close_tolerance) begin
          overruns++;
          fail($sformatf("port %0d: class %0d %s starts at %.1f and cannot end before the close at %0d", p,
                         cls, f.describe(), c.first_ptp, close_at));
        end
        continue;
      end
      for (int k = 0; k < c.frag_start.size() && k < c.frag_end.size(); k++) begin
        real probe = c.frag_start[k] + model.launch_lead + model.replica_error;
        longint close_at = g.close_after(cls, longint'($floor(probe)));
        bit whole = !(c.channel == 1 && preempt_on[p]);
        real finish = whole ? c.last_ptp : c.frag_end[k];
        if (k > 0 && model.gate_in_cycle(p, cls, c.frag_start[k]) == 0) begin
          closed_starts++;
          fail($sformatf("port %0d: class %0d %s resumes fragment %0d at %.1f with its gate closed", p, cls,
                         f.describe(), k, c.frag_start[k]));
        end
        if (finish > close_at + close_tolerance + (close_extra.exists(id) ? close_extra[id] : 0.0)) begin
          overruns++;
          fail($sformatf("port %0d: class %0d %s %s at %.1f, %.1f ns past the close at %0d", p, cls,
                         f.describe(), whole ? "ends" : $sformatf("fragment %0d ends", k), finish,
                         finish - close_at, close_at));
        end
        if (whole) break;
      end
    end
  endfunction

  // tx_hold at the MAC against the hold and release operations of the list. With an advance A of 7 ns
  // or more the change shows in the cycle after the first cycle whose replica time R has R + 9 + A at
  // or past the operation's time T, so from T - A - 2.6 to T - A + 3.8 ns, and with less in the cycle
  // after the event is applied (R + 16 >= T), from T - 9.6 to T - 3.2 ns, each 1 ns wider for the
  // replica.
  int hold_checked;

  function void check_hold(int p, real from_ptp, real to_ptp);
    alk_list_timeline g = model.gcl[p];
    alk_list_piece x;
    real want_low[$];
    real want_high[$];
    bit want_value[$];
    real seen_time[$];
    bit seen_value[$];
    bit held = 0;
    if (g.configs.size() == 0) return;
    x = g.piece_at(longint'($floor(from_ptp)) - 5000);

    // operations up to the largest advance past the end still act before it
    while (real'(x.start) < to_ptp + 65536.0) begin
      bit change = 0;
      int advance = 0;
      real low;
      real high;
      if (x.op == 1 && !held) begin
        held = 1;
        change = 1;
        advance = hold_advance[p];
      end else if (x.op == 2 && held) begin
        held = 0;
        change = 1;
        advance = release_advance[p];
      end
      if (advance >= 7) begin
        low = real'(x.start) - advance - 3.6;
        high = real'(x.start) - advance + 4.8;
      end else begin
        low = real'(x.start) - 10.6;
        high = real'(x.start) - 2.2;
      end
      if (change && low >= from_ptp && high <= to_ptp) begin
        want_low.push_back(low);
        want_high.push_back(high);
        want_value.push_back(held);
      end
      x = g.piece_at(x.finish);
    end
    foreach (env.tx[p].hold_log[i]) begin
      alk_hold_change h = env.tx[p].hold_log[i];
      if (h.ptp >= from_ptp - 20.0 && h.ptp <= to_ptp + 20.0) begin
        seen_time.push_back(h.ptp);
        seen_value.push_back(h.value);
      end
    end
    foreach (want_low[i]) begin
      int found = -1;
      foreach (seen_time[k])
        if (found < 0 && seen_value[k] == want_value[i] && seen_time[k] >= want_low[i] &&
            seen_time[k] <= want_high[i])
          found = k;
      hold_checked++;
      if (found < 0) begin
        fail($sformatf("port %0d: tx_hold did not go to %0d between %.1f and %.1f", p, want_value[i],
                       want_low[i], want_high[i]));
      end else begin
        seen_time.delete(found);
        seen_value.delete(found);
      end
    end
    foreach (seen_time[k])
      if (seen_time[k] > from_ptp + 20.0 && seen_time[k] < to_ptp - 20.0)
        fail($sformatf("port %0d: tx_hold went to %0d at %.1f, no operation there", p, seen_value[k],
                       seen_time[k]));
  endfunction

  function void report();
    if (hold_checked != 0) $display("gates: %0d hold and release changes checked", hold_checked);
    $display("gates: %0d frames checked, %0d started with the gate closed, %0d ran past the close", checked,
             closed_starts, overruns);
    if (behind_express != 0)
      $display("gates: %0d preemptable frames started right behind an express frame, not judged",
               behind_express);
  endfunction
endclass
