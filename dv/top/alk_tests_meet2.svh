class alk_meet2_tests extends alk_meet_tests;
  localparam int PortStatusInReset = 1;
  localparam int CommitStatusRefused = 1;
  localparam longint FracUnit = 64'd1 << 32;
  localparam longint FracDelta = 64'd1 << 20;
  localparam int MacEntryStatic = 76;
  localparam int MacEntryValid = 77;
  localparam int MacEntryActive = 78;
  localparam bit [31:0] CellsOpen = 32'h04000000;
  localparam bit [31:0] CellsClosed = 32'h00010000;
  localparam real AdmitMargin = 2000.0;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    case (name)
      "meet2_cnt_sel", "meet2_incr", "meet2_commit_mask", "meet2_mac_cfg_reset", "meet2_age_write",
          "meet2_age_delete", "meet2_age_period", "meet2_class_limits", "meet2_max_len", "meet2_default_vid":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    env.axil.stall_max = 0;
    case (name)
      "meet2_cnt_sel": cnt_sel();
      "meet2_incr": increment();
      "meet2_commit_mask": commit_mask();
      "meet2_mac_cfg_reset": mac_cfg_reset();
      "meet2_age_write": age_command(0);
      "meet2_age_delete": age_command(1);
      "meet2_age_period": age_period();
      "meet2_class_limits": class_limits();
      "meet2_max_len": max_len();
      "meet2_default_vid": default_vid();
      default: fail($sformatf("unknown meeting test %s", name));
    endcase
    env.errors += errors;
  endtask

  // 1. CNT_SEL against a CNT_LO read

  function bit [31:0] selection(int group, int index, int counter);
    return (32'(group) << ALK_CNT_SEL_GROUP_SHIFT) | (32'(counter) << ALK_CNT_SEL_COUNTER_SHIFT) | 32'(index);
  endfunction

  // what a CNT_LO read returns for each selection, a selection missing here naming no counter
  bit [31:0] counter_value[bit [31:0]];

  function bit answers(bit [31:0] chosen, bit [31:0] data, bit [1:0] resp, bit [31:0] high);
    if (!counter_value.exists(chosen)) return resp == 2 && data == 0;
    return resp == 0 && data == counter_value[chosen] && high == 0;
  endfunction

  // CNT_SEL holds old_sel, and new_sel is written distance cycles from a CNT_LO read's address handshake.
  // The read must return the counter of old_sel exactly when the write came in the same cycle or later.
  task cnt_sel_trial(bit [31:0] old_sel, bit [31:0] new_sel, int distance, output bit kept_old, output int gap);
    int read_edge;
    int write_edge;
    int read_hs;
    bit [31:0] data;
    bit [31:0] high;
    bit [31:0] readback;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    env.axil.write_ok(ALK_REG_CNT_SEL, old_sel);
    read_edge = env.axil.edge_now() + 12;
    env.axil.timed(1, ALK_REG_CNT_SEL, new_sel, read_edge + distance, 1, ALK_REG_CNT_LO, read_edge, write_edge,
                   write_resp, read_hs, data, read_resp);
    env.axil.read_ok(ALK_REG_CNT_HI, high);
    env.axil.read_ok(ALK_REG_CNT_SEL, readback);
    gap = write_edge - read_hs;
    kept_old = answers(old_sel, data, read_resp, high);
    if (write_resp != 0) fail($sformatf("CNT_SEL write %0d cycles from a CNT_LO read answered %0d", gap, write_resp));
    if (readback != new_sel) fail($sformatf("CNT_SEL reads %08h after a write of %08h", readback, new_sel));
    if (!answers(gap >= 0 ? old_sel : new_sel, data, read_resp, high))
      fail($sformatf("CNT_SEL %08h to %08h written %0d cycles from a CNT_LO read: answered %0d with %08h, high %08h",
                     old_sel, new_sel, gap, read_resp, data, high));
  endtask

  // Ports 0 and 1 receive one and five frames. The write lands from six cycles before the read's address
  // handshake to twelve after it, between two counters and between a counter and no counter.
  task cnt_sel();
    bit [31:0] first = selection(ALK_CNT_GROUP_PORT, 0, 0);
    bit [31:0] second = selection(ALK_CNT_GROUP_PORT, 1, 0);
    bit [31:0] missing = selection(ALK_CNT_GROUP_PORT, 0, 12);
    bit [31:0] pairs[3][2];
    env.teach(1);
    for (int i = 0; i < 4; i++) env.rx[1].send(env.make(1, env.station(0, 0), env.station(1, 0), 64));
    env.drain();
    env.core_cycles(1500);
    counter_value[first] = 1;
    counter_value[second] = 5;
    pairs = '{'{first, second}, '{first, missing}, '{missing, second}};
    foreach (pairs[k]) begin
      real position[$];
      bit outcome[$];
      for (int distance = -6; distance <= 12; distance++) begin
        bit kept_old;
        int gap;
        cnt_sel_trial(pairs[k][0], pairs[k][1], distance, kept_old, gap);
        position.push_back(gap);
        outcome.push_back(kept_old);
      end
      check_crossing(position, outcome, $sformatf("CNT_SEL %08h to %08h against a CNT_LO read", pairs[k][0],
                                                  pairs[k][1]), 1);
    end
  endtask

  // 2. The two words of the clock increment

  // The clock in fractions of a ns, from the nanoseconds of the last TIME_NOW_NS read and its copies.
  task clock_copies(bit [31:0] ns, output longint value);
    bit [31:0] frac;
    bit [31:0] sec_lo;
    bit [31:0] sec_hi;
    env.axil.read_ok(ALK_REG_TIME_NOW_FRAC, frac);
    env.axil.read_ok(ALK_REG_TIME_NOW_SEC_LO, sec_lo);
    env.axil.read_ok(ALK_REG_TIME_NOW_SEC_HI, sec_hi);
    value = ((longint'({sec_hi[15:0], sec_lo}) * NsPerSecond + longint'(ns)) << 32) + longint'(frac);
  endtask

  task clock_at(int at_edge, output longint value, output int handshake);
    bit [31:0] ns;
    env.axil.read_at(ALK_REG_TIME_NOW_NS, at_edge, ns, handshake);
    clock_copies(ns, value);
  endtask

  function int adds_after(int write_edge, int read_edge);
    return (read_edge - write_edge >= 2) ? read_edge - write_edge - 2 : 0;
  endfunction

  // From 1.875 ns the nanosecond word goes up by one and the fraction by 2^-12 ns, written in either order
  // and apart by distance. The clock is read before, and again from one cycle before the second write to
  // three after it. The adds of each new word are found from the advance, since the two steps differ in
  // size, and must follow the rule for each word alone.
  int increment_trials;
  int mixed_adds;

  task increment_trial(bit ns_first, int distance, int read_shift);
    bit [31:0] old_frac = 32'hE0000000;
    bit [31:0] old_ns = 32'd1;
    longint old_incr = (longint'(old_ns) << 32) + longint'(old_frac);
    longint start_value;
    longint end_value;
    longint extra;
    int start_edge;
    int end_edge;
    int first_edge;
    int second_edge;
    int frac_edge;
    int ns_edge;
    longint ns_adds;
    longint frac_adds;
    bit [31:0] ns;
    bit [1:0] write_resp;
    bit [1:0] read_resp;
    string what;

    clock_at(env.axil.edge_now() + 4, start_value, start_edge);
    env.axil.write_at(ns_first ? ALK_REG_TIME_INCR_NS : ALK_REG_TIME_INCR_FRAC,
                      ns_first ? old_ns + 1 : old_frac + 32'(FracDelta), start_edge + 8, first_edge);
    env.axil.timed(1, ns_first ? ALK_REG_TIME_INCR_FRAC : ALK_REG_TIME_INCR_NS,
                   ns_first ? old_frac + 32'(FracDelta) : old_ns + 1, first_edge + distance, 1,
                   ALK_REG_TIME_NOW_NS, first_edge + distance + read_shift, second_edge, write_resp, end_edge,
                   ns, read_resp);
    clock_copies(ns, end_value);
    env.axil.write_ok(ALK_REG_TIME_INCR_NS, old_ns);
    env.axil.write_ok(ALK_REG_TIME_INCR_FRAC, old_frac);
    env.core_cycles(8);

    frac_edge = ns_first ? second_edge : first_edge;
    ns_edge = ns_first ? first_edge : second_edge;
    extra = end_value - start_value - longint'(end_edge - start_edge) * old_incr;
    ns_adds = extra / FracUnit;
    frac_adds = (extra % FracUnit) / FracDelta;
    what = $sformatf("%s written %0d cycles after %s, clock read %0d cycles after the second write",
                     ns_first ? "TIME_INCR_FRAC" : "TIME_INCR_NS", second_edge - first_edge,
                     ns_first ? "TIME_INCR_NS" : "TIME_INCR_FRAC", end_edge - second_edge);
    increment_trials++;
    if (ns_adds != frac_adds) mixed_adds++;
    if (extra < 0 || (extra % FracUnit) % FracDelta != 0)
      fail($sformatf("%s: the clock advanced %0d fractions beyond the old increment, no whole count of the steps",
                     what, extra));
    else if (ns_adds != adds_after(ns_edge, end_edge) || frac_adds != adds_after(frac_edge, end_edge))
      fail($sformatf("%s: %0d adds of the new ns word and %0d of the new fraction, expected %0d and %0d", what,
                     ns_adds, frac_adds, adds_after(ns_edge, end_edge), adds_after(frac_edge, end_edge)));
  endtask

  // The clock is taken back to the ideal one afterwards, so that later checks of time hold.
  task increment();
    realtime read_start;
    longint value;
    int handshake;
    env.teach(1);
    for (int order = 0; order < 2; order++)
      for (int distance = 3; distance <= 8; distance++)
        for (int shift = -1; shift <= 3; shift++) increment_trial(order, distance, shift);
    increment_trial(0, 40, 20);
    increment_trial(1, 40, 20);
    $display("clock increment: %0d trials, %0d with adds of a half-written increment", increment_trials, mixed_adds);
    if (mixed_adds == 0) fail("no trial saw the half-written increment");
    read_start = $realtime;
    clock_at(0, value, handshake);
    env.ptp.start(read_start, real'(value >>> 32), env.ptp.rate_at(read_start));
  endtask

  // 3. COMMIT_MASK against a pending commit

  function bit [31:0] mask_of(int s);
    return (s < 2) ? (32'd1 << s) : (32'd1 << (16 + s - 2));
  endfunction

  function alk_list_config open_list(longint cycle);
    alk_list_config c = new();
    c.base = 0;
    c.cycle = cycle;
    c.ext = 0;
    c.admin_states = 8'hFF;
    void'(c.add(cycle));
    return c;
  endfunction

  // The gate lists of ports 0 and 1 take turns. Each trial commits the mask in the register and writes the
  // other schedule's mask close to the commit, before or after it. The schedule that the earlier of the two
  // writes names must take the commit alone, and the mask must read back as written.
  task commit_mask();
    int distances[$] = '{-4, -3, 2, 3, 4, 2000};
    bit committed[int];
    int held = 2;
    env.teach(1);
    env.axil.write_ok(ALK_REG_COMMIT_MASK, mask_of(held));
    foreach (distances[k]) begin
      alk_list_config lists[int];
      alk_list_config taken[int];
      longint change_times[int];
      int other = 5 - held;
      int commit_edge;
      int mask_edge;
      int target;
      int chosen;
      bit [31:0] status;
      bit [31:0] readback;
      longint current_time;
      lists[2] = open_list(2000 + 40 * k);
      lists[3] = open_list(2500 + 40 * k);
      program_schedule(2, lists[2]);
      program_schedule(3, lists[3]);
      target = env.axil.edge_now() + 20;
      if (distances[k] < 0) begin
        env.axil.write_at(ALK_REG_COMMIT_MASK, mask_of(other), target, mask_edge);
        env.axil.write_at(ALK_REG_COMMIT_CTRL, 1, mask_edge - distances[k], commit_edge);
      end else begin
        env.axil.write_at(ALK_REG_COMMIT_CTRL, 1, target, commit_edge);
        env.axil.write_at(ALK_REG_COMMIT_MASK, mask_of(other), commit_edge + distances[k], mask_edge);
      end
      chosen = (mask_edge < commit_edge) ? other : held;
      env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
      env.axil.read_ok(ALK_REG_COMMIT_MASK, readback);
      if (readback != mask_of(other))
        fail($sformatf("COMMIT_MASK reads %08h after a write of %08h", readback, mask_of(other)));
      if (status[CommitStatusRefused]) begin
        fail($sformatf("commit with the mask written %0d cycles from it refused", mask_edge - commit_edge));
        continue;
      end
      read64(ALK_REG_COMMIT_TIME_LO, current_time);
      taken[chosen] = lists[chosen];
      model.commit(taken, current_time, change_times);
      wait_change(taken);
      committed[chosen] = 1;
      if (committed.exists(5 - chosen)) begin
        check_oper(5 - chosen);
      end else begin
        bit [31:0] word;
        env.axil.read_ok(block_reg(5 - chosen, ALK_REG_SCH_STATUS), word);
        if (word[1:0] != 0) fail($sformatf("schedule %0d SCHED_STATUS %0h without a commit of its own", 5 - chosen, word));
      end
      $display("commit mask written %0d cycles from the commit: schedule %0d took it", mask_edge - commit_edge,
               chosen);
      held = other;
    end
  endtask

  // 4. PORT_MAC_CFG while the port is in reset

  // Class 5 frames from port 0 to port 2, which must all leave on the channel of the value.
  task frames_on_channel(bit [31:0] config_value, string when);
    alk_frame sent[$];
    int expected = (config_value[0] && config_value[6]) ? 1 : 0;
    int found = 0;
    for (int i = 0; i < 3; i++) begin
      sent.push_back(env.make(0, env.station(2, 0), env.station(0, 0), 128, 1, 1, 5));
      env.rx[0].send(sent[i]);
    end
    for (int wait_round = 0; wait_round < 400 && found < 3; wait_round++) begin
      env.core_cycles(100);
      found = 0;
      foreach (env.tx[2].frames[i]) begin
        int unsigned id = alk_frame::tag_of(env.tx[2].frames[i].data);
        foreach (sent[j]) if (sent[j].id == id) found++;
      end
    end
    if (found < 3) fail($sformatf("%s: %0d of 3 class 5 frames left port 2", when, found));
    foreach (env.tx[2].frames[i]) begin
      alk_capture c = env.tx[2].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      foreach (sent[j])
        if (sent[j].id == id && c.channel != expected)
          fail($sformatf("%s: class 5 frame on channel %0d with PORT_MAC_CFG %03h", when, c.channel, config_value));
    end
  endtask

  // A write of PORT_MAC_CFG of port 2 placed at an edge and paired with a PORT_STATUS read of its cycle.
  task config_at(bit [31:0] value, int at_edge, output int write_edge, output bit in_reset);
    int read_edge;
    int sampled;
    bit [31:0] status;
    bit [31:0] readback;
    bit [1:0] resp;
    bit [1:0] read_resp;
    env.axil.timed(1, env.port_reg(2, ALK_REG_PORT_MAC_CFG), value, at_edge, 1, env.port_reg(2, ALK_REG_PORT_STATUS),
                   at_edge, write_edge, resp, read_edge, status, read_resp);
    if (write_edge != read_edge) fail("a PORT_MAC_CFG write and its PORT_STATUS read were not taken in one cycle");
    in_reset = status[PortStatusInReset];
    env.axil.read_at(env.port_reg(2, ALK_REG_PORT_MAC_CFG), write_edge + 1, readback, sampled);
    if (readback != value)
      fail($sformatf("PORT_MAC_CFG reads %03h %0d cycles after a write of %03h", readback, sampled - write_edge, value));
    env.axil.read_ok(env.port_reg(2, ALK_REG_PORT_STATUS), status);
    if (!status[PortStatusCfgBusy]) fail($sformatf("CFG_BUSY clear right after a write of %03h", value));
  endtask

  // Port 2 is held in reset by its MAC domain for 12 of its cycles. One value is written in the reset, and
  // a second one mark cycles after the MAC reset ends. The second value must reach the MAC domain.
  task reset_trial(int mark, bit [31:0] first, bit [31:0] second, output bit in_reset, output int relative);
    int write_edge;
    int idle_edge;
    bit first_in_reset;
    env.rx[2].reset_request = 12;
    // the core half enters reset after the drain, up to 21 core cycles into the MAC reset
    env.mac_cycles(2, 8);
    config_at(first, 0, write_edge, first_in_reset);
    if (!first_in_reset) fail("a write during the MAC reset read IN_RESET clear");
    while (env.rx[2].in_reset) env.mac_cycles(2, 1);
    env.model.mac_reset(2, env.rx[2].reset_start, env.rx[2].reset_end);
    config_at(second, edge_of(env.rx[2].reset_end) + mark, write_edge, in_reset);
    relative = write_edge - edge_of(env.rx[2].reset_end);
    wait_cfg_idle(idle_edge);
    frames_on_channel(second, $sformatf("value written %0d cycles after the MAC reset ended, IN_RESET %0d",
                                        relative, in_reset));
  endtask

  // The trials find by halving where IN_RESET falls after the end of the MAC reset, and then write the
  // second value in each cycle around that point.
  task mac_cfg_reset();
    bit [31:0] preempt_value = 32'h200 | (32'd1 << 6) | 32'd1;
    bit [31:0] express_value = 32'h200;
    bit [31:0] current = express_value;
    real position[$];
    bit outcome[$];
    int low = 20;
    int high = 84;
    bit in_reset;
    int relative;
    env.teach(1);
    env.tx[2].preempt_enable = 1;
    env.check_counters = 0;
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      bit [31:0] second = (current == preempt_value) ? express_value : preempt_value;
      reset_trial(middle, current, second, in_reset, relative);
      current = second;
      position.push_back(relative);
      outcome.push_back(!in_reset);
      if (in_reset) low = middle;
      else high = middle;
    end
    for (int mark = low - 2; mark <= high + 2; mark++) begin
      bit [31:0] second = (current == preempt_value) ? express_value : preempt_value;
      reset_trial(mark, current, second, in_reset, relative);
      current = second;
      position.push_back(relative);
      outcome.push_back(!in_reset);
    end
    check_crossing(position, outcome, "PORT_MAC_CFG against the end of a port reset", 0);
    env.drain();
  endtask

  // 5. MAC table commands against an aging visit of the same set

  function bit [127:0] dynamic_entry(bit [47:0] mac, bit [15:0] mask, bit active);
    bit [127:0] data = mac_key(mac, 1);
    data[75:60] = mask;
    data[MacEntryValid] = 1;
    data[MacEntryActive] = active;
    return data;
  endfunction

  task plant(int index, bit [127:0] data);
    int code;
    int result_index;
    env.table_command(TableMac, OpWrite, index, data, code, result_index);
    if (code != CodeOk) fail($sformatf("write of MAC table index %0d answered %0d", index, code));
  endtask

  // The entry is planted inactive and its removal observed, which gives the edge of its set's visit. It is
  // planted again, and the command is placed offset cycles from the next removal edge. A WRITE by index
  // gives it a new mask with ACTIVE set, a DELETE removes the key. Whichever went second sees the result
  // of the first: CNT_AGE counts the removal exactly when the visit came first, and then the WRITE leaves
  // ACTIVE set and the DELETE finds nothing.
  task age_command_trial(bit delete_key, bit [47:0] mac, int index, int offset, output bit visit_first,
                         output real position);
    bit [127:0] inactive = dynamic_entry(mac, 16'h0002, 0);
    bit [127:0] active = dynamic_entry(mac, 16'h0004, 1);
    bit [127:0] entry;
    bit [31:0] status;
    bit removed;
    int command_edge;
    int code;
    int result_index;
    int handshake;
    longint count;
    string what;
    plant(index, inactive);
    wait_removal(3 * visit_period, removed);
    if (!removed) fail("a planted inactive entry was not aged out");
    plant(index, inactive);
    load_shadow(delete_key ? mac_key(mac, 1) : active, index);
    env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(delete_key ? OpDelete : OpWrite), 4'(TableMac)},
                      removal_edge + visit_period + offset, command_edge);
    wait_table(status);
    env.core_cycles(300);
    read_aged(count, handshake);
    visit_first = (count > aged_count);
    if (count > aged_count + 1) fail($sformatf("CNT_AGE counted %0d removals of one entry", count - aged_count));
    aged_count = count;
    position = command_edge - (removal_edge + visit_period);
    what = $sformatf("%s %0.0f cycles from the visit", delete_key ? "DELETE" : "WRITE by index", position);
    if (!delete_key) begin
      if (status[3:2] != CodeOk) fail($sformatf("%s answered %0d", what, status[3:2]));
      table_read(TableMac, OpRead, index, 0, code, result_index, entry);
      if (entry[MacEntryValid] != 1 || entry[59:0] != active[59:0] || entry[75:60] != 16'h0004 ||
          entry[MacEntryStatic])
        fail($sformatf("%s: entry %032h left, the written one expected", what, entry));
      else if (entry[MacEntryActive] != visit_first)
        fail($sformatf("%s: ACTIVE %0d with the removal %s", what, entry[MacEntryActive],
                       visit_first ? "counted" : "not counted"));
    end else begin
      bit present;
      bit [15:0] mask;
      bit is_static;
      int found;
      int copies;
      if (status[3:2] != (visit_first ? CodeNotFound : CodeOk))
        fail($sformatf("%s answered %0d with the removal %s", what, status[3:2],
                       visit_first ? "counted" : "not counted"));
      key_state(mac, present, mask, is_static, found, copies);
      if (present) fail($sformatf("%s: key still present", what));
    end
  endtask

  task age_command(bit delete_key);
    bit [47:0] mac = new_key();
    int index;
    int low = -60;
    int high = 20;
    real position[$];
    bit outcome[$];
    bit visit_first;
    real at;
    age_setup();

    // the key in its own set for a DELETE, anywhere for a WRITE by index
    if (delete_key) begin
      int code;
      int way;
      env.table_command(TableMac, OpInsert, 0, dynamic_entry(mac, 16'h0002, 1), code, index);
      env.table_command(TableMac, OpDelete, 0, mac_key(mac, 1), code, way);
    end else begin
      index = (300 << 2) | 3;
    end

    age_command_trial(delete_key, mac, index, low, visit_first, at);
    position.push_back(at);
    outcome.push_back(visit_first);
    age_command_trial(delete_key, mac, index, high, visit_first, at);
    position.push_back(at);
    outcome.push_back(visit_first);
    while (high - low > 2) begin
      int middle = (low + high) / 2;
      age_command_trial(delete_key, mac, index, middle, visit_first, at);
      position.push_back(at);
      outcome.push_back(visit_first);
      if (visit_first) high = middle;
      else low = middle;
    end
    for (int offset = low - 3; offset <= high + 3; offset++) begin
      age_command_trial(delete_key, mac, index, offset, visit_first, at);
      position.push_back(at);
      outcome.push_back(visit_first);
    end
    check_crossing(position, outcome, delete_key ? "DELETE against an aging visit" :
                   "WRITE by index against an aging visit", 0);
    env.drain();
  endtask

  // 6. AGE_PERIOD and AGE_EN while aging runs

  // trials of AGE_PERIOD and AGE_EN changes, and the intervals of the first that failed
  int period_trials;
  int period_missed;
  string missed_intervals = "none";

  // Each CNT_AGE read that counts more, with the edge of its handshake.
  task removals(int count, int limit_cycles, ref int edges[$]);
    longint value;
    int handshake;
    int deadline = env.axil.edge_now() + limit_cycles;
    edges.delete();
    while (edges.size() < count && env.axil.edge_now() < deadline) begin
      read_aged(value, handshake);
      while (value > aged_count) begin
        aged_count++;
        edges.push_back(handshake);
      end
    end
    if (edges.size() < count) fail($sformatf("%0d of %0d planted entries aged out", edges.size(), count));
  endtask

  function int set_index(int set);
    return ((set % 1024) << 2) | 2;
  endfunction

  // One trial: four sets that the sweep reaches in turn are planted with inactive entries, the first some
  // way ahead of it. Aging runs with the old interval. Near the visit after the first planted set,
  // AGE_PERIOD is written for the new interval, or AGE_EN is cleared for held cycles. The removals show
  // the next three intervals. The reads that see them lag the visits by up to a read, so each interval is
  // judged within slack.
  task period_trial(int old_interval, int new_interval, int held, int offset, inout int sweep_set, inout int sweep_edge,
                    inout int unsigned key);
    localparam int Slack = 10;
    int errors_before = errors;
    int next_set;
    int edges[$];
    int rest[$];
    int interval[3];
    int write_edge;
    int changed_edge;
    int total;
    string what;
    period_trials++;
    env.axil.write_ok(ALK_REG_AGE_PERIOD, 1024 * old_interval);
    next_set = sweep_set + (env.axil.edge_now() - sweep_edge) / 16 + 800 / old_interval + 2;
    for (int k = 0; k < 4; k++) begin
      plant(set_index(next_set + k), dynamic_entry(48'h02_00_D2_00_00_00 + key, 16'h0002, 0));
      key++;
    end
    removals(1, 1024 * 64, edges);
    if (edges.size() < 1) begin
      period_missed++;
      return;
    end
    if (held > 0) begin
      env.axil.write_at(ALK_REG_CTRL, 0, edges[0] + old_interval + offset, write_edge);
      env.axil.write_at(ALK_REG_CTRL, 1, write_edge + held, changed_edge);
      held = changed_edge - write_edge;
    end else begin
      env.axil.write_at(ALK_REG_AGE_PERIOD, 1024 * new_interval, edges[0] + old_interval + offset, write_edge);
    end
    removals(3, 4 * (old_interval + new_interval) + held + 200, rest);
    if (rest.size() < 3) begin
      period_missed++;
      return;
    end
    interval[0] = rest[0] - edges[0];
    interval[1] = rest[1] - rest[0];
    interval[2] = rest[2] - rest[1];
    total = interval[0] + interval[1] + interval[2];
    sweep_set = next_set + 3;
    sweep_edge = rest[2];
    what = $sformatf("%s %0d cycles after a removal seen, intervals %0d, %0d and %0d",
                     (held > 0) ? $sformatf("AGE_EN cleared for %0d cycles", held) :
                     $sformatf("AGE_PERIOD for %0d cycles written over %0d", new_interval, old_interval),
                     write_edge - edges[0], interval[0], interval[1], interval[2]);
    $display("aging settings: %s", what);
    if (held > 0) begin
      if (total < 3 * old_interval + held - Slack || total > 3 * old_interval + held + Slack ||
          interval[2] < old_interval - Slack || interval[2] > old_interval + Slack)
        fail($sformatf("%s: not the three intervals of %0d cycles and the hold", what, old_interval));
    end else begin
      int shorter = (old_interval < new_interval) ? old_interval : new_interval;
      int longer = (old_interval < new_interval) ? new_interval : old_interval;
      if (interval[0] < shorter - Slack || interval[0] > longer + Slack ||
          interval[1] < shorter - Slack || interval[1] > longer + Slack)
        fail($sformatf("%s: an interval outside %0d to %0d", what, shorter, longer));
      if (interval[2] < new_interval - Slack || interval[2] > new_interval + Slack)
        fail($sformatf("%s: the third interval is not the new one", what));
      if ((interval[0] < old_interval - Slack || interval[0] > old_interval + Slack) &&
          (interval[1] < new_interval - Slack || interval[1] > new_interval + Slack))
        fail($sformatf("%s: the interval after the one running at the write is not the new one", what));
    end
    if (errors != errors_before) begin
      period_missed++;
      if (missed_intervals == "none")
        missed_intervals = $sformatf("%0d,%0d,%0d", interval[0], interval[1], interval[2]);
    end
  endtask

  // Intervals of 64 and 32 cycles. The sweep position is found first from one planted set.
  task age_period();
    int edges[$];
    int sweep_set = 0;
    int sweep_edge;
    int unsigned key = 0;
    // no station is learned, so that every removal counted is one of the planted entries
    env.axil.write_ok(ALK_REG_AGE_PERIOD, 1024 * 64);
    env.model.set_age_period(1024 * 64, 1, $realtime);
    begin
      int handshake;
      read_aged(aged_count, handshake);
    end
    plant(set_index(0), dynamic_entry(48'h02_00_D2_00_FF_00, 16'h0002, 0));
    removals(1, 1024 * 64 * 2, edges);
    if (edges.size() < 1) return;
    sweep_edge = edges[0];
    for (int offset = -4; offset <= 4; offset++) period_trial(64, 32, 0, offset, sweep_set, sweep_edge, key);
    for (int offset = -4; offset <= 4; offset++) period_trial(32, 64, 0, offset, sweep_set, sweep_edge, key);
    for (int offset = -6; offset <= 6; offset += 3) period_trial(64, 64, 100, offset, sweep_set, sweep_edge, key);
    env.axil.write_ok(ALK_REG_AGE_PERIOD, 32'h04A81800);
    env.model.set_age_period(32'h04A81800, 1, $realtime);
    env.miss_fields = $sformatf("trials=%0d missed=%0d intervals=%s", period_trials, period_missed, missed_intervals);

    // stations are learned only now, so that their aging never counts as a planted entry's removal
    env.teach(1);
  endtask

  // 7. Class limits during admission

  // A 128-byte frame of class 0 (two cells) from port 0 to port 2, with a class 0 maximum of one cell or
  // 1,024 cells and no minimum, so that the maximum alone decides it. The write lands offset ns after the
  // frame's last beat (ahead of it when negative).
  task limit_trial(bit opening, real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 128);
    bit [31:0] old_value = opening ? CellsClosed : CellsOpen;
    bit [31:0] new_value = opening ? CellsOpen : CellsClosed;
    real last_beat_at;
    int target;
    int write_edge;
    bit forwarded = 0;
    env.axil.write_ok(ALK_REG_CLASS_CELLS, old_value);
    env.core_cycles(20);
    target = env.axil.edge_now() + 2000;
    last_beat_at = env.axil.edge_time(target) - offset;
    fork
      send_first_beat_at(0, f, last_beat_at - 15 * env.mac_period[0]);
    join_none
    env.axil.write_at(ALK_REG_CLASS_CELLS, new_value, target, write_edge);
    wait_sent(f);
    env.drain(1500.0);
    foreach (env.tx[2].frames[i]) if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) forwarded = 1;
    took_new = (forwarded == opening);
    position = env.axil.edge_time(write_edge + 1) - f.end_time;
    if (!forwarded) env.model.ibuf_drop[f.id] = 1;
    if (position < 0.0 && !took_new)
      fail($sformatf("frame ending %.1f ns after a class limit write took effect was admitted by the old limit",
                     -position));
    if (position >= AdmitMargin && took_new)
      fail($sformatf("frame ending %.1f ns before a class limit write was admitted by the new limit", position));
  endtask

  task class_limits();
    env.teach(1);
    for (int direction = 0; direction < 2; direction++) begin
      real position[$];
      bit outcome[$];
      real low = 1.0e9;
      real high = -1.0e9;
      bit took_new;
      real at;
      for (real offset = -300.0; offset <= 2700.0; offset += (offset < 900.0) ? 300.0 : 1800.0) begin
        limit_trial(direction, offset, took_new, at);
        position.push_back(-at);
        outcome.push_back(took_new);
        if (took_new && offset > high) high = offset;
        if (!took_new && offset < low) low = offset;
      end
      for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
        limit_trial(direction, offset, took_new, at);
        position.push_back(-at);
        outcome.push_back(took_new);
      end
      if (low < 1.0e8 && high > -1.0e8) begin
        real lo = high;
        real hi = low;
        while (hi - lo > 2.0) begin
          real middle = (lo + hi) / 2.0;
          limit_trial(direction, middle, took_new, at);
          position.push_back(-at);
          outcome.push_back(took_new);
          if (took_new) lo = middle;
          else hi = middle;
        end
        for (real offset = lo - 4.0; offset <= hi + 4.0; offset += 1.0) begin
          limit_trial(direction, offset, took_new, at);
          position.push_back(-at);
          outcome.push_back(took_new);
        end
      end
      check_crossing(position, outcome, $sformatf("class maximum %s against admission",
                                                  direction ? "raised" : "lowered"), 0);
    end
    env.axil.write_ok(ALK_REG_CLASS_CELLS, 32'h04000020);
    env.drain();
  endtask

  // 8. PORT_MAX_LEN while a frame of the port is received

  // A 1,500-byte frame from port 0 to port 2, with a maximum length of 1,000 or 2,000 bytes before and after
  // the write. The write takes effect offset ns after the frame's first beat (before it when negative).
  // The lengths the model allows the frame decide whether it may leave.
  task length_trial(bit raising, real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 1500);
    int old_value = raising ? 1000 : 2000;
    int new_value = raising ? 2000 : 1000;
    int target;
    int write_edge;
    int lengths[$];
    bit may_leave = 0;
    bit may_stay = 0;
    real effect;
    bit forwarded = 0;
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_MAX_LEN), old_value);
    env.model.set_max_len(0, old_value, $realtime);
    env.core_cycles(20);
    target = env.axil.edge_now() + 1400;
    fork
      send_first_beat_at(0, f, env.axil.edge_time(target) - offset);
    join_none
    env.axil.write_at(env.port_reg(0, ALK_REG_PORT_MAX_LEN), new_value, target, write_edge);
    effect = env.axil.edge_time(write_edge + 1);
    env.model.set_max_len(0, new_value, effect);
    wait_sent(f);
    env.drain(4000.0);
    foreach (env.tx[2].frames[i]) if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) forwarded = 1;
    took_new = (forwarded == raising);
    position = f.start_time - effect;
    env.model.lengths_of(f, lengths);
    foreach (lengths[i]) begin
      if (lengths[i] >= f.len()) may_leave = 1;
      else may_stay = 1;
    end
    if ((forwarded && !may_leave) || (!forwarded && !may_stay))
      fail($sformatf("frame starting %.1f ns from a write of PORT_MAX_LEN %0d over %0d: %s", position, new_value,
                     old_value, forwarded ? "forwarded" : "dropped"));
  endtask

  task max_len();
    env.teach(1);
    for (int direction = 0; direction < 2; direction++) begin
      real position[$];
      bit outcome[$];
      bit took_new;
      real at;
      for (real offset = -400.0; offset <= 1800.0; offset += 200.0) begin
        length_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
        length_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      check_crossing(position, outcome, $sformatf("PORT_MAX_LEN %s against a frame", direction ? "raised" :
                                                  "lowered"), 0);
    end
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_MAX_LEN), 2000);
    env.model.set_max_len(0, 2000, $realtime);
    env.drain();
  endtask

  // 9. PORT_VLAN while a frame of the port is received

  // An untagged 512-byte frame from port 0 to a station of port 2 learned in VLAN 1. VLAN 100 has ports 0
  // and 3 only, so with a default VID of 100 the frame floods to port 3 and with 1 it leaves on port 2.
  // The write takes effect offset ns after the frame's first beat.
  task vid_trial(bit to_vlan, real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 512);
    int old_value = to_vlan ? 1 : 100;
    int new_value = to_vlan ? 100 : 1;
    int target;
    int write_edge;
    int vids[$];
    bit [15:0] seen = 0;
    bit [15:0] allowed = 0;
    real effect;
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_VLAN), old_value);
    env.model.set_default_vid(0, old_value, $realtime);
    env.core_cycles(20);
    target = env.axil.edge_now() + 1000;
    fork
      send_first_beat_at(0, f, env.axil.edge_time(target) - offset);
    join_none
    env.axil.write_at(env.port_reg(0, ALK_REG_PORT_VLAN), new_value, target, write_edge);
    effect = env.axil.edge_time(write_edge + 1);
    env.model.set_default_vid(0, new_value, effect);
    wait_sent(f);
    env.drain(2000.0);
    foreach (env.tx[p]) foreach (env.tx[p].frames[i]) if (alk_frame::tag_of(env.tx[p].frames[i].data) == f.id) seen[p] = 1;
    env.model.vids_of(f, vids);
    foreach (vids[i]) allowed |= (vids[i] == 100) ? 16'h0008 : 16'h0004;
    took_new = (seen == (to_vlan ? 16'h0008 : 16'h0004));
    position = f.start_time - effect;
    if ((seen != 16'h0004 && seen != 16'h0008) || (seen & ~allowed) != 0)
      fail($sformatf("frame starting %.1f ns from a write of default VID %0d over %0d left on %04h, allowed %04h",
                     position, new_value, old_value, seen, allowed));
  endtask

  task default_vid();
    env.teach(1);
    env.vlan_write(100, 1, 16'h0009, 1);
    for (int direction = 0; direction < 2; direction++) begin
      real position[$];
      bit outcome[$];
      bit took_new;
      real at;
      for (real offset = -400.0; offset <= 1000.0; offset += 200.0) begin
        vid_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
        vid_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      check_crossing(position, outcome, $sformatf("default VID %s against a frame", direction ? "set to 100" :
                                                  "set back to 1"), 0);
    end
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_VLAN), 1);
    env.model.set_default_vid(0, 1, $realtime);
    env.drain();
  endtask
endclass
