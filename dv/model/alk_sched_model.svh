// one gate control list entry or one reservation window
class alk_list_entry;
  longint interval;
  bit [7:0] states;
  int op;
  bit [7:0] classes;
  int pair[16];

  function new();
    foreach (pair[o]) pair[o] = -1;
  endfunction
endclass

// The admin parameters of one schedule as software commits them. CurrentTime and the change time
// are filled in by the commit.
class alk_list_config;
  longint base;
  longint cycle;
  longint ext;
  bit enable = 1;
  bit [7:0] admin_states;
  alk_list_entry entries[$];

  longint current_time;
  longint change_time;

  // 802.1Qbv ConfigChangeTime: the admin base time, or the first cycle of the admin schedule that
  // starts at or after CurrentTime
  function longint config_change_time(longint now);
    longint n;
    if (base >= now) return base;
    n = (now - base + cycle - 1) / cycle;
    return base + n * cycle;
  endfunction

  function alk_list_entry add(longint interval, bit [7:0] states = 8'hFF, int op = 0);
    alk_list_entry e = new();
    e.interval = interval;
    e.states = states;
    e.op = op;
    entries.push_back(e);
    return e;
  endfunction

  function longint list_sum();
    longint s = 0;
    foreach (entries[i]) s += entries[i].interval;
    return s;
  endfunction
endclass

// The state in force over [start, finish) of schedule time
class alk_list_piece;
  longint start;
  longint finish;
  int config_index;
  int entry;
  longint cycle_start;
  bit [7:0] states;
  int op;
  bit [7:0] classes;
  int pair[16];

  localparam int ENTRY_POWER_UP = -3;
  localparam int ENTRY_DISABLED = -2;
  localparam int ENTRY_INITIAL = -1;

  function new();
    foreach (pair[o]) pair[o] = -1;
  endfunction

  function string describe();
    string s = $sformatf("[%0d, %0d) config %0d entry %0d states %02h", start, finish, config_index, entry,
                         states);
    if (classes != 0) begin
      s = {s, $sformatf(" classes %02h pairs", classes)};
      foreach (pair[o]) if (pair[o] >= 0) s = {s, $sformatf(" %0d>%0d", pair[o], o)};
    end
    return s;
  endfunction
endclass

// One schedule (the reservation table, or the gate control list of one port) over schedule time.
// The state in force is a function of schedule time alone: a step moves the time, and every engine
// re-derives its place in the same timeline. A backward step across a change time would bring the old
// schedule back here, while the engines keep the new one, so tests keep steps clear of changes.
class alk_list_timeline;
  string name;
  bit gate_list;
  int min_interval;
  int max_entries;
  alk_list_config configs[$];
  int change_errors;

  function new(string name, bit gate_list);
    this.name = name;
    this.gate_list = gate_list;
    min_interval = gate_list ? 128 : 32;
    max_entries = gate_list ? 256 : 1024;
  endfunction

  function bit valid_config(alk_list_config c);
    if (!c.enable) return 1;
    if (c.cycle <= 0 || c.entries.size() == 0 || c.entries.size() > max_entries) return 0;
    foreach (c.entries[i]) if (c.entries[i].interval < min_interval) return 0;
    return 1;
  endfunction

  // Commit with the given CurrentTime. Returns the change time, or -1 for a change error, which
  // leaves the schedule as it was.
  function longint commit(alk_list_config c, longint current_time);
    alk_list_config copy = new();
    if (!valid_config(c)) begin
      change_errors++;
      return -1;
    end
    copy.base = c.base;
    copy.cycle = c.cycle;
    copy.ext = c.ext;
    copy.enable = c.enable;
    copy.admin_states = c.admin_states;
    foreach (c.entries[i]) copy.entries.push_back(c.entries[i]);
    copy.current_time = current_time;
    copy.change_time = c.enable ? c.config_change_time(current_time) : current_time;
    configs.push_back(copy);
    return copy.change_time;
  endfunction

  function alk_list_piece piece_at(longint t);
    alk_list_piece p = new();
    alk_list_config c;
    alk_list_config next;
    int k = -1;
    longint s;
    longint e;
    longint acc;

    foreach (configs[i]) if (configs[i].change_time <= t) k = i;
    if (k < 0) begin
      p.config_index = -1;
      p.states = 8'hFF;
      if (configs.size() > 0 && t >= configs[0].current_time) begin
        // no operational schedule yet: the admin gate states hold until the change
        p.entry = alk_list_piece::ENTRY_INITIAL;
        p.start = configs[0].current_time;
        p.finish = configs[0].change_time;
        if (gate_list) p.states = configs[0].admin_states;
      end else begin
        p.entry = alk_list_piece::ENTRY_POWER_UP;
        p.start = -(64'sd1 <<< 62);
        p.finish = (configs.size() > 0) ? configs[0].current_time : (64'sd1 <<< 62);
      end
      p.cycle_start = p.start;
      return p;
    end

    c = configs[k];
    next = (k + 1 < configs.size()) ? configs[k+1] : null;
    p.config_index = k;
    if (!c.enable) begin
      p.entry = alk_list_piece::ENTRY_DISABLED;
      p.states = 8'hFF;
      p.start = c.change_time;
      p.finish = (next != null) ? next.change_time : (64'sd1 <<< 62);
      p.cycle_start = p.start;
      return p;
    end

    // cycle in progress on the schedule's own grid
    s = c.change_time + ((t - c.change_time) / c.cycle) * c.cycle;
    e = s + c.cycle;

    // The last cycle before a change ends at the change time. The 802.1Qbv cycle timer decides at each
    // cycle start: the first cycle that starts with the change pending (CurrentTime of the commit or
    // later) and no more than a cycle plus the extension before it runs on to the change time, which
    // extends it. Without such a cycle the one in progress is cut at the change.
    if (next != null) begin
      longint c2 = next.change_time;
      longint last = c.change_time + ((c2 - 1 - c.change_time) / c.cycle) * c.cycle;
      longint first = c2 - c.cycle - c.ext;
      longint final_start = last;
      if (first < next.current_time) first = next.current_time;
      if (first < c.change_time) first = c.change_time;
      first = c.change_time + ((first - c.change_time + c.cycle - 1) / c.cycle) * c.cycle;
      if (first < last) final_start = first;
      if (t >= final_start) begin
        s = final_start;
        e = c2;
      end
    end

    p.cycle_start = s;
    acc = 0;
    foreach (c.entries[j]) begin
      if (t - s < acc + c.entries[j].interval || j == c.entries.size() - 1) begin
        alk_list_entry x = c.entries[j];
        p.entry = j;
        p.start = s + acc;
        p.finish = (j == c.entries.size() - 1) ? e : s + acc + x.interval;
        if (p.finish > e) p.finish = e;
        p.states = x.states;
        p.op = x.op;
        p.classes = x.classes;
        foreach (p.pair[o]) p.pair[o] = x.pair[o];
        return p;
      end
      acc += c.entries[j].interval;
    end
    return p;
  endfunction

  function bit [7:0] states_at(longint t);
    alk_list_piece p = piece_at(t);
    return p.states;
  endfunction

  // the first time at or after t at which the gate of class c is open, and the time it closes again
  function void open_interval(int c, longint t, output longint open_at, output longint close_at);
    alk_list_piece p = piece_at(t);
    int guard = 0;
    while (!p.states[c] && guard < 100000) begin
      p = piece_at(p.finish);
      guard++;
    end
    open_at = (p.start > t) ? p.start : t;
    while (p.states[c] && guard < 100000 && p.finish < (64'sd1 <<< 62)) begin
      p = piece_at(p.finish);
      guard++;
    end
    close_at = p.states[c] ? p.finish : p.start;
  endfunction

  // the time the gate of class c last opened at or before t (the start of the open interval that
  // holds t), or -1 when it is closed at t
  function longint opened_at(int c, longint t);
    alk_list_piece p = piece_at(t);
    int guard = 0;
    if (!p.states[c]) return -1;
    while (guard < 100000) begin
      alk_list_piece q;
      if (p.start <= -(64'sd1 <<< 61)) return p.start;
      q = piece_at(p.start - 1);
      if (!q.states[c]) return p.start;
      p = q;
      guard++;
    end
    return p.start;
  endfunction

  // true if the gate of class c is open at some instant of [a, b]
  function bit open_within(int c, longint a, longint b);
    alk_list_piece p = piece_at(a);
    int guard = 0;
    forever begin
      if (p.states[c]) return 1;
      if (p.finish > b || guard > 100000) return 0;
      p = piece_at(p.finish);
      guard++;
    end
  endfunction

  // the first close of class c's gate after t, when it is open at t
  function longint close_after(int c, longint t);
    longint open_at;
    longint close_at;
    open_interval(c, t, open_at, close_at);
    return close_at;
  endfunction
endclass

// Schedules of the whole switch: the reservation table and one gate control list per port, with the
// joint commit that gives all of them one CurrentTime.
class alk_sched_model;
  int num_ports;
  alk_list_timeline resv;
  alk_list_timeline gcl[16];

  // the launcher's lead: an event applies at the first MAC cycle whose replica time is at least the
  // event time less this much
  real launch_lead = 3.2;
  real replica_error = 1.0;

  // a slot may take the window in force within this much of its first beat
  real slot_tolerance = 1.0;

  // MAC cycles a frame occupies from the cycle of its decision, and the decision's lead on the first beat
  static function int frame_cycles(int len);
    return (len + 7) / 8 + 4;
  endfunction

  localparam int DecisionCycles = 2;
  localparam real FitMargin = 11.0;

  function new(int ports);
    num_ports = ports;
    resv = new("reservation table", 0);
    for (int p = 0; p < 16; p++) gcl[p] = new($sformatf("gate list %0d", p), 1);
  endfunction

  // one commit of several schedules: schedule index 0 is the reservation table, 2+p the gate list
  // of port p
  function void commit(alk_list_config configs[int], longint current_time, ref longint change_times[int]);
    foreach (configs[s]) begin
      if (s == 0) change_times[s] = resv.commit(configs[s], current_time);
      else if (s >= 2) change_times[s] = gcl[s-2].commit(configs[s], current_time);
    end
  endfunction

  function alk_list_piece window_at(real t);
    return resv.piece_at(longint'($floor(t)));
  endfunction

  // windows a slot may take, given its first beat at schedule times around t
  function void slot_windows(real t_early, real t, real t_late, ref alk_list_piece found[$]);
    real probes[5];
    probes = '{t_early - slot_tolerance, t_early, t, t_late, t_late + slot_tolerance};
    found.delete();
    foreach (probes[i]) begin
      alk_list_piece w = window_at(probes[i]);
      bit known = 0;
      foreach (found[k]) if (found[k].start == w.start && found[k].config_index == w.config_index) known = 1;
      if (!known) found.push_back(w);
    end
  endfunction

  // Earliest start at or after t of a frame of len bytes of class c under the guard band: the gate is
  // open at the start, and the frame, decided two cycles before it starts, ends by the duration rule more
  // than the fit margin before the close.
  function real earliest_start(int port, int c, int len, real t, real mac_period = 6.4);
    real duration = frame_cycles(len) * mac_period;
    real s = t;
    for (int guard = 0; guard < 100000; guard++) begin
      longint open_at;
      longint close_at;
      gcl[port].open_interval(c, longint'($floor(s)), open_at, close_at);
      if (real'(open_at) > s) s = real'(open_at);
      if (s - DecisionCycles * mac_period + duration + FitMargin < real'(close_at)) return s;
      s = real'(close_at);
    end
    return -1.0;
  endfunction

  // gate state of class c in the MAC cycle that starts at schedule time t, with the replica's error
  // both ways: 1 open for certain, 0 closed for certain, 2 either
  function int gate_in_cycle(int port, int c, real t);
    longint a = longint'($floor(t + launch_lead - replica_error));
    longint b = longint'($ceil(t + launch_lead + replica_error));
    bit [7:0] states = gcl[port].states_at(a);
    bit some_open = gcl[port].open_within(c, a, b);
    bit all_open = states[c] && gcl[port].close_after(c, a) > b;
    if (all_open) return 1;
    if (!some_open) return 0;
    return 2;
  endfunction
endclass

// Credit of an 802.1Qav shaper for a class that always has a frame waiting, replayed over the frames
// it sent: the credit grows at the idle slope while the class does not transmit and falls at the send
// slope while it does. A frame counts as sending for the launcher's duration of its length. Slopes are
// in bits per ns (Gb/s).
class alk_cbs_model;
  real idle_slope;
  real port_rate = 10.0;
  real mac_period = 6.4;
  real hi_credit = 1.0e12;
  real lo_credit = -1.0e12;
  real credit;
  real last_end;
  bit started;
  real worst_credit;
  real sent_time;
  real last_duration;
  real first_start;
  real last_start;

  function new(real idle_slope);
    this.idle_slope = idle_slope;
    worst_credit = 0.0;
  endfunction

  // returns the credit at the start of the frame
  function real frame(real start, int len);
    real duration = alk_sched_model::frame_cycles(len) * mac_period;
    real at_start;
    if (!started) begin
      started = 1;
      credit = 0.0;
      first_start = start;
    end else begin
      credit += idle_slope * (start - last_end);
      if (credit > hi_credit) credit = hi_credit;
    end
    at_start = credit;
    if (at_start < worst_credit) worst_credit = at_start;
    credit += (idle_slope - port_rate) * duration;
    if (credit < lo_credit) credit = lo_credit;
    last_end = start + duration;
    last_start = start;
    sent_time += duration;
    last_duration = duration;
    return at_start;
  endfunction

  // share of the time the class was sending from its first start to its last, the last frame left out
  function real share();
    if (last_start <= first_start) return 0.0;
    return (sent_time - last_duration) / (last_start - first_start);
  endfunction
endclass
