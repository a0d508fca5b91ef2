class alk_sfilter;
  bit valid;
  bit prio_en;
  bit [2:0] prio;
  bit gate_en;
  int gate;
  bit meter_en;
  int meter;
  int sdu;
  bit block_en;

  function bit [127:0] pack(bit blocked = 0);
    bit [127:0] d = 0;
    d[0] = valid;
    d[1] = prio_en;
    d[4:2] = prio;
    d[5] = gate_en;
    d[13:6] = gate[7:0];
    d[14] = meter_en;
    d[22:15] = meter[7:0];
    d[33:23] = sdu[10:0];
    d[34] = block_en;
    d[35] = blocked;
    return d;
  endfunction
endclass

class alk_sgate_entry;
  bit open;
  bit [2:0] ipv;
  bit ipv_en;
  longint interval;
  longint octet_max;

  function bit [127:0] pack();
    bit [127:0] d = 0;
    d[0] = open;
    d[3:1] = ipv;
    d[4] = ipv_en;
    d[63:32] = interval[31:0];
    d[95:64] = octet_max[31:0];
    return d;
  endfunction
endclass

// gate state in force over [since, ends)
class alk_sgate_state;
  bit open = 1;
  bit [2:0] ipv;
  bit ipv_en;
  longint octet_max;
  longint since;
  longint ends;
endclass

// admin parameters of one stream gate as committed, with the list copied from the pool
class alk_sgate_config;
  longint base;
  longint cycle;
  longint ext;
  int start;
  int len;
  bit init_open = 1;
  bit [2:0] init_ipv;
  bit init_ipv_en;
  bit enable = 1;
  bit inv_rx_en;
  bit octets_en;
  alk_sgate_entry entries[$];

  longint current_time;
  longint change_time;

  // the last cycle, changed by the next commit, runs from last_start to stop
  bit stopped;
  longint last_start;
  longint stop;

  function bit [127:0] word0();
    bit [127:0] d = 0;
    d[63:0]   = base;
    d[95:64]  = cycle[31:0];
    d[127:96] = ext[31:0];
    return d;
  endfunction

  function bit [127:0] word1(bit clear_inv_rx = 0, bit clear_octets = 0);
    bit [127:0] d = 0;
    d[10:0] = start[10:0];
    d[23:12] = len[11:0];
    d[24] = init_open;
    d[27:25] = init_ipv;
    d[28] = init_ipv_en;
    d[29] = enable;
    d[30] = inv_rx_en;
    d[31] = octets_en;
    d[32] = clear_inv_rx;
    d[33] = clear_octets;
    return d;
  endfunction

  function alk_sgate_entry add(longint interval, bit open, int ipv = -1, longint octet_max = 0);
    alk_sgate_entry e = new();
    e.interval = interval;
    e.open = open;
    e.ipv_en = (ipv >= 0);
    e.ipv = (ipv >= 0) ? ipv[2:0] : 3'd0;
    e.octet_max = octet_max;
    entries.push_back(e);
    len = entries.size();
    return e;
  endfunction

  function longint floor_cycle(longint t);
    return change_time + ((t - change_time) / cycle) * cycle;
  endfunction

  // state of the running list at t, for t at or after the change time
  function alk_sgate_state list_state(longint t);
    alk_sgate_state s = new();
    longint cycle_start;
    longint cycle_end;
    longint at;
    int found;
    if (stopped && t >= last_start) begin
      cycle_start = last_start;
      cycle_end   = stop;
    end else begin
      cycle_start = floor_cycle(t);
      cycle_end   = cycle_start + cycle;
      if (stopped && cycle_end > last_start) cycle_end = last_start;
    end
    at = cycle_start;
    found = -1;
    foreach (entries[i]) begin
      if (at >= cycle_end) break;
      if (t >= at) begin
        found   = i;
        s.since = at;
      end
      at += entries[i].interval;
      if (found == i) s.ends = (at < cycle_end) ? at : cycle_end;
    end
    if (found == entries.size() - 1) s.ends = cycle_end;
    if (found < 0) begin
      s.since = cycle_start;
      s.ends  = cycle_end;
      return s;
    end
    s.open = entries[found].open;
    s.ipv = entries[found].ipv;
    s.ipv_en = entries[found].ipv_en;
    s.octet_max = entries[found].octet_max;
    return s;
  endfunction

  function alk_sgate_state initial_state(longint since, longint ends);
    alk_sgate_state s = new();
    s.open = init_open;
    s.ipv = init_ipv;
    s.ipv_en = init_ipv_en;
    s.octet_max = 0;
    s.since = since;
    s.ends = ends;
    return s;
  endfunction
endclass

// One stream gate over schedule time. The state in force is a function of schedule time alone, which is
// also the state across a step: a change that a forward step jumps over runs from the landing at its own
// entry and cycle, and a gate without a running list shows its earlier state until CurrentTime, also after
// a backward step back into a commit's lead. A change already made before a backward step that lands ahead
// of its change time is kept by the gate and not by this model, so tests keep such steps clear of changes.
class alk_sgate;
  alk_sgate_config configs[$];

  // 802.1Qbv ConfigChangeTime for a commit at now
  static function longint change_time_of(alk_sgate_config c, longint now);
    longint n;
    if (!c.enable) return now;
    if (c.base >= now) return c.base;
    n = (now - c.base + c.cycle - 1) / c.cycle;
    return c.base + n * c.cycle;
  endfunction

  // The running list's last cycle before the change: the cycle in progress at CurrentTime if the
  // change falls inside it, else the first later cycle that the change time ends within its
  // length plus the extension.
  function void commit(alk_sgate_config c, longint now);
    c.current_time = now;
    c.change_time  = change_time_of(c, now);
    if (configs.size() > 0) begin
      alk_sgate_config old = configs[configs.size()-1];
      if (old.enable && old.change_time <= now) begin
        longint running = old.floor_cycle(now);
        longint x;
        old.stopped = 1;
        old.stop = c.change_time;
        if (c.change_time < running + old.cycle) begin
          old.last_start = running;
        end else begin
          longint n_min;
          longint span = c.change_time - old.cycle - old.ext - old.change_time;
          n_min = (span <= 0) ? 0 : (span + old.cycle - 1) / old.cycle;
          x = old.change_time + n_min * old.cycle;
          if (x <= running) x = running + old.cycle;
          old.last_start = x;
        end
      end else if (old.enable) begin
        // a change still pending cannot be replaced, the register refuses that commit
        old.stopped = 1;
        old.stop = c.change_time;
        old.last_start = c.change_time;
      end
    end
    configs.push_back(c);
  endfunction

  // state in force at t
  function alk_sgate_state state_at(longint t);
    alk_sgate_state s;
    int k = -1;
    foreach (configs[i]) if (configs[i].current_time <= t) k = i;
    if (k < 0) begin
      s = new();
      s.since = 0;
      s.ends = configs.size() > 0 ? configs[0].current_time : 64'h7FFFFFFFFFFFFFFF;
      return s;
    end
    if (t < configs[k].change_time) begin
      // pending: the old list runs on, or the state before holds, or the enabled initial state
      if (k > 0 && configs[k-1].enable) begin
        s = configs[k-1].list_state(t);
        if (s.ends > configs[k].change_time) s.ends = configs[k].change_time;
        return s;
      end
      if (configs[k].enable) return configs[k].initial_state(configs[k].current_time, configs[k].change_time);
      if (k > 0) return configs[k-1].initial_state(configs[k-1].change_time, configs[k].change_time);
      s = new();
      s.since = 0;
      s.ends = configs[k].change_time;
      return s;
    end
    // at or after the change of config k, ends the change of the next one
    begin
      longint next_change = (k + 1 < configs.size()) ? configs[k+1].change_time : 64'h7FFFFFFFFFFFFFFF;
      if (!configs[k].enable) return configs[k].initial_state(configs[k].change_time, next_change);
      s = configs[k].list_state(t);
      return s;
    end
  endfunction

  // times at which the gate opens or closes in [from, to)
  function void edges(longint from, longint to, ref longint opens[$], ref longint closes[$]);
    alk_sgate_state s = state_at(from);
    bit open = s.open;
    longint t = s.ends;
    while (t < to) begin
      alk_sgate_state n = state_at(t);
      if (n.open != open) begin
        if (n.open) opens.push_back(t);
        else closes.push_back(t);
        open = n.open;
      end
      if (n.ends <= t) break;
      t = n.ends;
    end
  endfunction
endclass

class alk_meter_cfg;
  longint cir;
  longint eir;
  longint cbs;
  longint ebs;
  bit cf;
  bit color_aware;
  bit drop_yellow;
  bit mafr_en;
  bit mafr;
  bit valid = 1;

  // rate in bits per second to units of 2^-24 bytes per ns
  static function longint rate(real bits_per_second);
    return longint'(bits_per_second / 8.0e9 * 16777216.0);
  endfunction

  function bit [127:0] pack();
    bit [127:0] d = 0;
    d[31:0] = cir[31:0];
    d[63:32] = eir[31:0];
    d[87:64] = cbs[23:0];
    d[111:88] = ebs[23:0];
    d[112] = cf;
    d[113] = color_aware;
    d[114] = drop_yellow;
    d[115] = mafr_en;
    d[116] = mafr;
    d[117] = valid;
    return d;
  endfunction
endclass

// two-rate three-color meter, buckets in 1/256 bytes
class alk_meter;
  alk_meter_cfg cfg;
  longint committed;
  longint excess;
  longint last;

  localparam longint DtMax = 64'hFFFFFFFF;
  localparam longint TokMax = 64'hFFFFFFFF;

  function void configure(alk_meter_cfg c, longint now);
    cfg = c;
    committed = c.cbs * 256;
    excess = c.ebs * 256;
    last = now;
  endfunction

  // rate times time, clipped before the product can overflow
  static function longint tokens(longint rate, longint dt);
    if (dt > 0 && rate > (TokMax << 16) / dt) return TokMax;
    return (rate * dt) >>> 16;
  endfunction

  // color of a frame of len bytes at meter time t, with the buckets it finds
  function int color(longint t, int len, bit dei, output longint c, output longint e);
    longint dt;
    longint ec;
    longint ee;
    longint o;
    longint need = longint'(len) * 256;
    dt = t - last;
    if (dt < 0) dt = 0;
    if (dt > DtMax) dt = DtMax;
    ec = tokens(cfg.cir, dt);
    ee = tokens(cfg.eir, dt);
    c  = committed + ec;
    if (c > cfg.cbs * 256) c = cfg.cbs * 256;
    o = committed + ec - c;
    e = excess + ee + (cfg.cf ? o : 0);
    if (e > cfg.ebs * 256) e = cfg.ebs * 256;
    if (cfg.mafr) return 2;
    if (!(cfg.color_aware && dei) && c >= need) return 0;
    if (e >= need) return 1;
    return 2;
  endfunction

  // the frame takes its tokens and the meter time moves to t
  function void take(longint t, int len, int col, longint c, longint e);
    longint need = longint'(len) * 256;
    committed = (col == 0) ? c - need : c;
    excess = (col == 1) ? e - need : e;
    last = t;
    if (col == 2 && cfg.mafr_en) cfg.mafr = 1;
  endfunction

  function bit drops(int col);
    return col == 2 || (col == 1 && cfg.drop_yellow);
  endfunction

  function bit is_valid();
    return cfg != null && cfg.valid;
  endfunction
endclass

// the model's verdict for one frame
class alk_psfp_result;
  bit policed;
  int filter;
  int reason;
  bit pass;
  bit sdu_pass;
  int color;
  bit meter_en;
  int meter;
  int cls;
  bit de;
  bit forwarded;

  // outcomes that lay within the time stamp or join time uncertainty
  bit gate_unsure;
  bit color_unsure;
endclass

// the statistics record of one policed frame, at the meter time of its join
class alk_stat_event;
  real at;
  alk_psfp_result result;
endclass

class alk_psfp_model;
  int num_ports;
  alk_fwd_model fwd;

  int stream_id[bit [59:0]];
  alk_sfilter filters[int];
  bit blocked[1024];
  alk_sgate gates[256];
  alk_sgate_config gate_admin[int];
  bit gate_inv_rx[256];
  bit gate_octets[256];
  bit gate_inv_rx_en[256];
  bit gate_octets_en[256];
  alk_meter meters[256];
  alk_sgate_entry pool[2048];

  // octets passed in the current interval of each gate, by interval start
  longint octet_interval[256];
  longint octets_used[256];

  // counters: per stream filter (matching, gate pass, gate fail, SDU pass, SDU fail, red) and per
  // meter (green, yellow, red)
  longint stream_count[1024][6];
  longint meter_count[256][3];

  // uncertainty of a stamp against a gate event, ns
  real stamp_margin = 3.0;

  // statistics records since the last counter clear, in join order
  alk_stat_event stat_events[$];

  function new(int ports, alk_fwd_model fwd);
    num_ports = ports;
    this.fwd  = fwd;
    foreach (gates[g]) gates[g] = new();
    foreach (meters[m]) meters[m] = new();
    foreach (octet_interval[g]) octet_interval[g] = -1;
  endfunction

  function void clear_counters();
    foreach (stream_count[h, k]) stream_count[h][k] = 0;
    foreach (meter_count[m, k]) meter_count[m][k] = 0;
    stat_events.delete();
  endfunction

  // whether a policed frame's record counts in counter k of a stream filter (group 2) or meter (group 3)
  static function bit counts_in(alk_psfp_result r, int group, int index, int k);
    if (!r.policed) return 0;
    if (group == 3) return r.meter_en && r.meter == index && r.color == k;
    if (r.filter != index) return 0;
    case (k)
      0: return 1;
      1: return r.pass;
      2: return !r.pass;
      3: return r.sdu_pass;
      4: return !r.sdu_pass;
      default: return r.color == 2;
    endcase
  endfunction

  // The values a counter may hold: low counts the records that certainly reached it by the schedule time
  // certain_by, and high those that may have been made by possible_by. A record's time is known to within
  // window, and a frame whose color lay within the meter time uncertainty may count in any color.
  function void counter_range(int group, int index, int k, real certain_by, real possible_by, real window,
                              output longint low, output longint high);
    low  = 0;
    high = 0;
    foreach (stat_events[i]) begin
      alk_psfp_result r = stat_events[i].result;
      bit match = counts_in(r, group, index, k);
      bit unsure = r.color_unsure && (group == 3 ? r.meter_en && r.meter == index : k == 5 && r.filter == index);
      if ((match || unsure) && stat_events[i].at - window <= possible_by) high++;
      if (match && !unsure && stat_events[i].at + window <= certain_by) low++;
    end
  endfunction

  function void add_stream(bit [47:0] da, int vid, int handle);
    stream_id[{vid[11:0], da}] = handle;
  endfunction

  function void remove_stream(bit [47:0] da, int vid);
    stream_id.delete({vid[11:0], da});
  endfunction

  function void set_filter(int h, alk_sfilter f, bit blocked_value = 0);
    filters[h] = f;
    blocked[h] = blocked_value;
  endfunction

  function void set_meter(int m, alk_meter_cfg c, longint now);
    meters[m].configure(c, now);
  endfunction

  function void set_pool(int index, alk_sgate_entry e);
    pool[index] = e;
  endfunction

  // Word 1 of a gate: the enables act at once, and a one in a flag bit clears that flag.
  function void set_gate_admin(int g, alk_sgate_config c, bit clear_inv_rx = 0, bit clear_octets = 0);
    gate_admin[g] = c;
    gate_inv_rx_en[g] = c.inv_rx_en;
    gate_octets_en[g] = c.octets_en;
    if (clear_inv_rx) gate_inv_rx[g] = 0;
    if (clear_octets) gate_octets[g] = 0;
  endfunction

  // A commit of the stream gates takes every gate whose words were written since its last commit.
  function void commit(longint now, ref int committed[$], ref int refused[$]);
    foreach (gate_admin[g]) begin
      alk_sgate_config c = gate_admin[g];
      if (c.enable && c.len == 0) begin
        refused.push_back(g);
        continue;
      end
      c.entries.delete();
      for (int i = 0; i < c.len; i++) c.entries.push_back(pool[c.start+i]);
      gates[g].commit(c, now);
      committed.push_back(g);
    end
    gate_admin.delete();
  endfunction

  function bit gate_open_at(int g, longint t);
    alk_sgate_state s = gates[g].state_at(t);
    return s.open;
  endfunction

  function alk_sgate_config last_config(int g);
    if (gates[g].configs.size() == 0) return null;
    return gates[g].configs[gates[g].configs.size()-1];
  endfunction

  function int handle_of(alk_frame f);
    bit [59:0] k = {12'(fwd.frame_vid(f)), f.da};
    int h;
    if (!stream_id.exists(k)) return -1;
    h = stream_id[k];
    if (!filters.exists(h) || !filters[h].valid) return -1;
    if (filters[h].prio_en && filters[h].prio != 3'(fwd.frame_pcp(f))) return -1;
    return h;
  endfunction

  // The verdict of one frame, in the order frames reach the join. pre_reason is the reason the
  // receive path and the lookup give. The stamp and the meter time are schedule times, the meter
  // time given as the nominal join and a window either side. observed is 1 when the frame left,
  // 0 when it did not, -1 when unknown, and settles outcomes that lie within an uncertainty.
  function alk_psfp_result judge(alk_frame f, int pre_reason, real stamp, real join_at, real join_window,
                                 int observed = -1);
    alk_psfp_result r = new();
    alk_sfilter flt;
    int len = f.len();
    bit tail_bad = f.mac_error || f.aborted || len < 64 || len > fwd.max_len[f.src];
    int h = handle_of(f);

    r.reason = pre_reason;
    r.cls = fwd.frame_class(f);
    r.de = (f.ntags > 0) ? f.dei : 1'b0;
    r.color = 0;
    r.pass = 1;
    r.sdu_pass = 1;
    if (h < 0) begin
      r.forwarded = (r.reason == 0);
      return r;
    end
    flt = filters[h];
    r.policed = 1;
    r.filter = h;
    r.meter_en = flt.meter_en;
    r.meter = flt.meter;

    // blocking and maximum SDU
    if (flt.sdu != 0 && len > flt.sdu) r.sdu_pass = 0;
    if (r.reason == 0 && blocked[h]) r.reason = 8;
    if (r.reason == 0 && !r.sdu_pass) r.reason = 7;
    if (flt.block_en && !r.sdu_pass && !tail_bad) blocked[h] = 1;

    // stream gate at the stamp
    if (flt.gate_en) begin
      int g = flt.gate;
      longint t = longint'($floor(stamp + 0.5));
      alk_sgate_state s = gates[g].state_at(t);
      alk_sgate_state early = gates[g].state_at(longint'($floor(stamp - stamp_margin)));
      alk_sgate_state late = gates[g].state_at(longint'($ceil(stamp + stamp_margin)));
      if (s.ipv_en) r.cls = fwd.pcp_map[f.src][s.ipv];
      if (r.reason == 0) begin
        bit open = s.open;
        if (early.open != late.open || early.open != s.open) begin
          r.gate_unsure = 1;
          if (observed >= 0) open = (observed == 1) ? 1'b1 : 1'b0;
          if (open) s = early.open ? early : late;
          else s = early.open ? late : early;
          if (s.ipv_en) r.cls = fwd.pcp_map[f.src][s.ipv];
        end
        if (gate_inv_rx[g] || gate_octets[g]) begin
          r.reason = 9;
        end else if (!open) begin
          r.reason = 9;
          if (gate_inv_rx_en[g]) gate_inv_rx[g] = 1;
        end else if (s.octet_max != 0) begin
          if (octet_interval[g] != s.since) begin
            octet_interval[g] = s.since;
            octets_used[g] = 0;
          end
          if (octets_used[g] + len > s.octet_max) begin
            r.reason = 9;
            if (gate_octets_en[g]) gate_octets[g] = 1;
          end else begin
            octets_used[g] += len;
          end
        end
      end
    end
    r.pass = (r.reason == 0);

    // meter at the join
    if (r.reason == 0 && flt.meter_en && meters[flt.meter].is_valid()) begin
      alk_meter m = meters[flt.meter];
      longint c;
      longint e;
      longint t = longint'($floor(join_at + 0.5));
      int lo;
      int hi;
      int col;
      lo  = m.color(longint'($floor(join_at - join_window)), len, r.de, c, e);
      hi  = m.color(longint'($ceil(join_at + join_window)), len, r.de, c, e);
      col = m.color(t, len, r.de, c, e);
      if (lo != col || hi != col) begin
        r.color_unsure = 1;
        // the side of the uncertainty that the frame's fate shows
        if (observed >= 0 && m.drops(col) != (observed == 0)) begin
          if (m.drops(lo) == (observed == 0)) col = lo;
          else if (m.drops(hi) == (observed == 0)) col = hi;
        end
      end
      m.take(t, len, col, c, e);
      r.color = col;
      if (col == 1) r.de = 1;
      if (m.drops(col)) r.reason = 10;
    end
    r.forwarded = (r.reason == 0);

    // statistics record
    begin
      alk_stat_event x = new();
      x.at = join_at;
      x.result = r;
      stat_events.push_back(x);
    end
    stream_count[h][0]++;
    if (r.pass) stream_count[h][1]++;
    else stream_count[h][2]++;
    if (r.sdu_pass) stream_count[h][3]++;
    else stream_count[h][4]++;
    if (r.color == 2) stream_count[h][5]++;
    if (flt.meter_en) meter_count[flt.meter][r.color]++;
    return r;
  endfunction
endclass
