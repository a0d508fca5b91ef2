class alk_vlan_entry;
  bit valid;
  bit [15:0] members;
  bit learn;
endclass

class alk_fdb_event;
  realtime t;

  // a static write racing lookups may be seen from this time on, and certainly from t
  realtime t_early = -1.0;
  int port;
  bit certain;
  bit is_static;
  bit remove;
  bit [15:0] mask;
endclass

class alk_fdb_history;
  alk_fdb_event events[$];

  // events stay in time order whatever order they are recorded in
  function void add(alk_fdb_event e);
    int i = events.size();
    while (i > 0 && events[i-1].t > e.t) i--;
    events.insert(i, e);
  endfunction
endclass

class alk_expect;
  alk_frame f;
  bit [15:0] cand[$];
  int reason[$];
  bit [15:0] optional;
  int cls;
  bit seen_any;
  bit [15:0] seen;
  int copies[16];
endclass

class alk_fwd_model;
  int num_ports;

  // configuration as software programmed it
  alk_vlan_entry vlans[int];
  int default_vid[16];
  int default_pcp[16];
  int max_len[16];
  int pcp_map[16][8];
  bit [15:0] mgmt_mask;
  bit [7:0] lossless_mask;

  // Aging removes a dynamic entry between age_min and age_max after its last learn or hit.
  // Zero disables it, which holds for any run shorter than the reset period.
  realtime age_min = 0;
  realtime age_max = 0;
  realtime age_anchor = 0;
  realtime touches[bit [59:0]][$];

  // learns of frames that end inside these windows may be dropped by a full learn queue
  realtime storm_start[$];
  realtime storm_end[$];

  bit learn_drops_allowed;

  // frames that an exact admission model in the test drops at the input buffer
  bit ibuf_drop[int unsigned];

  // frames that the input buffer may drop whole, each drop then counted
  bit whole_drop_allowed[int unsigned];

  // Writes of each port's maximum length and default VID with the time each took effect. A frame is
  // parsed with the value in force at its first beat, or with one that took effect up to parse_margin
  // after its last.
  realtime max_len_at[16][$];
  int max_len_value[16][$];
  realtime default_vid_at[16][$];
  int default_vid_value[16][$];
  realtime pcp_map_at[16][$];
  int pcp_map_value[16][$];
  realtime mgmt_mask_at[$];
  int mgmt_mask_value[$];
  realtime parse_margin = 200.0;

  // learned and static MAC entries as a history per key
  alk_fdb_history fdb[bit [59:0]];

  // A learn may race a later frame's lookup. A learn is certain to be visible to a frame that
  // starts learn_max after the learning frame ended, and a frame's lookup is done within
  // lookup_max of its start.
  realtime learn_max = 2000.0;
  realtime lookup_max = 1000.0;

  // resets seen by the model, as windows of simulation time
  realtime core_reset_start[$];
  realtime core_reset_end[$];
  int mac_reset_port[$];
  realtime mac_reset_start[$];
  realtime mac_reset_end[$];
  realtime reset_margin = 2000.0;
  realtime drain_max = 20000.0;

  function new(int ports);
    num_ports = ports;
    defaults();
  endfunction

  function bit [15:0] all_ports();
    return (num_ports >= 16) ? 16'hFFFF : ((16'd1 << num_ports) - 1);
  endfunction

  function void defaults();
    alk_vlan_entry entry;
    vlans.delete();
    entry = new();
    entry.valid = 1;
    entry.members = all_ports();
    entry.learn = 1;
    vlans[1] = entry;
    for (int p = 0; p < 16; p++) begin
      default_vid[p] = 1;
      default_pcp[p] = 0;
      max_len[p] = 2000;
      for (int c = 0; c < 8; c++) pcp_map[p][c] = c;
    end
    mgmt_mask = 0;
    lossless_mask = 0;
  endfunction

  // core reset returns every table to its defaults
  function void core_reset(realtime start, realtime finish);
    core_reset_start.push_back(start);
    core_reset_end.push_back(finish);
  endfunction

  function void mac_reset(int port, realtime start, realtime finish);
    mac_reset_port.push_back(port);
    mac_reset_start.push_back(start);
    mac_reset_end.push_back(finish);
  endfunction

  // aging tick interval in core cycles, as the MAC table derives it from AGE_PERIOD
  function void set_age_period(int unsigned period, bit enable, realtime t);
    int unsigned interval = period / 1024;
    age_anchor = t;
    if (interval == 0) interval = 1;
    if (!enable) begin
      age_min = 0;
      age_max = 0;
    end else begin
      age_min = 1024.0 * interval * 1.875;
      age_max = 2048.0 * interval * 1.875 * 1.1 + 5000.0;
    end
  endfunction

  function realtime last_touch(bit [59:0] k, realtime limit);
    realtime t = -1.0;
    realtime list[$];
    if (touches.exists(k)) list = touches[k];
    foreach (list[i]) if (list[i] < limit && list[i] > t) t = list[i];
    return t;
  endfunction

  function void set_vlan(int vid, bit valid, bit [15:0] members, bit learn);
    alk_vlan_entry entry = new();
    entry.valid = valid;
    entry.members = members;
    entry.learn = learn;
    vlans[vid] = entry;
  endfunction

  function void add_static(bit [47:0] mac, int vid, bit [15:0] mask, realtime t);
    alk_fdb_event e = new();
    e.t = t;
    e.is_static = 1;
    e.certain = 1;
    e.mask = mask;
    history(key(mac, vid)).add(e);
  endfunction

  // a static entry written while frames to it are looked up, the command sent at t_early and done at t
  function void add_static_racing(bit [47:0] mac, int vid, bit [15:0] mask, realtime t_early, realtime t);
    alk_fdb_event e = new();
    e.t = t;
    e.t_early = t_early;
    e.is_static = 1;
    e.certain = 1;
    e.mask = mask;
    history(key(mac, vid)).add(e);
  endfunction

  function void remove_entry(bit [47:0] mac, int vid, realtime t);
    alk_fdb_event e = new();
    e.t = t;
    e.remove = 1;
    e.certain = 1;
    history(key(mac, vid)).add(e);
  endfunction

  function bit [59:0] key(bit [47:0] mac, int vid);
    return {vid[11:0], mac};
  endfunction

  function alk_fdb_history history(bit [59:0] k);
    if (!fdb.exists(k)) fdb[k] = new();
    return fdb[k];
  endfunction

  function int frame_vid(alk_frame f);
    if (f.ntags == 0 || f.vid == 0) return default_vid[f.src];
    return f.vid;
  endfunction

  function int frame_pcp(alk_frame f);
    return (f.ntags == 0) ? default_pcp[f.src] : f.pcp;
  endfunction

  function int frame_class(alk_frame f);
    return pcp_map[f.src][frame_pcp(f)];
  endfunction

  static function bit is_link_local(bit [47:0] mac);
    return mac[47:4] == 44'h0180C20000_0;
  endfunction

  // received lengths count up to 65,535 bytes, a longer frame as 65,535
  static function longint counted_len(alk_frame f);
    return (f.len() > 65535) ? 65535 : f.len();
  endfunction

  // drop reason from the checks that need no table state
  function int basic_reason(alk_frame f);
    int vid;
    if (f.aborted || f.mac_error) return 1;
    if (f.len() < 64) return 2;
    if (f.len() > max_len[f.src]) return 3;
    vid = frame_vid(f);
    if (!vlans.exists(vid) || !vlans[vid].valid) return 4;
    if (!vlans[vid].members[f.src]) return 5;
    return 0;
  endfunction

  // Octets a verdict adds to CNT_RX_OCTETS, and to CNT_DROP_OCTETS when it drops the frame. A frame
  // that a reset cut is as long as the bytes it delivered, a runt reports no length, and lengths are
  // measured up to rx_length_max.
  int rx_length_max = 65535;

  function longint verdict_octets(alk_frame f);
    int n = f.aborted ? f.delivered : f.len();
    if (n < 64) return 0;
    return (n > rx_length_max) ? rx_length_max : n;
  endfunction

  function bit in_core_reset(realtime t0, realtime t1);
    foreach (core_reset_start[i])
    if (t0 <= core_reset_end[i] && t1 >= core_reset_start[i] - drain_max) return 1;
    return 0;
  endfunction

  // table state a frame sees is whatever was learned after the last core reset before it
  function realtime epoch_start(realtime t);
    realtime start = 0;
    foreach (core_reset_end[i]) if (core_reset_end[i] <= t) start = core_reset_end[i];
    return start;
  endfunction

  // Each returned mask is one table outcome the specification allows for this frame.
  function void lookup_masks(alk_frame f, int vid, output bit [15:0] masks[$]);
    bit [15:0] flood;
    bit [15:0] base;
    bit [15:0] possible[$];
    realtime epoch;
    alk_fdb_history h;
    bit [59:0] k;

    flood = vlans[vid].members;
    masks.delete();
    if (is_link_local(f.da)) begin
      masks.push_back(mgmt_mask);
      return;
    end
    k = key(f.da, vid);
    base = flood;
    epoch = epoch_start(f.start_time);
    if (fdb.exists(k)) begin
      bit static_held = 0;
      h = fdb[k];
      foreach (h.events[i]) begin
        alk_fdb_event e = h.events[i];
        bit [15:0] m;
        if (e.t < epoch) continue;
        m = e.remove ? flood : (e.is_static ? e.mask : (16'd1 << e.port));
        if (e.is_static || e.remove) begin
          if (e.t <= f.start_time) begin
            base = m;
            static_held = e.is_static;
            possible.delete();
          end else if (e.t_early >= 0 && e.t_early < f.start_time + lookup_max) begin
            possible.push_back(m);
          end
        end else if (static_held) begin
          // learning never changes a static entry
        end else if (e.t + learn_max <= f.start_time && e.certain) begin
          base = m;
          possible.delete();
        end else if (e.t + learn_max <= f.start_time) begin
          possible.push_back(m);
        end else if (e.t < f.start_time + lookup_max) begin
          possible.push_back(m);
        end
      end
    end
    if (age_max > 0 && fdb.exists(k)) begin
      realtime touched = last_touch(k, f.start_time);
      bit is_static = 0;
      if (touched >= 0 && touched < age_anchor) touched = age_anchor;
      foreach (fdb[k].events[i])
      if (fdb[k].events[i].t <= f.start_time) is_static = fdb[k].events[i].is_static;
      if (!is_static && touched >= 0) begin
        if (f.start_time - touched > age_max) begin
          base = flood;
          possible.delete();
        end else if (f.start_time - touched > age_min) begin
          possible.push_back(flood);
        end
      end
    end
    masks.push_back(base);
    foreach (possible[i]) begin
      bit known = 0;
      foreach (masks[j]) if (masks[j] == possible[i]) known = 1;
      if (!known) masks.push_back(possible[i]);
    end
  endfunction

  function void explain(alk_frame f);
    bit [59:0] k = key(f.da, frame_vid(f));
    if (!fdb.exists(k)) begin
      $display("  no table history for %012h vid %0d", f.da, frame_vid(f));
      return;
    end
    foreach (fdb[k].events[i]) begin
      alk_fdb_event e = fdb[k].events[i];
      $display("  %012h vid %0d: %s port %0d mask %04h at %.1f ns%s", f.da, frame_vid(f),
               e.remove ? "removed" : (e.is_static ? "static" : "learned"), e.port, e.mask, e.t,
               e.certain ? "" : " (uncertain)");
    end
  endfunction

  function void finish_masks(alk_frame f, int vid, ref bit [15:0] masks[$], ref int reasons[$]);
    bit [15:0] limit = vlans[vid].members & all_ports() & ~(16'd1 << f.src);
    reasons.delete();
    foreach (masks[i]) begin
      masks[i] &= limit;
      reasons.push_back(masks[i] == 0 ? 6 : 0);
    end
  endfunction

  // Learns are recorded in order of frame end. A frame whose own outcome may be a drop gives
  // an uncertain learn, which later lookups treat as both applied and not applied.
  function void learn(alk_frame frames[$]);
    alk_frame order[$];
    order = frames;
    order.sort() with (item.end_time);
    touches.delete();
    foreach (order[i]) begin
      alk_frame f = order[i];
      if (!f.sent || f.len() < f.header_bytes()) continue;
      touches[key(f.da, frame_vid(f))].push_back(f.start_time);
      touches[key(f.sa, frame_vid(f))].push_back(f.start_time);
    end
    foreach (order[i]) begin
      alk_frame f = order[i];
      int vid;
      bit [15:0] masks[$];
      int reasons[$];
      int kept;
      alk_fdb_event e;
      if (!f.sent || basic_reason(f) != 0) continue;
      vid = frame_vid(f);
      if (!vlans[vid].learn || f.sa[40]) continue;
      if (in_core_reset(f.start_time, f.end_time)) continue;
      lookup_masks(f, vid, masks);
      finish_masks(f, vid, masks, reasons);
      kept = 0;
      foreach (masks[j]) if (masks[j] != 0) kept++;
      if (kept == 0) continue;
      e = new();
      e.t = f.end_time;
      e.port = f.src;
      e.certain = (kept == masks.size());
      foreach (storm_start[j]) if (f.end_time >= storm_start[j] && f.end_time <= storm_end[j]) e.certain = 0;

      // a certain refresh from the same port changes no outcome
      begin
        alk_fdb_history h = history(key(f.sa, vid));
        alk_fdb_event   last = null;
        foreach (h.events[j]) if (h.events[j].t <= e.t) last = h.events[j];
        if (last != null && e.certain && last.certain && !last.is_static && !last.remove &&
            last.port == e.port && last.t >= epoch_start(
                e.t
            ))
          continue;
      end
      history(key(f.sa, vid)).add(e);
    end
  endfunction

  function void set_max_len(int port, int value, realtime t);
    max_len_at[port].push_back(t);
    max_len_value[port].push_back(value);
    max_len[port] = value;
  endfunction

  function void set_default_vid(int port, int value, realtime t);
    default_vid_at[port].push_back(t);
    default_vid_value[port].push_back(value);
    default_vid[port] = value;
  endfunction

  function void set_pcp_map(int port, bit [23:0] value, realtime t);
    pcp_map_at[port].push_back(t);
    pcp_map_value[port].push_back(value);
    for (int k = 0; k < 8; k++) pcp_map[port][k] = value[3*k+:3];
  endfunction

  function void set_mgmt_mask(bit [15:0] value, realtime t);
    if (mgmt_mask_at.size() == 0) begin
      mgmt_mask_at.push_back(0.0);
      mgmt_mask_value.push_back(mgmt_mask);
    end
    mgmt_mask_at.push_back(t);
    mgmt_mask_value.push_back(value);
    mgmt_mask = value;
  endfunction

  function void values_of(alk_frame f, realtime at[$], int value[$], int first, ref int values[$]);
    values.delete();
    foreach (at[i]) if (at[i] < f.start_time) first = value[i];
    values.push_back(first);
    foreach (at[i]) if (at[i] >= f.start_time && at[i] < f.end_time + parse_margin) values.push_back(value[i]);
  endfunction

  function void lengths_of(alk_frame f, ref int lengths[$]);
    values_of(f, max_len_at[f.src], max_len_value[f.src], 2000, lengths);
  endfunction

  function void vids_of(alk_frame f, ref int vids[$]);
    values_of(f, default_vid_at[f.src], default_vid_value[f.src], 1, vids);
  endfunction

  function void mgmt_masks_of(alk_frame f, ref int masks[$]);
    values_of(f, mgmt_mask_at, mgmt_mask_value, mgmt_mask, masks);
  endfunction

  // classes that a frame may take from the PCP maps in force while it is parsed
  function void classes_of(alk_frame f, ref int classes[$]);
    int words[$];
    int pcp = frame_pcp(f);
    values_of(f, pcp_map_at[f.src], pcp_map_value[f.src], 24'hFAC688, words);
    classes.delete();
    foreach (words[i]) classes.push_back((words[i] >> (3 * pcp)) & 7);
  endfunction

  function alk_expect predict(alk_frame f);
    alk_expect x;
    int saved_len;
    int saved_vid;
    bit [15:0] saved_mgmt;
    int lengths[$];
    int vids[$];
    int mgmt_masks[$];
    if (max_len_at[f.src].size() == 0 && default_vid_at[f.src].size() == 0 && mgmt_mask_at.size() == 0)
      return predict_one(f);
    lengths_of(f, lengths);
    vids_of(f, vids);
    if (mgmt_mask_at.size() > 0) mgmt_masks_of(f, mgmt_masks);
    else mgmt_masks.push_back(mgmt_mask);
    saved_len = max_len[f.src];
    saved_vid = default_vid[f.src];
    saved_mgmt = mgmt_mask;
    foreach (lengths[i])
      foreach (vids[k])
        foreach (mgmt_masks[m]) begin
          alk_expect y;
          max_len[f.src] = lengths[i];
          default_vid[f.src] = vids[k];
          mgmt_mask = 16'(mgmt_masks[m]);
          y = predict_one(f);
          if (x == null) x = y;
          else
            foreach (y.cand[j]) begin
              x.cand.push_back(y.cand[j]);
              x.reason.push_back(y.reason[j]);
            end
        end
    max_len[f.src] = saved_len;
    default_vid[f.src] = saved_vid;
    mgmt_mask = saved_mgmt;
    return x;
  endfunction

  function alk_expect predict_one(alk_frame f);
    alk_expect x = new();
    int reason;
    int vid;
    x.f = f;
    x.cls = frame_class(f);
    reason = basic_reason(f);
    if (reason != 0) begin
      x.cand.push_back(0);
      x.reason.push_back(reason);
    end else begin
      vid = frame_vid(f);
      lookup_masks(f, vid, x.cand);
      finish_masks(f, vid, x.cand, x.reason);
    end

    if (ibuf_drop.exists(f.id) && x.cand.size() == 1 && x.cand[0] != 0) begin
      x.cand[0]   = 0;
      x.reason[0] = ALK_REASON_IBUF;
    end
    if (whole_drop_allowed.exists(f.id) && x.cand.size() == 1 && x.cand[0] != 0) begin
      x.cand.push_back(0);
      x.reason.push_back(ALK_REASON_IBUF);
    end

    // resets make copies optional
    if (in_core_reset(f.start_time, f.end_time)) x.optional = 16'hFFFF;
    foreach (mac_reset_port[i]) begin
      int p = mac_reset_port[i];
      if (f.start_time <= mac_reset_end[i] + reset_margin && f.start_time >= mac_reset_start[i] - drain_max)
        x.optional[p] = 1;
      if (f.src == p && f.end_time >= mac_reset_start[i] - reset_margin && f.start_time <= mac_reset_end[i])
        x.optional = 16'hFFFF;
    end
    return x;
  endfunction
endclass
