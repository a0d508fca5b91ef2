// Software requests that meet on one register, table entry or resource, placed on given core clock
// edges, each judged by the rule of the interface specification's Concurrent requests table.
class alk_meet_tests extends alk_collide_tests;
  localparam real CorePeriod = 1.875;
  localparam int TblShadowRefused = 6;
  localparam int CodeRefusedWrite = 3;
  localparam int StepStatusPending = 0;
  localparam int StepStatusSetRefused = 9;
  localparam int PortStatusCfgBusy = 0;
  localparam longint SetLead = 32768;
  localparam longint NsPerSecond = 1000000000;
  localparam bit [15:0] RegTsPopRx0 = 16'h0080;
  localparam int AgePeriod = 2048;
  localparam int AgeInterval = 2;

  // keys and stations of these tests
  int next_key;
  bit [47:0] far_station;
  bit [47:0] hit_station;

  // aging: the last observed removal of the test key, and the visit period of its set
  int removal_edge;
  int visit_period;
  longint aged_count;

  function new(alk_env env);
    super.new(env);
    far_station = {8'h02, 8'h00, 8'hD0, 8'h00, 8'h01, 8'h07};
    hit_station = {8'h02, 8'h00, 8'hD0, 8'h00, 8'h02, 8'h07};
  endfunction

  static function bit known(string name);
    case (name)
      "meet_shadow", "meet_learn_delete", "meet_learn_write", "meet_counter_clear", "meet_ts_pop",
          "meet_ts_full", "meet_set_step", "meet_set_set", "meet_mac_cfg", "meet_age_learn", "meet_age_hit":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    env.axil.stall_max = 0;
    case (name)
      "meet_shadow": shadow();
      "meet_learn_delete": learn_meet(0);
      "meet_learn_write": learn_meet(1);
      "meet_counter_clear": counter_meet();
      "meet_ts_pop": ts_pop(frames > 0 ? frames : 34);
      "meet_ts_full": ts_full(frames > 0 ? frames : 17);
      "meet_set_step": set_step();
      "meet_set_set": set_set();
      "meet_mac_cfg": mac_cfg();
      "meet_age_learn": age_meet(0);
      "meet_age_hit": age_meet(1);
      default: fail($sformatf("unknown meeting test %s", name));
    endcase
    env.errors += errors;
  endtask

  // common steps

  function int edge_of(realtime t);
    return int'($floor((t - CorePeriod / 2.0) / CorePeriod + 0.001));
  endfunction

  function bit [47:0] new_key();
    next_key++;
    return {8'h02, 8'h00, 8'hD1, 8'h00, 8'(next_key >> 8), 8'(next_key)};
  endfunction

  task load_shadow(bit [127:0] data, int index);
    for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
    env.axil.write_ok(ALK_REG_TBL_INDEX, index);
  endtask

  task wait_table(output bit [31:0] status);
    bit ok = 0;
    for (int i = 0; i < 400 && !ok; i++) begin
      env.axil.read_ok(ALK_REG_TBL_STATUS, status);
      ok = !status[ALK_TBL_STATUS_BUSY] && status[ALK_TBL_STATUS_DONE];
    end
    if (!ok) fail($sformatf("table command did not complete, status %08h", status));
  endtask

  // The frame is queued one and a half MAC cycles ahead, so that its first beat is accepted within half
  // a MAC cycle of t when the port is idle.
  task send_first_beat_at(int port, alk_frame f, real t);
    real lead = t - 1.5 * env.mac_period[port] - $realtime;
    if (lead > 0.0) #(lead);
    env.rx[port].send(f);
  endtask

  task wait_sent(alk_frame f);
    for (int i = 0; i < 20000 && !f.sent; i++) env.core_cycles(8);
    if (!f.sent) fail($sformatf("frame %0d was never taken by its port", f.id));
  endtask

  // Outcome 0 is expected at small positions and 1 at large ones. Both must be seen, so that the sweep
  // crossed the meeting. With strict set, no outcome 0 may lie beyond the first outcome 1.
  function void check_crossing(real position[$], bit outcome[$], string what, bit strict);
    real last_zero = -1.0e18;
    real first_one = 1.0e18;
    int zeros = 0;
    int ones = 0;
    foreach (position[i]) begin
      if (outcome[i]) begin
        ones++;
        if (position[i] < first_one) first_one = position[i];
      end else begin
        zeros++;
        if (position[i] > last_zero) last_zero = position[i];
      end
    end
    $display("%s: %0d and %0d trials of the two outcomes, first kind up to %.2f, second from %.2f", what, zeros,
             ones, last_zero, first_one);
    if (zeros == 0 || ones == 0) fail($sformatf("%s: the sweep did not cross the meeting", what));
    else if (strict && last_zero > first_one)
      fail($sformatf("%s: the outcomes overlap between %.2f and %.2f", what, first_one, last_zero));
  endfunction

  // The key on VLAN 1 by LOOKUP, with the number of ways of its set that hold it.
  task key_state(bit [47:0] mac, output bit present, output bit [15:0] mask, output bit is_static,
                 output int index, output int copies);
    int code;
    bit [127:0] entry;
    table_read(TableMac, OpLookup, 0, mac_key(mac, 1), code, index, entry);
    present = (code == CodeOk);
    mask = entry[75:60];
    is_static = entry[76];
    copies = 0;
    if (present) copies_in_set(index, mac_key(mac, 1), copies);
  endtask

  // 1. Shadow registers while a table command is busy

  // A READ or a WRITE of VLAN 100 is started, and a write of TBL_DATA0 or TBL_INDEX follows it one cycle
  // later in each trial until the writes have been taken three times. Each shadow write is paired with a
  // TBL_STATUS read that samples the cycle in which the write takes effect, which tells whether the engine
  // was busy in that cycle.
  task shadow();
    env.teach(1);
    env.vlan_write(100, 1, 16'h0005, 1);
    for (int kind = 0; kind < 4; kind++) shadow_sweep(kind);
  endtask

  task shadow_sweep(int kind);
    bit is_write = (kind >= 2);
    bit [15:0] target = (kind % 2 == 0) ? ALK_REG_TBL_DATA0 : ALK_REG_TBL_INDEX;
    string what = $sformatf("%s during a %s", (kind % 2 == 0) ? "TBL_DATA0" : "TBL_INDEX", is_write ? "WRITE" : "READ");
    bit [31:0] held = {14'd0, 1'b1, 1'b1, 16'h0005};
    real position[$];
    bit outcome[$];
    int taken_run = 0;
    int closest = 1 << 30;
    int unpaired = 0;
    int last_busy = -1;
    int first_free = 1 << 30;

    if (is_write) begin
      int code;
      int result_index;
      bit [31:0] word;
      env.table_command(TableVlan, OpRead, 100, 0, code, result_index);
      env.axil.read_ok(ALK_REG_TBL_DATA0, word);
      held = word;
    end
    for (int delay = 1; delay < 300 && taken_run < 3; delay++) begin
      bit [127:0] data = 0;
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] final_status;
      bit [31:0] readback;
      bit [31:0] irq;
      bit [1:0] resp;
      bit [1:0] read_resp;
      int command_edge;
      int write_edge;
      int read_edge;
      int distance;
      bit busy;

      if (is_write) data = {110'd0, 1'b1, 1'b1, 16'(1 + delay % 15)};
      else data[31:0] = 32'hA5A50000 | delay;
      load_shadow(data, 100);
      env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(is_write ? OpWrite : OpRead), 4'(TableVlan)}, 0, command_edge);
      value = (kind % 2 == 0) ? (32'hC0DE0000 | delay) : (32'd300 + delay);
      env.axil.timed(1, target, value, command_edge + delay, 1, ALK_REG_TBL_STATUS, command_edge + delay, write_edge,
                     resp, read_edge, status, read_resp);
      wait_table(final_status);
      env.axil.read_ok(target, readback);
      env.axil.read_ok(ALK_REG_IRQ_STATUS, irq);
      if (irq[IrqTableRefused]) env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'd1 << IrqTableRefused);
      if (write_edge != read_edge) begin
        unpaired++;
        continue;
      end
      distance = write_edge - command_edge;
      busy = status[ALK_TBL_STATUS_BUSY];
      if (distance < closest) closest = distance;
      if (resp != 0) fail($sformatf("%s %0d cycles after the command: answered %0d", what, distance, resp));
      if (final_status[3:2] != CodeOk)
        fail($sformatf("%s %0d cycles after the command: the command answered %0d", what, distance, final_status[3:2]));

      if (busy) begin
        bit [31:0] kept = (kind % 2 == 1) ? 32'd100 : (is_write ? data[31:0] : held);
        taken_run = 0;
        if (distance > last_busy) last_busy = distance;
        if (readback != kept)
          fail($sformatf("%s %0d cycles after the command, while busy: register reads %08h, expected %08h", what,
                         distance, readback, kept));
        if (!final_status[TblShadowRefused])
          fail($sformatf("%s %0d cycles after the command, while busy: TBL_STATUS %08h without SHADOW_REFUSED", what,
                         distance, final_status));
        if (!irq[IrqTableRefused])
          fail($sformatf("%s %0d cycles after the command, while busy: IRQ_STATUS %08h without TBL_REFUSED", what,
                         distance, irq));
      end else begin
        taken_run++;
        if (distance < first_free) first_free = distance;
        if (readback != value)
          fail($sformatf("%s %0d cycles after the command, engine idle: register reads %08h, expected %08h", what,
                         distance, readback, value));
        if (final_status[TblShadowRefused])
          fail($sformatf("%s %0d cycles after the command, engine idle: SHADOW_REFUSED set", what, distance));
      end
      position.push_back(distance);
      outcome.push_back(!busy);

      // the WRITE ran on the values written before it, and the next command clears SHADOW_REFUSED
      if (is_write) begin
        int code;
        int result_index;
        bit [31:0] word;
        env.table_command(TableVlan, OpRead, 100, 0, code, result_index);
        env.axil.read_ok(ALK_REG_TBL_DATA0, word);
        env.axil.read_ok(ALK_REG_TBL_STATUS, final_status);
        if (code != CodeOk || word != data[31:0])
          fail($sformatf("%s %0d cycles after the command: VLAN 100 reads %08h, the command carried %08h", what,
                         distance, word, data[31:0]));
        if (final_status[TblShadowRefused])
          fail($sformatf("%s: SHADOW_REFUSED still set after the next command started", what));
        held = word;
      end
    end
    $display("%s: closest write %0d cycles after the command, busy up to %0d, taken from %0d, %0d unpaired", what,
             closest, last_busy, first_free, unpaired);
    check_crossing(position, outcome, what, 1);
    if (last_busy >= 0 && first_free != last_busy + 1)
      fail($sformatf("%s: no write landed in the cycle after the last busy one", what));
  endtask

  // 2. MAC table commands against a learn of the same key

  // A learn frame from port 1 with a new source, which goes to port 0.
  function alk_frame learn_frame(bit [47:0] mac);
    return env.make(1, env.station(0, 0), mac, 64);
  endfunction

  // The frame is counted by a completed read of CNT_RX_FRAMES before the command is written.
  task send_counted(alk_frame f);
    bit [31:0] count_before;
    bit [31:0] count_now;
    env.axil.read_ok(env.counter_reg(1, ALK_REG_CNT_RX_FRAMES), count_before);
    env.rx[1].send(f);
    count_now = count_before;
    for (int i = 0; i < 3000 && count_now == count_before; i++)
      env.axil.read_ok(env.counter_reg(1, ALK_REG_CNT_RX_FRAMES), count_now);
    if (count_now == count_before) fail("a learn frame was never counted");
  endtask

  // The command is written on an edge about 375 ns ahead, the frame's first beat offset from that edge.
  task command_near_frame(int op, alk_frame f, real offset, output int command_edge);
    int target = env.axil.edge_now() + 200;
    fork
      send_first_beat_at(1, f, env.axil.edge_time(target) + offset);
    join_none
    env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(op), 4'(TableMac)}, target, command_edge);
  endtask

  // The key is learned by a frame from port 1 and meets a DELETE or a WRITE by index. With counted set the
  // frame is counted by a completed read before the command is written, otherwise its first beat is placed
  // offset ns from the command's edge. later tells whether the command acted before the learn.
  task learn_trial(bit by_index, bit counted, real offset, output bit later, output real relative);
    bit [47:0] mac = new_key();
    alk_frame f = learn_frame(mac);
    string what = by_index ? "WRITE by index" : "DELETE";
    bit [127:0] data = mac_key(mac, 1);
    bit [31:0] status;
    int command_edge;
    int code;
    int way = 0;
    int held_at = -1;
    int copies = 0;
    bit [127:0] held_entry = 0;
    bit [127:0] entry;

    // a WRITE goes into a way of the key's set other than the one a first insert takes
    if (by_index) begin
      int result_index;
      data[75:60] = 16'h0008;
      data[76] = 1;
      data[77] = 1;
      env.table_command(TableMac, OpInsert, 0, data, code, result_index);
      table_read(TableMac, OpLookup, 0, mac_key(mac, 1), code, result_index, entry);
      if (code != CodeOk) fail($sformatf("insert of %012h not found again", mac));
      env.table_command(TableMac, OpDelete, 0, mac_key(mac, 1), code, way);
      way = (result_index & ~3) | ((result_index + 1) & 3);
    end

    load_shadow(data, way);
    if (counted) begin
      send_counted(f);
      env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(by_index ? OpWrite : OpDelete), 4'(TableMac)}, 0, command_edge);
    end else begin
      command_near_frame(by_index ? OpWrite : OpDelete, f, offset, command_edge);
    end
    wait_table(status);
    wait_sent(f);
    env.core_cycles(1500);
    code = status[3:2];
    relative = f.start_time - env.axil.edge_time(command_edge);
    if (counted) what = {what, " after a counted learn"};
    else what = $sformatf("%s with a first beat %.1f ns from it", what, relative);

    // every way of the set that holds the key
    begin
      bit present;
      bit [15:0] mask;
      bit is_static;
      int index;
      key_state(mac, present, mask, is_static, index, copies);
      if (present) begin
        copies = 0;
        for (int w = 0; w < 4; w++) begin
          int read_code;
          int read_index;
          table_read(TableMac, OpRead, (index & ~3) | w, 0, read_code, read_index, entry);
          if (entry[77] && entry[59:0] == data[59:0]) begin
            copies++;
            held_at = (index & ~3) | w;
            held_entry = entry;
          end
        end
      end
    end
    if (copies > 1) fail($sformatf("%s: key held %0d times", what, copies));

    if (!by_index) begin
      // a DELETE that found the key leaves it absent, one that found nothing lets the learn place it
      later = (copies != 0);
      if (later && (held_entry[76] || held_entry[75:60] != 16'h0002))
        fail($sformatf("%s: learned entry static %0d mask %04h", what, held_entry[76], held_entry[75:60]));
      if (later == (code == CodeOk))
        fail($sformatf("%s: answered %0d and the key is %s", what, code, later ? "present" : "absent"));
    end else begin
      later = (code == CodeOk && held_at == way);
      if (copies != 1) fail($sformatf("%s: key held %0d times", what, copies));
      else if (code == CodeOk) begin
        if (held_at != way || !held_entry[76] || held_entry[75:60] != 16'h0008)
          fail($sformatf("%s: taken, key at %0d of %0d, static %0d, mask %04h", what, held_at, way, held_entry[76],
                         held_entry[75:60]));
      end else if (code == CodeRefusedWrite) begin
        if (held_at == way || held_entry[76] || held_entry[75:60] != 16'h0002)
          fail($sformatf("%s: refused, key at %0d of %0d, static %0d, mask %04h", what, held_at, way,
                         held_entry[76], held_entry[75:60]));
      end else begin
        fail($sformatf("%s: answered %0d", what, code));
      end
    end
    if (counted && later) fail($sformatf("%s: the command acted before the learn", what));
    if (!counted && relative >= CorePeriod && !later)
      fail($sformatf("%s: the learn of a frame begun after the command acted first (answered %0d)", what, code));
  endtask

  // Six counted learns, then first beats from 2 us before the command to the command, by halving and in
  // steps of 1 ns where the order changes, and last from 24 ns before to 24 ns after the write.
  task learn_meet(bit by_index);
    string what = by_index ? "learn and write by index" : "learn and delete";
    real position[$];
    bit outcome[$];
    real low = -1.0e9;
    real high = 1.0e9;
    bit later;
    real relative;
    env.teach(1);
    for (int k = 0; k < 6; k++) learn_trial(by_index, 1, 0.0, later, relative);
    for (real offset = -2000.0; offset <= 0.0; offset += 125.0) begin
      learn_trial(by_index, 0, offset, later, relative);
      position.push_back(relative);
      outcome.push_back(later);
      if (!later) low = offset;
      else if (high > 1.0e8 && low > -1.0e8) high = offset;
    end
    if (low < -1.0e8 || high > 1.0e8) begin
      fail($sformatf("%s: the first beats from 2 us before the command to it did not cross the meeting", what));
    end else begin
      while (high - low > 2.0) begin
        real middle = (low + high) / 2.0;
        learn_trial(by_index, 0, middle, later, relative);
        position.push_back(relative);
        outcome.push_back(later);
        if (later) high = middle;
        else low = middle;
      end
      for (real offset = low - 4.0; offset <= high + 4.0; offset += 1.0) begin
        learn_trial(by_index, 0, offset, later, relative);
        position.push_back(relative);
        outcome.push_back(later);
      end
    end
    for (real offset = -24.0; offset <= 24.0; offset += 4.0) begin
      learn_trial(by_index, 0, offset, later, relative);
      position.push_back(relative);
      outcome.push_back(later);
    end
    check_crossing(position, outcome, what, 0);
  endtask

  // 4. A counter clear while a clear runs

  task start_traffic();
    sending = 1;
    foreach (env.rx[p]) begin
      automatic int q = p;
      fork
        while (sending) begin
          if (env.rx[q].pending.size() < 2)
            env.rx[q].send(env.make(q, env.station((q + 1 + $urandom_range(num_ports - 2, 0)) % num_ports, 0),
                                    env.station(q, 1), $urandom_range(256, 64)));
          env.mac_cycles(q, 1);
        end
      join_none
    end
  endtask

  task wait_cleared(output realtime swept_at);
    bit [31:0] status;
    bit ok;
    env.axil.poll(ALK_REG_CNT_STATUS, 32'h1, 32'h0, 2000, ok);
    swept_at = $realtime;
    if (!ok) fail("CNT_STATUS.CLEARING still set long after the last clear");
  endtask

  // the last cycle, counted from the write, in which one clear reads CLEARING
  task clearing_at(int distance, output bit clearing, output int sampled);
    int write_edge;
    bit [31:0] status;
    realtime swept_at;
    wait_cleared(swept_at);
    env.axil.write_at(ALK_REG_COUNTER_CTRL, 1, 0, write_edge);
    env.axil.read_at(ALK_REG_CNT_STATUS, write_edge + distance, status, sampled);
    sampled -= write_edge;
    clearing = status[0];
  endtask

  task sweep_length(output int last);
    int low = 0;
    int high = 4096;
    int sampled;
    bit clearing;
    clearing_at(high, clearing, sampled);
    if (clearing) fail("CNT_STATUS.CLEARING still set 4,096 cycles after a clear");
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      clearing_at(middle, clearing, sampled);
      if (clearing) low = sampled;
      else high = sampled;
    end
    last = low;
  endtask

  // Random unicast on every port. A second clear is written in the first cycles of a sweep, in its middle
  // and in each cycle around its end, each paired with a CNT_STATUS read of the cycle in which it takes
  // effect. CLEARING must stay set for 1,024 cycles from the second write, every port counter must then
  // hold only events after the second write, and the fdb counters read zero two cycles after each write.
  task counter_meet();
    int last;
    int distances[$];
    int met = 0;
    int after = 0;
    env.teach(2);
    env.check_counters = 0;
    start_traffic();
    set_idle(2, 8);
    env.core_cycles(3000);
    sweep_length(last);
    $display("counter clear: one sweep reads CLEARING up to %0d cycles after its write", last);
    if (last < 1023) fail($sformatf("a clear sweep read CLEARING for %0d cycles, at least 1,024 expected", last + 1));
    distances = {2, 3, 4, 500, last - 2, last - 1, last, last + 1, last + 2, last + 3};
    foreach (distances[i]) begin
      int first_edge;
      int write_edge;
      int read_edge;
      int sampled;
      bit [31:0] status;
      bit [31:0] late;
      bit [1:0] resp;
      bit [1:0] read_resp;
      realtime swept_at;
      wait_cleared(swept_at);
      env.axil.write_at(ALK_REG_COUNTER_CTRL, 1, 0, first_edge);
      env.axil.timed(1, ALK_REG_COUNTER_CTRL, 1, first_edge + distances[i], 1, ALK_REG_CNT_STATUS,
                     first_edge + distances[i], write_edge, resp, read_edge, status, read_resp);
      if (write_edge == read_edge) begin
        if (status[0]) met++;
        else after++;
      end
      env.axil.read_at(ALK_REG_CNT_STATUS, write_edge + 1000, late, sampled);
      if (sampled <= write_edge + 1023 && !late[0])
        fail($sformatf("second clear %0d cycles after the first: CLEARING low %0d cycles after it",
                       write_edge - first_edge, sampled - write_edge));
      wait_cleared(swept_at);
      check_cleared_counters(env.axil.edge_time(write_edge), swept_at,
                             $sformatf("second clear %0d cycles after the first", write_edge - first_edge));
    end
    $display("counter clear: %0d second writes met a running sweep, %0d came after it", met, after);
    if (met == 0 || after == 0) fail("the second clears did not reach both sides of a sweep's end");

    // fdb counters, with one new station learned before each write
    for (int k = 0; k < 2; k++) begin
      bit [31:0] learned;
      int write_edge;
      int sampled;
      realtime swept_at;
      env.rx[1].send(env.make(1, env.station(0, 0), new_key(), 64));
      learned = 0;
      for (int i = 0; i < 400 && learned == 0; i++) env.axil.read_ok(ALK_REG_CNT_LEARN, learned);
      if (learned == 0) fail("CNT_LEARN did not count a new station");
      env.axil.write_at(ALK_REG_COUNTER_CTRL, 1, 0, write_edge);
      env.axil.read_at(ALK_REG_CNT_LEARN, write_edge + 2, learned, sampled);
      if (learned != 0)
        fail($sformatf("CNT_LEARN reads %0d %0d cycles after a clear%s", learned, sampled - write_edge,
                       k ? " written while a sweep ran" : ""));
      if (k == 1) wait_cleared(swept_at);
    end
    sending = 0;
    env.drain();
  endtask

  // 5. Time stamp FIFO pops against new records

  function alk_frame ptp_frame(int seqid);
    alk_frame f = new();
    f.src = 0;
    f.da = env.station(1, 0);
    f.sa = env.station(0, 0);
    f.ntags = 0;
    f.ptp = 1;
    f.msgtype = 0;
    f.seqid = seqid;
    f.build(128);
    return f;
  endfunction

  task pop(int at_edge, output bit valid, output bit [15:0] seqid, output int handshake);
    bit [31:0] data;
    env.axil.read_at(RegTsPopRx0, at_edge, data, handshake);
    valid = data[31];
    seqid = data[15:0];
  endtask

  task empty_fifo();
    bit valid = 1;
    bit [15:0] seqid;
    int handshake;
    for (int i = 0; i < 40 && valid; i++) pop(0, valid, seqid, handshake);
    if (valid) fail("the receive time stamp FIFO of port 0 did not empty");
  endtask

  // cycles from a first beat to the first pop that returns its record, to within a read
  task pop_latency(output int latency);
    alk_frame f = ptp_frame(1);
    bit valid = 0;
    bit [15:0] seqid;
    int handshake;
    empty_fifo();
    env.rx[0].send(f);
    for (int i = 0; i < 4000 && !valid; i++) pop(0, valid, seqid, handshake);
    if (!valid) fail("a PTP frame left no receive time stamp");
    latency = handshake - edge_of(f.start_time);
    $display("time stamp pop: first record seen %0d cycles after its first beat", latency);
  endtask

  // An empty FIFO. A PTP frame arrives while a pop is placed one cycle later in each trial around the
  // arrival of its record. The record must be returned exactly once, by that pop or by the next one, and
  // an empty pop returns zero with zeroed copies.
  task ts_pop(int trials);
    real position[$];
    bit outcome[$];
    int latency;
    env.teach(1);
    pop_latency(latency);
    for (int k = 0; k < trials; k++) begin
      alk_frame f = ptp_frame(100 + k);
      int shift = k % 17 - 10;
      real beat_at = env.axil.edge_time(env.axil.edge_now() + 300);
      bit first_valid;
      bit second_valid;
      bit third_valid;
      bit [15:0] first_seqid;
      bit [15:0] second_seqid;
      bit [15:0] third_seqid;
      int handshake;
      int unused;
      empty_fifo();
      fork
        send_first_beat_at(0, f, beat_at);
      join_none
      pop(edge_of(beat_at) + latency + shift, first_valid, first_seqid, handshake);
      if (!first_valid) begin
        bit [31:0] copy;
        env.axil.read_ok(ALK_REG_TS_NS, copy);
        if (copy != 0) fail($sformatf("an empty pop left TS_NS %08h", copy));
        env.axil.read_ok(ALK_REG_TS_SEC_LO, copy);
        if (copy != 0) fail($sformatf("an empty pop left TS_SEC_LO %08h", copy));
      end
      wait_sent(f);
      env.core_cycles(400);
      pop(0, second_valid, second_seqid, unused);
      pop(0, third_valid, third_seqid, unused);
      if (int'(first_valid) + int'(second_valid) != 1 || third_valid)
        fail($sformatf("a pop %.1f ns after a first beat: record returned by %0d of three pops",
                       env.axil.edge_time(handshake) - f.start_time,
                       int'(first_valid) + int'(second_valid) + int'(third_valid)));
      if ((first_valid && first_seqid != 16'(100 + k)) || (second_valid && second_seqid != 16'(100 + k)))
        fail($sformatf("pop returned sequence %0d or %0d, expected %0d", first_seqid, second_seqid, 100 + k));
      position.push_back(env.axil.edge_time(handshake) - f.start_time);
      outcome.push_back(first_valid);
    end
    check_crossing(position, outcome, "pop against a record entering an empty FIFO", 0);
  endtask

  // Sixteen records fill the FIFO, and a seventeenth arrives as a pop frees an entry. The pop returns the
  // oldest. The new record is kept exactly when TS_OVERFLOW stays clear, and the rest come out in order.
  task ts_full(int trials);
    real position[$];
    bit outcome[$];
    int latency;
    env.teach(1);
    pop_latency(latency);
    for (int k = 0; k < trials; k++) begin
      int base = 1000 + 20 * k;
      int shift = k - trials / 2;
      alk_frame last_frame = ptp_frame(base + 16);
      alk_frame fill[$];
      real beat_at;
      bit [31:0] overflow;
      bit valid;
      bit [15:0] seqid;
      int handshake;
      int unused;
      bit [15:0] rest[$];
      bit kept;
      empty_fifo();
      env.axil.write_ok(ALK_REG_TS_OVERFLOW, 32'h1);
      for (int i = 0; i < 16; i++) begin
        fill.push_back(ptp_frame(base + i));
        env.rx[0].send(fill[i]);
      end
      wait_sent(fill[15]);
      env.core_cycles(1000);
      env.axil.read_ok(ALK_REG_TS_OVERFLOW, overflow);
      if (overflow[0]) fail("TS_OVERFLOW set by sixteen records");
      beat_at = env.axil.edge_time(env.axil.edge_now() + 300);
      fork
        send_first_beat_at(0, last_frame, beat_at);
      join_none
      pop(edge_of(beat_at) + latency + shift, valid, seqid, handshake);
      if (!valid || seqid != 16'(base))
        fail($sformatf("pop of a full FIFO returned valid %0d sequence %0d, expected %0d", valid, seqid, base));
      wait_sent(last_frame);
      env.core_cycles(400);
      valid = 1;
      for (int i = 0; i < 20 && valid; i++) begin
        pop(0, valid, seqid, unused);
        if (valid) rest.push_back(seqid);
      end
      kept = (rest.size() == 16 && rest[15] == 16'(base + 16));
      for (int i = 0; i < 15; i++)
        if (i >= rest.size() || rest[i] != 16'(base + 1 + i))
          fail($sformatf("full FIFO: record %0d after the pop is %0d, expected %0d", i,
                         (i < rest.size()) ? rest[i] : -1, base + 1 + i));
      if (rest.size() != 15 && !kept) fail($sformatf("full FIFO: %0d records after the pop", rest.size()));
      env.axil.read_ok(ALK_REG_TS_OVERFLOW, overflow);
      if (overflow[0] == kept)
        fail($sformatf("full FIFO with a pop %.1f ns after the new first beat: record %s, TS_OVERFLOW %0d",
                       env.axil.edge_time(handshake) - last_frame.start_time, kept ? "kept" : "lost", overflow[0]));
      position.push_back(env.axil.edge_time(handshake) - last_frame.start_time);
      outcome.push_back(kept);
    end
    // a pop well before the arrival frees room, so the kept records come first
    begin
      real flipped[$];
      foreach (position[i]) flipped.push_back(-position[i]);
      check_crossing(flipped, outcome, "pop of a full FIFO against a new record (negated position)", 0);
    end
  endtask

  // 6. Time sets against a pending step and against an earlier set

  task set_words(longint value);
    env.axil.write_ok(ALK_REG_TIME_SET_FRAC, 0);
    env.axil.write_ok(ALK_REG_TIME_SET_NS, 32'(value % NsPerSecond));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_LO, 32'(value / NsPerSecond));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_HI, 32'((value / NsPerSecond) >> 32));
  endtask

  // Once a taken set has converted, the ideal clock is anchored to a schedule time read, which must lie
  // between the set value and the set value plus the time since the set write.
  task anchor_set(longint value, real written_at, string when);
    longint reading;
    realtime read_start;
    env.core_cycles(200);
    read_start = $realtime;
    read64(ALK_REG_SCHED_TIME_LO, reading);
    if (reading < value || real'(reading) > real'(value) + ($realtime - written_at) + 1.0)
      fail($sformatf("%s: schedule time %0d after a set to %0d, %.1f ns after the write", when, reading, value,
                     $realtime - written_at));
    env.ptp.start(read_start, real'(reading), env.ptp.rate_at(read_start));
  endtask

  task expect_status(bit set_refused, string when, bit check_epoch = 1);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[StepStatusSetRefused] != set_refused)
      fail($sformatf("%s: STEP_STATUS %08h, SET_REFUSED expected %0d", when, status, set_refused));
    if (check_epoch && status[7:4] != step_epoch)
      fail($sformatf("%s: epoch %0d, expected %0d", when, status[7:4], step_epoch));
  endtask

  // After an outcome that the rule does not allow, the epoch and the ideal clock are taken from the block
  // again, so that later trials are judged on their own.
  task resync();
    bit [31:0] status;
    realtime read_start;
    longint reading;
    for (int i = 0; i < 400; i++) begin
      env.axil.read_ok(ALK_REG_STEP_STATUS, status);
      if (!status[StepStatusPending]) break;
      env.core_cycles(100);
    end
    env.core_cycles(200);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    step_epoch = status[7:4];
    read_start = $realtime;
    read64(ALK_REG_SCHED_TIME_LO, reading);
    while (env.ptp.seg_sim.size() > 0 && env.ptp.seg_sim[$] >= read_start) begin
      void'(env.ptp.seg_sim.pop_back());
      void'(env.ptp.seg_ptp.pop_back());
      void'(env.ptp.seg_rate.pop_back());
    end
    env.ptp.start(read_start, real'(reading), env.ptp.rate_at(read_start));
    env.axil.write_ok(ALK_REG_IRQ_STATUS, (32'd1 << ALK_IRQ_STEP_APPLIED) | (32'd1 << ALK_IRQ_STEP_REFUSED));

    // a set taken by mistake has a lead of its own
    env.wait_ptp(ptp_now() + SetLead + 2000);
  endtask

  // A step of 1,000 ns requested on the next free edge. Its time is read afterwards, unless a set is to
  // follow at once, and the edge at which the ideal clock reaches it is returned.
  task request_step(output int step_edge);
    write64(ALK_REG_STEP_OFFSET_LO, 1000);
    env.axil.write_at(ALK_REG_STEP_CTRL, 1, 0, step_edge);
  endtask

  task note_step(output longint step_at, output int apply_edge);
    read64(ALK_REG_STEP_TIME_LO, step_at);
    apply_edge = edge_of(env.ptp.when($realtime, real'(step_at)));
    void'(env.ptp.step($realtime, real'(step_at), 1000.0));
  endtask

  // A set placed at a given edge, paired with a read of STEP_STATUS or SCHED_TIME_LO in its cycle.
  task set_at(int at_edge, bit [15:0] read_addr, output int write_edge, output bit [31:0] sampled, output bit paired);
    int read_edge;
    bit [1:0] resp;
    bit [1:0] read_resp;
    env.axil.timed(1, ALK_REG_TIME_CTRL, 1, at_edge, 1, read_addr, at_edge, write_edge, resp, read_edge, sampled,
                   read_resp);
    paired = (write_edge == read_edge);
    if (resp != 0 || read_resp != 0) fail($sformatf("set paired with a read answered %0d and %0d", resp, read_resp));
  endtask

  // A set that PENDING, read in the set's own cycle, or the cycle after the request must refuse, after
  // which the step applies unchanged. Otherwise the step has applied and the set is taken.
  task judge_step_set(string what, bit expect_refused, longint value, real written_at, output bit taken);
    bit [31:0] status;
    env.core_cycles(200);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    taken = !status[StepStatusSetRefused];
    if (taken == expect_refused) begin
      fail($sformatf("%s: STEP_STATUS %08h after the set, refusal expected %0d", what, status, expect_refused));
      resync();
      return;
    end
    if (!taken) begin
      step_epoch = (step_epoch + 1) % 16;
      wait_step_done();
      expect_status(1, $sformatf("%s, once the step applied", what));
      check_sched_time($sformatf("%s, once the step applied", what));
    end else begin
      step_epoch = (step_epoch + 2) % 16;
      expect_status(0, what);
      anchor_set(value, written_at, what);
      env.wait_ptp(real'(value + SetLead + 2000));
    end
    expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
  endtask

  // Sets in the first cycles after a step request, and in each cycle around the end of the step's
  // PENDING, each paired with a STEP_STATUS read of its own cycle.
  task set_step();
    bit [31:0] status;
    int fall_offset;
    real position[$];
    bit outcome[$];
    env.teach(1);
    resync();

    for (int k = 0; k < 3; k++) begin
      int step_edge;
      int apply_edge;
      longint step_at;
      longint value = longint'(ptp_now()) + 2000000;
      int write_edge;
      bit paired;
      bit taken;
      set_words(value);
      request_step(step_edge);
      set_at(step_edge + 1 + k, ALK_REG_STEP_STATUS, write_edge, status, paired);
      note_step(step_at, apply_edge);
      if (!paired) fail("a set and its STEP_STATUS read were not taken in one cycle");
      judge_step_set($sformatf("set %0d cycles after a step request, PENDING %0d in its cycle",
                               write_edge - step_edge, status[StepStatusPending]),
                     1, value, env.axil.edge_time(write_edge), taken);
    end

    // where PENDING falls against the step time, to within a read
    begin
      int step_edge;
      int apply_edge;
      longint step_at;
      int handshake;
      bit pending = 1;
      request_step(step_edge);
      note_step(step_at, apply_edge);
      env.wait_ptp(real'(step_at) - 200.0);
      while (pending) begin
        env.axil.read_at(ALK_REG_STEP_STATUS, 0, status, handshake);
        pending = status[StepStatusPending];
      end
      fall_offset = handshake - apply_edge;
      $display("set and step: PENDING read clear %0d cycles after the edge of the step time", fall_offset);
      step_epoch = (step_epoch + 1) % 16;
      wait_step_done();
      expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
    end

    for (int shift = -5; shift <= 1; shift++) begin
      int step_edge;
      int apply_edge;
      longint step_at;
      longint value;
      int write_edge;
      bit paired;
      bit pending;
      bit taken;
      value = longint'(ptp_now()) + 2000000;
      set_words(value);
      request_step(step_edge);
      note_step(step_at, apply_edge);
      set_at(apply_edge + fall_offset + shift, ALK_REG_STEP_STATUS, write_edge, status, paired);
      if (!paired) begin
        fail("a set and its STEP_STATUS read were not taken in one cycle");
        resync();
        continue;
      end
      pending = status[StepStatusPending];
      judge_step_set($sformatf("set %0d cycles from the step time, PENDING %0d in its cycle", write_edge - apply_edge,
                               pending), pending, value, env.axil.edge_time(write_edge), taken);
      position.push_back(write_edge - apply_edge);
      outcome.push_back(!pending);
    end
    check_crossing(position, outcome, "set against the end of a pending step", 1);
  endtask

  // A set is taken, and further sets follow in the cycles of its conversion and later in its lead, each
  // to be refused without a new epoch. Around the end of the lead each set is paired with a SCHED_TIME_LO
  // read of its own cycle and is refused exactly when that time is short of the set time plus the lead.
  task set_set();
    bit [31:0] status;
    real position[$];
    bit outcome[$];
    env.teach(1);
    resync();

    for (int shift = 0; shift < 3; shift++) begin
      longint value = longint'(ptp_now()) + 1000000;
      int first_edge;
      real written_at;
      bit wrong = 0;
      set_words(value);
      written_at = $realtime;
      env.axil.write_at(ALK_REG_TIME_CTRL, 1, 0, first_edge);
      step_epoch = (step_epoch + 1) % 16;
      for (int distance = 2 + shift; distance < 130 && !wrong; distance += 8) begin
        int write_edge;
        bit paired;
        set_at(first_edge + distance, ALK_REG_STEP_STATUS, write_edge, status, paired);
        env.axil.read_ok(ALK_REG_STEP_STATUS, status);
        if (!status[StepStatusSetRefused]) begin
          fail($sformatf("set %0d cycles after a taken set: STEP_STATUS %08h, not refused", write_edge - first_edge,
                         status));
          wrong = 1;
        end
      end
      if (wrong) begin
        resync();
        continue;
      end
      anchor_set(value, written_at, "after sets that met a converting set");
      expect_status(1, "after sets that met a converting set");
      env.wait_ptp(real'(value + SetLead / 2));
      begin
        int write_edge;
        bit paired;
        set_at(env.axil.edge_now() + 2, ALK_REG_STEP_STATUS, write_edge, status, paired);
        env.core_cycles(200);
        env.axil.read_ok(ALK_REG_STEP_STATUS, status);
        if (!status[StepStatusSetRefused] || status[7:4] != step_epoch) begin
          fail($sformatf("set in the middle of an earlier set's lead: STEP_STATUS %08h, epoch %0d expected", status,
                         step_epoch));
          resync();
          continue;
        end
      end
      env.wait_ptp(real'(value + SetLead + 2000));
    end

    for (int shift = -3; shift <= 3; shift++) begin
      longint value = longint'(ptp_now()) + 1000000;
      longint second = value + 5000000;
      longint boundary = value + SetLead;
      real written_at;
      int first_edge;
      int end_edge;
      int write_edge;
      bit paired;
      int difference;
      bit [31:0] after_status;
      set_words(value);
      written_at = $realtime;
      env.axil.write_at(ALK_REG_TIME_CTRL, 1, 0, first_edge);
      step_epoch = (step_epoch + 1) % 16;
      anchor_set(value, written_at, "a set before one at the end of its lead");
      set_words(second);
      end_edge = edge_of(env.ptp.when($realtime, real'(boundary)));
      set_at(end_edge + shift, ALK_REG_SCHED_TIME_LO, write_edge, status, paired);
      written_at = env.axil.edge_time(write_edge);
      if (!paired) begin
        fail("a set and its SCHED_TIME_LO read were not taken in one cycle");
        resync();
        continue;
      end
      difference = int'(32'(status - boundary[31:0]));
      env.core_cycles(200);
      env.axil.read_ok(ALK_REG_STEP_STATUS, after_status);
      if (after_status[StepStatusSetRefused] != (difference < 0)) begin
        fail($sformatf("set with the schedule time %0d ns from the end of the earlier set's lead: STEP_STATUS %08h",
                       difference, after_status));
        resync();
        value = longint'(ptp_now());
      end else if (difference < 0) begin
        expect_status(1, $sformatf("set with the schedule time %0d ns short of the lead's end", -difference));
        check_sched_time("after a set refused at the end of a lead");
      end else begin
        step_epoch = (step_epoch + 1) % 16;
        expect_status(0, $sformatf("set with the schedule time %0d ns past the lead's end", difference));
        anchor_set(second, written_at, "a set at the end of a lead");
        value = second;
      end
      position.push_back(difference);
      outcome.push_back(!after_status[StepStatusSetRefused]);
      env.wait_ptp(real'(value + SetLead + 2000));
    end
    check_crossing(position, outcome, "set against the end of an earlier set's lead", 1);
  endtask

  // 7. PORT_MAC_CFG while CFG_BUSY

  // Class 5 frames from port 0 to port 2, whose channel shows the configuration in force.
  task check_channel(bit [31:0] config_value, string when);
    alk_frame sent[$];
    int first = env.tx[2].frames.size();
    int expected = (config_value[0] && config_value[6]) ? 1 : 0;
    for (int i = 0; i < 3; i++) begin
      sent.push_back(env.make(0, env.station(2, 0), env.station(0, 0), 128, 1, 1, 5));
      env.rx[0].send(sent[i]);
    end
    env.drain(3000.0);
    for (int i = first; i < env.tx[2].frames.size(); i++) begin
      alk_capture c = env.tx[2].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      foreach (sent[j])
        if (sent[j].id == id && c.channel != expected)
          fail($sformatf("%s: class 5 frame on channel %0d with PORT_MAC_CFG %03h", when, c.channel, config_value));
    end
  endtask

  task wait_cfg_idle(output int idle_edge);
    bit [31:0] status = 1;
    for (int i = 0; i < 2000 && status[PortStatusCfgBusy]; i++)
      env.axil.read_at(env.port_reg(2, ALK_REG_PORT_STATUS), 0, status, idle_edge);
    if (status[PortStatusCfgBusy]) fail("PORT_STATUS.CFG_BUSY of port 2 never cleared");
  endtask

  // A first value is written, then a second one cycle later in each trial until the second comes after
  // CFG_BUSY has cleared, each paired with a PORT_STATUS read of its own cycle. The second value reads
  // back at once, CFG_BUSY stays set until the MAC domain has it, and frames then take its channel.
  task mac_cfg();
    bit [31:0] preempt_value = 32'h200 | (32'd1 << 6) | 32'd1;
    bit [31:0] express_value = 32'h200;
    bit [31:0] current = express_value;
    int busy_cycles;
    int met = 0;
    int after = 0;
    int last_met = -1;
    int first_after = 1 << 30;
    env.teach(1);
    env.tx[2].preempt_enable = 1;
    begin
      int write_edge;
      int idle_edge;
      env.axil.write_at(env.port_reg(2, ALK_REG_PORT_MAC_CFG), preempt_value, 0, write_edge);
      wait_cfg_idle(idle_edge);
      busy_cycles = idle_edge - write_edge;
      current = preempt_value;
      $display("port configuration: CFG_BUSY read clear %0d cycles after a write", busy_cycles);
    end
    for (int distance = 2; distance < busy_cycles + 6; distance++) begin
      bit [31:0] first = (current == preempt_value) ? express_value : preempt_value;
      bit [31:0] second = current;
      bit [31:0] status;
      bit [31:0] readback;
      int first_edge;
      int write_edge;
      int read_edge;
      int sampled;
      int idle_edge;
      bit [1:0] resp;
      bit [1:0] read_resp;
      wait_cfg_idle(idle_edge);
      env.axil.write_at(env.port_reg(2, ALK_REG_PORT_MAC_CFG), first, 0, first_edge);
      env.axil.timed(1, env.port_reg(2, ALK_REG_PORT_MAC_CFG), second, first_edge + distance, 1,
                     env.port_reg(2, ALK_REG_PORT_STATUS), first_edge + distance, write_edge, resp, read_edge, status,
                     read_resp);
      env.axil.read_at(env.port_reg(2, ALK_REG_PORT_MAC_CFG), write_edge + 1, readback, sampled);
      if (readback != second)
        fail($sformatf("PORT_MAC_CFG reads %03h %0d cycles after a write of %03h", readback, sampled - write_edge,
                       second));
      env.axil.read_at(env.port_reg(2, ALK_REG_PORT_STATUS), 0, readback, sampled);
      if (!readback[PortStatusCfgBusy] && sampled - write_edge < 6)
        fail($sformatf("CFG_BUSY clear %0d cycles after a second write", sampled - write_edge));
      if (write_edge == read_edge) begin
        if (status[PortStatusCfgBusy]) begin
          met++;
          if (write_edge - first_edge > last_met) last_met = write_edge - first_edge;
        end else begin
          after++;
          if (write_edge - first_edge < first_after) first_after = write_edge - first_edge;
        end
      end
      wait_cfg_idle(idle_edge);
      check_channel(second, $sformatf("second write %0d cycles after the first", write_edge - first_edge));
    end
    $display("port configuration: %0d second writes met CFG_BUSY (up to %0d cycles), %0d came after (from %0d)", met,
             last_met, after, first_after);
    if (met == 0 || after == 0 || first_after != last_met + 1)
      fail("the second writes did not land in each cycle around the end of CFG_BUSY");
  endtask

  // 8. Aging against a learn or a hit of the same entry

  task read_aged(output longint count, output int handshake);
    bit [31:0] value;
    env.axil.read_at(ALK_REG_CNT_AGE, 0, value, handshake);
    count = value;
  endtask

  // Polls CNT_AGE until it counts one more removal, which gives the edge of the removal to within a read.
  task wait_removal(int limit_cycles, output bit removed);
    longint count;
    int handshake;
    int deadline = env.axil.edge_now() + limit_cycles;
    removed = 0;
    do begin
      read_aged(count, handshake);
      if (count > aged_count) begin
        if (count != aged_count + 1) fail($sformatf("CNT_AGE counted %0d removals at once", count - aged_count));
        aged_count = count;
        removal_edge = handshake;
        removed = 1;
      end
    end while (!removed && handshake < deadline);
  endtask

  // The test key, learned from port 0 with a frame to a static station.
  function alk_frame age_frame(bit [47:0] mac);
    return env.make(0, far_station, mac, 64);
  endfunction

  // Taught stations age out first, so that the test key is the only dynamic entry.
  task age_setup();
    int handshake;
    env.teach(1);
    env.mac_insert(far_station, 1, 16'h0002);
    env.mac_insert(hit_station, 1, 16'h0004);
    env.axil.write_ok(ALK_REG_AGE_PERIOD, AgePeriod);
    env.model.set_age_period(AgePeriod, 1, $realtime);
    env.core_cycles(8 * AgePeriod);
    read_aged(aged_count, handshake);
    visit_period = 1024 * AgeInterval;
  endtask

  // The key is learned and its removal observed, then it is learned again 100 cycles later, so that the
  // second visit after that removes it. Table commands can delay visits, so none is issued until the
  // visit has passed. Returns the removal edge that the visit gives.
  task learn_after_visit(bit [47:0] mac, output int due);
    alk_frame f = age_frame(mac);
    bit removed;
    env.rx[0].send(f);
    wait_removal(3 * visit_period, removed);
    if (!removed) fail("the test key was not aged out");
    f = age_frame(mac);
    send_first_beat_at(0, f, env.axil.edge_time(removal_edge + 100));
    wait_sent(f);
    due = removal_edge + 2 * visit_period;
  endtask

  // One trial: a frame that learns or hits the key is placed with its first beat offset cycles from the
  // removal edge that the visit would give. The key is checked 1,000 cycles later, ahead of the next visit.
  task age_trial(bit mac_hit, bit [47:0] mac, int offset, output bit removed_at_visit, output real position);
    alk_frame f;
    int due;
    bit present;
    bit [15:0] mask;
    bit is_static;
    int index;
    int copies;
    longint count;
    int handshake;
    bit removed;
    bit unicast = 0;
    bit flooded = 0;
    learn_after_visit(mac, due);
    f = mac_hit ? env.make(2, mac, hit_station, 64) : age_frame(mac);
    send_first_beat_at(mac_hit ? 2 : 0, f, env.axil.edge_time(due + offset));
    wait_sent(f);
    env.core_cycles(1000);
    key_state(mac, present, mask, is_static, index, copies);
    read_aged(count, handshake);
    removed_at_visit = (count > aged_count);
    aged_count = count;
    position = (f.start_time - env.axil.edge_time(due)) / CorePeriod;
    if (present && (copies != 1 || is_static || mask != 16'h0001))
      fail($sformatf("%s %.1f cycles from the visit: key held %0d times, static %0d, mask %04h",
                     mac_hit ? "hit" : "learn", position, copies, is_static, mask));
    if (!mac_hit) begin
      if (!present) fail($sformatf("learn %.1f cycles from the visit that ages the key: key absent", position));
    end else begin
      env.drain(2000.0);
      foreach (env.tx[1].frames[i]) if (alk_frame::tag_of(env.tx[1].frames[i].data) == f.id) flooded = 1;
      foreach (env.tx[3].frames[i]) if (alk_frame::tag_of(env.tx[3].frames[i].data) == f.id) flooded = 1;
      foreach (env.tx[0].frames[i]) if (alk_frame::tag_of(env.tx[0].frames[i].data) == f.id) unicast = !flooded;
      if (unicast != present)
        fail($sformatf("hit %.1f cycles from the visit: frame %s, key %s afterwards", position,
                       unicast ? "forwarded by the entry" : "flooded", present ? "present" : "absent"));
      if (present == removed_at_visit)
        fail($sformatf("hit %.1f cycles from the visit: key %s and CNT_AGE %s", position,
                       present ? "present" : "absent", removed_at_visit ? "counted it" : "did not count it"));
    end

    // the entry then goes between 1,024 and 2,048 intervals after the learn or hit that kept it
    if (present) begin
      real touched = f.start_time;
      wait_removal(3 * visit_period, removed);
      if (!removed) fail("the key was not aged out after the trial");
      else if (env.axil.edge_time(removal_edge) < touched + 1024.0 * AgeInterval * CorePeriod)
        fail($sformatf("%s %.1f cycles from the visit: removed %.0f cycles after it", mac_hit ? "hit" : "learn",
                       position, (env.axil.edge_time(removal_edge) - touched) / CorePeriod));
    end
  endtask

  // The frame is placed from 200 cycles before to 40 after the removal edge, by halving, and then in
  // each cycle around the change of outcome.
  task age_meet(bit mac_hit);
    bit [47:0] mac = new_key();
    int low = -200;
    int high = 40;
    real position[$];
    bit outcome[$];
    bit removed;
    real at;
    age_setup();
    age_trial(mac_hit, mac, low, removed, at);
    position.push_back(at);
    outcome.push_back(removed);
    age_trial(mac_hit, mac, high, removed, at);
    position.push_back(at);
    outcome.push_back(removed);
    while (high - low > 2) begin
      int middle = (low + high) / 2;
      age_trial(mac_hit, mac, middle, removed, at);
      position.push_back(at);
      outcome.push_back(removed);
      if (removed) high = middle;
      else low = middle;
    end
    for (int offset = low - 3; offset <= high + 3; offset++) begin
      age_trial(mac_hit, mac, offset, removed, at);
      position.push_back(at);
      outcome.push_back(removed);
    end
    check_crossing(position, outcome, mac_hit ? "hit against an aging visit" : "learn against an aging visit", 0);
    env.drain();
  endtask
endclass

// 3. A meter write during that meter's update
class alk_meet_psfp_tests extends alk_psfp_tests;
  localparam int MeterUnderTest = 7;
  localparam longint TokenScale = 256;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "meet_meter";
  endfunction

  task run(string name, int frames);
    env.check_counters = 0;
    case (name)
      "meet_meter": meter_write();
      default: fail($sformatf("unknown meeting test %s", name));
    endcase
    env.errors += errors;
  endtask

  task read64(bit [15:0] addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.axil.read_ok(addr, low);
    env.axil.read_ok(addr + 4, high);
    value = {high, low};
  endtask

  // Meter 7 colors every frame red (MAFR) until a write gives it a committed bucket of 3,000 bytes and an
  // excess bucket of 1,000 bytes, with no refill. A 500-byte frame of its stream ends lead ns before the
  // write. Taken before the write, it is red and the write leaves both buckets full with LAST the meter
  // time of the write. Taken after it, it is green and leaves 2,500 bytes committed. No frame is colored
  // twice, and MAFR stays clear.
  task meter_trial(alk_psfp_stream s, alk_meter_cfg red_cfg, alk_meter_cfg new_cfg, real lead, output bit green,
                   output real position);
    alk_frame f = stream_frame(s, 500);
    int target;
    int command_edge;
    int code;
    bit [127:0] state;
    bit [127:0] config_word;
    longint time_before;
    longint time_after;
    longint counts_before[3];
    longint counts_after[3];
    longint committed;
    longint excess;
    longint last;
    bit forwarded = 0;
    bit ok;
    bit [31:0] status;

    write_meter(MeterUnderTest, red_cfg);
    for (int c = 0; c < 3; c++) read_counter(3, MeterUnderTest, c, counts_before[c], ok);
    for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, new_cfg.pack() >> (32 * w));
    env.axil.write_ok(ALK_REG_TBL_INDEX, MeterUnderTest);
    read64(ALK_REG_SCHED_TIME_LO, time_before);
    target = env.axil.edge_now() + 600;
    fork
      begin
        real start = env.axil.edge_time(target) - lead - ((f.len() + 7) / 8 + 1) * env.mac_period[0];
        if (start > $realtime) #(start - $realtime);
        env.rx[0].send(f);
      end
    join_none
    env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(OpWrite), 4'(TableMeter)}, target, command_edge);
    env.axil.poll(ALK_REG_TBL_STATUS, 32'h3, 32'h2, 200, ok);
    env.axil.read_ok(ALK_REG_TBL_STATUS, status);
    read64(ALK_REG_SCHED_TIME_LO, time_after);
    while (!f.sent) env.core_cycles(8);
    position = f.end_time - env.axil.edge_time(command_edge);
    if (!ok || status[3:2] != CodeOk)
      fail($sformatf("frame %.1f ns from the meter write: write answered %08h", position, status));
    env.drain(2000.0);
    env.core_cycles(800);
    model.set_meter(MeterUnderTest, new_cfg, time_after);

    table_op(TableMeter, OpRead, MeterStateIndex + MeterUnderTest, 0, code, state);
    table_op(TableMeter, OpRead, MeterUnderTest, 0, code, config_word);
    for (int c = 0; c < 3; c++) read_counter(3, MeterUnderTest, c, counts_after[c], ok);
    foreach (env.tx[2].frames[i]) if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) forwarded = 1;
    committed = state[31:0];
    excess = state[63:32];
    last = state[127:64];
    green = (counts_after[0] != counts_before[0]);
    if (config_word[116]) fail($sformatf("frame %.1f ns from the meter write: MAFR set after the write", position));
    if (counts_after[1] != counts_before[1] ||
        (counts_after[0] - counts_before[0]) + (counts_after[2] - counts_before[2]) != 1)
      fail($sformatf("frame %.1f ns from the meter write: counted green %0d, yellow %0d, red %0d times", position,
                     counts_after[0] - counts_before[0], counts_after[1] - counts_before[1],
                     counts_after[2] - counts_before[2]));
    if (!green) begin
      env.model.ibuf_drop[f.id] = 1;
      if (forwarded) fail($sformatf("frame %.1f ns from the meter write: a red frame left", position));
      if (committed != 3000 * TokenScale || excess != 1000 * TokenScale || last < time_before || last > time_after)
        fail($sformatf("red frame %.1f ns from the write, then C %0d E %0d LAST %0d, expected %0d, %0d and %0d to %0d",
                       position, committed, excess, last, 3000 * TokenScale, 1000 * TokenScale, time_before,
                       time_after));
    end else begin
      if (!forwarded) fail($sformatf("frame %.1f ns from the meter write: a green frame did not leave", position));
      if (committed != 2500 * TokenScale || excess != 1000 * TokenScale || last < time_before)
        fail($sformatf("green frame %.1f ns from the write, then C %0d E %0d LAST %0d, expected %0d, %0d and from %0d",
                       position, committed, excess, last, 2500 * TokenScale, 1000 * TokenScale, time_before));
    end
  endtask

  // The frame's end runs from 400 ns before the write to 100 ns after it, then by halving and in steps of
  // 1 ns where the color changes.
  task meter_write();
    alk_psfp_stream s;
    alk_meter_cfg red_cfg;
    alk_meter_cfg new_cfg;
    real last_red = -1.0e9;
    real first_green = 1.0e9;
    real low = 1.0e9;
    real high = -1.0e9;
    int greens = 0;
    int total = 0;
    int saved = env.axil.stall_max;
    bit green;
    real position;
    env.teach(1);
    s = make_stream(6, 0, 2, 0, 3, 0, -1, MeterUnderTest);
    add_stream(s);
    red_cfg = meter_cfg(0, 4000, 0, 0);
    red_cfg.mafr_en = 1;
    red_cfg.mafr = 1;
    new_cfg = meter_cfg(0, 3000, 0, 1000);
    env.axil.stall_max = 0;
    for (real lead = 400.0; lead >= -100.0; lead -= 25.0) begin
      meter_trial(s, red_cfg, new_cfg, lead, green, position);
      total++;
      if (green) begin
        greens++;
        if (position < first_green) first_green = position;
        if (lead > high) high = lead;
      end else begin
        if (position > last_red) last_red = position;
        if (lead < low) low = lead;
      end
    end
    if (greens == 0 || greens == total) begin
      fail("the frames did not cross the meter write");
    end else begin
      while (low - high > 2.0) begin
        real middle = (low + high) / 2.0;
        meter_trial(s, red_cfg, new_cfg, middle, green, position);
        total++;
        greens += green;
        if (green) high = middle;
        else low = middle;
      end
      for (real lead = low + 4.0; lead >= high - 4.0; lead -= 1.0) begin
        meter_trial(s, red_cfg, new_cfg, lead, green, position);
        total++;
        if (green) begin
          greens++;
          if (position < first_green) first_green = position;
        end else if (position > last_red) last_red = position;
      end
    end
    env.axil.stall_max = saved;
    $display("meter write: %0d of %0d frames green, red up to %.1f ns, green from %.1f ns after the write", greens,
             total, last_red, first_green);
  endtask
endclass
