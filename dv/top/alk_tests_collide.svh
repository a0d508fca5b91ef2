// Requests that meet on one address or resource, each against the outcome that the interface
// specification gives for it.
class alk_collide_tests extends alk_sched_tests;
  localparam int TableMac = 0;
  localparam int TableVlan = 1;
  localparam int OpRead = 0;
  localparam int OpLookup = 2;
  localparam int OpInsert = 3;
  localparam int OpDelete = 4;
  localparam int CodeOk = 0;
  localparam int CodeNotFound = 1;
  localparam int IrqTableDone = 2;
  localparam int IrqTableRefused = 3;

  // an update reaches its counter within 700 core cycles of its event
  localparam real UpdateMax = 700 * 1.875;

  // a received frame's verdict, which counts it, follows its last beat by at most this much here
  localparam real VerdictMax = 3000.0;

  // Stops the traffic loops of a test. It is a class member because a forked process gets its own
  // copy of the task's locals in Verilator, where a local flag would never stop the loops.
  bit sending;

  // core cycles counted by the bus monitor, the cycle of each write handshake by address, and irq
  int cycle;
  int write_cycle[bit [15:0]];
  bit irq_at[int];
  bit monitoring;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    case (name)
      "collide_learn_insert", "collide_write_lookup", "collide_irq_clear", "collide_counter_clear",
          "collide_table_busy", "collide_step_set", "collide_gcl_pending":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    case (name)
      "collide_learn_insert": learn_insert(frames > 0 ? frames : 64);
      "collide_write_lookup": write_lookup(frames > 0 ? frames : 24);
      "collide_irq_clear": irq_clear(frames > 0 ? frames : 8);
      "collide_counter_clear": counter_clear(frames > 0 ? frames : 10);
      "collide_table_busy": table_busy(frames > 0 ? frames : 8);
      "collide_step_set": step_set();
      "collide_gcl_pending": gcl_pending();
      default: fail($sformatf("unknown collision test %s", name));
    endcase
    env.slot_obs = null;
    env.errors += errors;
  endtask

  // bus monitor

  task monitor();
    monitoring = 1;
    fork
      while (monitoring) begin
        @(posedge env.axil_vif.clk);
        cycle++;
        irq_at[cycle] = env.axil_vif.irq;
        if (env.axil_vif.awvalid && env.axil_vif.awready) write_cycle[env.axil_vif.awaddr] = cycle;
      end
    join_none
  endtask

  // MAC table

  function bit [127:0] mac_key(bit [47:0] mac, int vid);
    bit [127:0] data = 0;
    data[47:0]  = mac;
    data[59:48] = vid[11:0];
    return data;
  endfunction

  task table_read(int table_id, int op, int index, bit [127:0] data, output int code, output int result_index,
                  output bit [127:0] rdata);
    env.table_command(table_id, op, index, data, code, result_index);
    rdata = 0;
    if (code == CodeOk && (op == OpRead || op == OpLookup))
      for (int w = 0; w < 4; w++) begin
        bit [31:0] word;
        env.axil.read_ok(ALK_REG_TBL_DATA0 + 4 * w, word);
        rdata[32*w+:32] = word;
      end
  endtask

  // Valid ways of the set of index that hold the key of data.
  task copies_in_set(int index, bit [127:0] data, output int copies);
    copies = 0;
    for (int w = 0; w < 4; w++) begin
      int code;
      int result_index;
      bit [127:0] entry;
      table_read(TableMac, OpRead, (index & ~3) | w, 0, code, result_index, entry);
      if (code != CodeOk) fail($sformatf("MAC table read of index %0d answered %0d", (index & ~3) | w, code));
      else if (entry[77] && entry[59:0] == data[59:0]) copies++;
    end
  endtask

  // A new station sends one frame from port 1 while software inserts the same MAC and VID, the
  // frame's end swept from 400 ns before the insert command to 100 ns after it, so that its learn
  // meets the insert in the bank engine. A static insert must leave the static entry with its mask
  // whatever the order, and a dynamic insert the inserted mask or the learned port. The key must be
  // stored once.
  task learn_insert(int trials);
    int saved = env.axil.stall_max;
    real offset_min = 1.0e9;
    real offset_max = -1.0e9;
    int learned_last = 0;
    env.teach(1);
    env.axil.stall_max = 0;
    for (int k = 0; k < trials; k++) begin
      bit [47:0] mac = {8'h02, 8'h00, 8'hB0, 8'h00, 8'h00, 8'(k)};
      bit is_static = (k % 2 == 0);
      bit [127:0] data = mac_key(mac, 1);
      real lead = 400.0 - 500.0 * k / trials;
      realtime command_at;
      alk_frame f = env.make(1, env.station(0, 0), mac, 64);
      int code;
      int result_index;
      bit [127:0] entry;
      int copies;
      bit [31:0] status;
      bit ok;

      data[75:60] = 16'h0004;
      data[76] = is_static;
      data[77] = 1;
      for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
      env.axil.write_ok(ALK_REG_TBL_INDEX, 0);

      // the frame is queued so that it ends about lead ns before the command write
      env.core_cycles(64);
      fork
        begin
          #(800.0 - lead - 9 * env.mac_period[1]);
          env.rx[1].send(f);
        end
      join_none
      #(800.0);
      command_at = $realtime;
      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpInsert), 4'(TableMac)});
      env.axil.poll(ALK_REG_TBL_STATUS, 32'h3, 32'h2, 200, ok);
      if (!ok) fail($sformatf("insert %0d did not complete", k));
      env.axil.read_ok(ALK_REG_TBL_STATUS, status);
      if (status[3:2] != CodeOk) fail($sformatf("insert %0d answered %0d", k, status[3:2]));
      while (!f.sent) env.core_cycles(8);
      env.core_cycles(1000);
      if (f.end_time - command_at < offset_min) offset_min = f.end_time - command_at;
      if (f.end_time - command_at > offset_max) offset_max = f.end_time - command_at;
      if (is_static) env.model.add_static(mac, 1, 16'h0004, $realtime);

      table_read(TableMac, OpLookup, 0, mac_key(mac, 1), code, result_index, entry);
      if (code != CodeOk) begin
        fail($sformatf("%s insert of %012h racing a learn at %.1f ns: lookup answered %0d",
                       is_static ? "static" : "dynamic", mac, f.end_time - command_at, code));
        continue;
      end
      if (is_static && (!entry[76] || entry[75:60] != 16'h0004))
        fail($sformatf("static insert of %012h racing a learn at %.1f ns: entry static %0d mask %04h",
                       mac, f.end_time - command_at, entry[76], entry[75:60]));
      if (!is_static && (entry[76] || (entry[75:60] != 16'h0004 && entry[75:60] != 16'h0002)))
        fail($sformatf("dynamic insert of %012h racing a learn at %.1f ns: entry static %0d mask %04h",
                       mac, f.end_time - command_at, entry[76], entry[75:60]));
      if (!is_static && entry[75:60] == 16'h0002) learned_last++;
      copies_in_set(result_index, mac_key(mac, 1), copies);
      if (copies != 1)
        fail($sformatf("insert of %012h racing a learn at %.1f ns: key stored %0d times", mac,
                       f.end_time - command_at, copies));
    end
    env.axil.stall_max = saved;
    $display("learn and insert: %0d trials, frame ends %.1f to %.1f ns from the command write", trials,
             offset_min, offset_max);
    $display("learn and insert: %0d of %0d dynamic inserts ended with the learned port", learned_last,
             trials / 2);

    // frames to the static stations reach port 2 alone
    for (int k = 0; k < trials; k += 2)
      env.rx[3].send(env.make(3, {8'h02, 8'h00, 8'hB0, 8'h00, 8'h00, 8'(k)}, env.station(3, 0), 64));
    env.drain();
  endtask

  // Port 0 sends 64 to 128 B frames at line rate to a static station while software inserts it again
  // and again, alternating its mask between port 1 and ports 2 and 3. A frame whose lookup may meet an
  // insert must leave on exactly one of the two masks, the one before the insert or the one after it,
  // and every other frame on the mask in force.
  task write_lookup(int writes);
    bit [47:0] mac = {8'h02, 8'h00, 8'hB0, 8'h00, 8'h01, 8'h00};
    env.teach(1);
    env.mac_insert(mac, 1, 16'h0002);
    sending = 1;
    fork
      while (sending) begin
        if (env.rx[0].pending.size() < 2)
          env.rx[0].send(env.make(0, mac, env.station(0, 0), $urandom_range(128, 64)));
        env.mac_cycles(0, 1);
      end
    join_none
    env.core_cycles(2000);
    for (int k = 0; k < writes; k++) begin
      bit [15:0] mask = (k % 2 == 0) ? 16'h000C : 16'h0002;
      bit [127:0] data = mac_key(mac, 1);
      realtime sent_at;
      int code;
      int result_index;
      data[75:60] = mask;
      data[76] = 1;
      data[77] = 1;
      for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
      env.axil.write_ok(ALK_REG_TBL_INDEX, 0);
      sent_at = $realtime;
      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpInsert), 4'(TableMac)});
      begin
        bit [31:0] status;
        bit ok;
        env.axil.poll(ALK_REG_TBL_STATUS, 32'h3, 32'h2, 200, ok);
        if (!ok) fail($sformatf("insert %0d did not complete", k));
        env.axil.read_ok(ALK_REG_TBL_STATUS, status);
        if (status[3:2] != CodeOk) fail($sformatf("insert %0d answered %0d", k, status[3:2]));
      end
      env.model.add_static_racing(mac, 1, mask, sent_at, $realtime);

      // frames between the writes see one entry for certain
      env.core_cycles($urandom_range(3000, 1200));
    end
    sending = 0;
    env.drain();
  endtask

  // IRQ_STATUS.TBL_DONE is set and enabled. A VLAN table read is started, and the write of one to the
  // bit follows it one more cycle later in each trial, until a few clears have come after the command's
  // completion, so that one clear meets the completion in the same cycle. irq follows the status one cycle later, so each trial shows one of three outcomes: the
  // clear came first (irq falls and rises again), the two met (irq stays high), or the event came
  // first (irq falls and stays low). Ordered by the distance between the two writes, the outcomes
  // must run from the first kind to the third and pass through exactly one of the second.
  task irq_clear(int trials);
    int saved = env.axil.stall_max;
    int outcome[int];
    int distance_min = 1 << 30;
    int distance_max = -1;
    int after = 0;
    string text = "";
    env.teach(1);
    env.axil.stall_max = 0;
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 32'd1 << IrqTableDone);
    monitor();
    for (int k = 0; k < 400 && (k < trials || after < 4); k++) begin
      int code;
      int result_index;
      int from;
      int to;
      int distance;
      bit fell;
      int kind;
      bit [31:0] status;

      // the bit is set before each trial
      env.table_command(TableVlan, OpRead, 1, 0, code, result_index);
      env.core_cycles(20);
      if (!env.axil_vif.irq) fail("irq low with TBL_DONE set and enabled");

      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpRead), 4'(TableVlan)});
      from = write_cycle[ALK_REG_TBL_CMD];
      env.core_cycles(k);
      env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'd1 << IrqTableDone);
      distance = write_cycle[ALK_REG_IRQ_STATUS] - from;
      env.core_cycles(200);
      to = cycle;
      fell = 0;
      for (int c = write_cycle[ALK_REG_IRQ_STATUS]; c <= to; c++) if (!irq_at[c]) fell = 1;
      env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
      if (status[IrqTableDone] != irq_at[to])
        fail($sformatf("trial %0d: IRQ_STATUS.TBL_DONE %0d, irq %0d", k, status[IrqTableDone], irq_at[to]));
      kind = !irq_at[to] ? 3 : (fell ? 1 : 2);
      if (outcome.exists(distance) && outcome[distance] != kind)
        fail($sformatf("writes %0d cycles apart gave outcomes %0d and %0d", distance, outcome[distance], kind));
      outcome[distance] = kind;
      if (kind == 3) after++;
      if (distance < distance_min) distance_min = distance;
      if (distance > distance_max) distance_max = distance;
    end
    monitoring = 0;
    env.axil.stall_max = saved;
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);

    begin
      int met = 0;
      int last = 1;
      for (int d = distance_min; d <= distance_max; d++) begin
        if (!outcome.exists(d)) begin
          fail($sformatf("no trial with the writes %0d cycles apart", d));
          continue;
        end
        text = {text, $sformatf("%0d", outcome[d])};
        if (outcome[d] < last) fail($sformatf("writes %0d cycles apart: outcome %0d after %0d", d, outcome[d], last));
        if (outcome[d] == 2) met++;
        if (outcome[d] == 3 && last == 1)
          fail($sformatf("writes %0d cycles apart: the clear that met the event left the bit clear", d));
        last = outcome[d];
      end
      $display("interrupt clear: outcomes by distance %0d to %0d cycles: %s", distance_min, distance_max, text);
      if (outcome[distance_min] != 1 || outcome[distance_max] != 3)
        fail("the sweep did not reach from a clear before the event to one after it");
      if (met != 1) fail($sformatf("%0d distances where the clear met the event, expected 1", met));
    end
  endtask

  // Counters of every port read through the per-port window against the frames that surely and
  // those that possibly count after the last clear.
  task check_cleared_counters(realtime write_at, realtime swept_at, string what);
    for (int p = 0; p < num_ports; p++) begin
      bit [31:0] low;
      bit [31:0] high;
      longint value[4];
      longint least[4];
      longint most[4];
      realtime read_at = $realtime;
      for (int k = 0; k < 4; k++) begin
        bit [15:0] offset = (k < 2) ? 16'(4 * k) : 16'(4 * k + 8);
        env.axil.read_ok(env.counter_reg(p, offset), low);
        env.axil.read_ok(ALK_REG_CNT_HI, high);
        value[k] = {high, low};
        least[k] = 0;
        most[k] = 0;
      end

      // receive: the verdict follows the last beat
      foreach (env.rx[p].record[i]) begin
        alk_frame f = env.rx[p].record[i];
        if (!f.sent) continue;
        if (f.end_time >= swept_at && f.end_time + VerdictMax + UpdateMax < read_at) begin
          least[0]++;
          least[2] += alk_fwd_model::counted_len(f);
        end
        if (f.end_time + VerdictMax + UpdateMax >= write_at && f.end_time < read_at) begin
          most[0]++;
          most[2] += alk_fwd_model::counted_len(f);
        end
      end

      // transmit: the MAC accepting the first beat
      foreach (env.tx[p].frames[i]) begin
        alk_capture c = env.tx[p].frames[i];
        if (c.first_time >= swept_at && c.first_time + UpdateMax < read_at) begin
          least[1]++;
          least[3] += c.data.size();
        end
        if (c.first_time + UpdateMax >= write_at && c.first_time < read_at) begin
          most[1]++;
          most[3] += c.data.size();
        end
      end

      for (int k = 0; k < 4; k++)
        if (value[k] < least[k] || value[k] > most[k])
          fail($sformatf("%s: port %0d counter word %0d reads %0d, between %0d and %0d expected", what, p,
                         (k < 2) ? k : k + 2, value[k], least[k], most[k]));
    end
  endtask

  // Random unicast on every port while COUNTER_CTRL.CLEAR is written again and again, so that the
  // sweep meets counter updates. Each port's frame and octet counters are read after each sweep and
  // once the traffic has drained.
  task counter_clear(int clears);
    realtime write_at;
    realtime swept_at;
    env.teach(2);
    env.check_counters = 0;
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
    set_idle(2, 8);
    env.core_cycles(3000);
    for (int k = 0; k < clears; k++) begin
      bit [31:0] status;
      bit ok;
      write_at = $realtime;
      env.axil.write_ok(ALK_REG_COUNTER_CTRL, 1);
      env.axil.poll(ALK_REG_CNT_STATUS, 32'h1, 32'h0, 400, ok);
      swept_at = $realtime;
      if (!ok) fail($sformatf("clear %0d: CNT_STATUS.CLEARING still set", k));
      env.core_cycles($urandom_range(1500, 0));
      check_cleared_counters(write_at, swept_at, $sformatf("clear %0d during traffic", k));
    end
    sending = 0;
    env.drain();
    check_cleared_counters(write_at, swept_at, "after the traffic");
  endtask

  function void set_idle(int low, int high);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = low;
      env.rx[p].idle_max = high;
    end
  endfunction

  // A MAC table insert is running when a second command is written. The second is refused and
  // flagged, TBL_CMD still reads the insert, and the insert completes with its own entry.
  task table_busy(int trials);
    int saved = env.axil.stall_max;
    int refused = 0;
    env.teach(1);
    env.axil.stall_max = 0;
    for (int k = 0; k < trials; k++) begin
      bit [47:0] mac = {8'h02, 8'h00, 8'hB1, 8'h00, 8'h00, 8'(k)};
      bit [127:0] data = mac_key(mac, 1);
      bit [31:0] status;
      bit [31:0] command;
      int code;
      int result_index;
      bit [127:0] entry;
      bit ok;
      data[75:60] = 16'h0008;
      data[76] = 1;
      data[77] = 1;
      for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
      env.axil.write_ok(ALK_REG_TBL_INDEX, 0);
      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpInsert), 4'(TableMac)});
      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpDelete), 4'(TableMac)});
      env.axil.read_ok(ALK_REG_TBL_CMD, command);
      env.axil.poll(ALK_REG_TBL_STATUS, 32'h3, 32'h2, 200, ok);
      if (!ok) fail($sformatf("trial %0d: the insert did not complete", k));
      env.axil.read_ok(ALK_REG_TBL_STATUS, status);
      if (!status[4]) continue;
      refused++;
      if (command[6:0] != {3'(OpInsert), 4'(TableMac)})
        fail($sformatf("trial %0d: TBL_CMD reads %08h after a refused command, not the insert", k, command));
      if (status[3:2] != CodeOk) fail($sformatf("trial %0d: the insert answered %0d", k, status[3:2]));
      env.model.add_static(mac, 1, 16'h0008, $realtime);
      table_read(TableMac, OpLookup, 0, mac_key(mac, 1), code, result_index, entry);
      if (code != CodeOk || !entry[76] || entry[75:60] != 16'h0008)
        fail($sformatf("trial %0d: after the refused command the lookup answered %0d, static %0d mask %04h", k,
                       code, entry[76], entry[75:60]));
      expect_irq(IrqTableRefused, "TBL_REFUSED");
    end
    env.axil.stall_max = saved;
    $display("busy table: %0d of %0d second commands refused", refused, trials);
    if (refused == 0) fail("no command was written while the insert was busy");
    for (int k = 0; k < trials; k++)
      env.rx[1].send(env.make(1, {8'h02, 8'h00, 8'hB1, 8'h00, 8'h00, 8'(k)}, env.station(1, 0), 64));
    env.drain();
  endtask

  // A step requested right after TIME_CTRL.SET and again shortly before the set's lead ends is
  // refused, leaving the epoch. One requested after the lead is taken and applies. Whether the set
  // itself starts an epoch is not specified, so the epoch is read once the set has applied.
  task step_set();
    longint now;
    longint set_ns;
    longint step_at;
    bit [31:0] status;
    env.teach(1);
    read64(ALK_REG_SCHED_TIME_LO, now);
    set_ns = now + 100000;
    env.axil.write_ok(ALK_REG_TIME_SET_NS, 32'(set_ns % 1000000000));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_LO, 32'(set_ns / 1000000000));
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_HI, 0);
    env.axil.write_ok(ALK_REG_TIME_SET_FRAC, 0);
    env.axil.write_ok(ALK_REG_TIME_CTRL, 1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    step_epoch = status[7:4];
    step_refused("a step right after a time set");

    // the ideal clock follows the set to within a register read
    do read64(ALK_REG_SCHED_TIME_LO, now); while (now < set_ns);
    env.ptp.start($realtime, real'(now), 1.0);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    step_epoch = status[7:4];
    env.wait_ptp(real'(set_ns + CommitLead - 3000));
    step_refused("a step 3 us before the set's lead ends");

    env.wait_ptp(real'(set_ns + CommitLead + 3000));
    write64(ALK_REG_STEP_OFFSET_LO, 1000);
    env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (status[8] || !status[0]) fail($sformatf("a step 3 us after the set's lead: STEP_STATUS %08h", status));
    read64(ALK_REG_STEP_TIME_LO, step_at);
    void'(env.ptp.step($realtime, real'(step_at), 1000.0));
    step_epoch = (step_epoch + 1) % 16;
    wait_step_done();
    expect_irq(ALK_IRQ_STEP_APPLIED, "STEP_APPLIED");
    for (int p = 0; p < num_ports; p++)
      env.rx[p].send(env.make(p, env.station(other_port(p), 0), env.station(p, 0), 64));
    env.drain();
  endtask

  task step_refused(string what);
    bit [31:0] status;
    write64(ALK_REG_STEP_OFFSET_LO, 1000);
    env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    if (!status[8] || status[0]) fail($sformatf("%s: STEP_STATUS %08h, expected refused", what, status));
    if (status[7:4] != step_epoch) fail($sformatf("%s: epoch %0d, expected %0d", what, status[7:4], step_epoch));
    expect_irq(ALK_IRQ_STEP_REFUSED, "STEP_REFUSED");
  endtask

  // The gate control list of port 1 is committed, and while it is pending an entry of it is written
  // with every gate open. The write is refused, and the list runs as committed: class 7 frames to
  // port 1 start only in its open intervals.
  task gcl_pending();
    alk_list_config cfgs[int];
    alk_list_entry e;
    int code;
    bit refused;
    longint now;
    longint change;
    real check_start;
    env.teach(1);
    cfgs[3] = gate_pattern(future_base(60000), 4000, 1000, 1000);
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    e = new();
    e.states = 8'hFF;
    e.interval = 3000;
    write_gate_entry(1, 0, e, code);
    if (code != CodeRefused) fail($sformatf("gate list write while pending answered %0d", code));
    write_gate_entry(1, 1, e, code);
    if (code != CodeRefused) fail($sformatf("gate list write while pending answered %0d", code));
    wait_change(cfgs);
    change = model.gcl[1].configs[model.gcl[1].configs.size()-1].change_time;
    check_start = ptp_now();
    for (int k = 0; k < 40; k++) begin
      env.rx[0].send(frame_to(0, 1, $urandom_range(256, 64), 7));
      env.rx[2].send(frame_to(2, 1, $urandom_range(1518, 64), $urandom_range(6, 0)));
      env.core_cycles($urandom_range(600, 200));
    end
    env.drain();
    finish_gate_checks(check_start);
    if (gate_check.checked == 0) fail("no frame of port 1 was checked against its gates");
  endtask
endclass

// A clear of a stream's blocked flag meeting an oversize frame of that stream.
class alk_collide_psfp_tests extends alk_psfp_tests;
  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "collide_blocked";
  endfunction

  task run(string name, int frames);
    env.check_counters = 0;
    case (name)
      "collide_blocked": blocked_clear(frames > 0 ? frames : 40);
      default: fail($sformatf("unknown collision test %s", name));
    endcase
    env.errors += errors;
  endtask

  // Stream 5 (port 0 to port 2) blocks on frames over 256 B. In each trial its flag is set by a filter
  // write, and a second write clears it while an oversize frame of the stream ends between 600 ns before
  // and 200 ns after that write. Order is free, so the flag may end either way, but the frame must be
  // dropped, a short frame of the stream sent afterwards must pass exactly when the flag reads clear,
  // and the outcome may change with the frame's offset only once, within a band of 20 ns.
  task blocked_clear(int trials);
    alk_psfp_stream s;
    real cleared_last = -1.0e9;
    real set_first = 1.0e9;
    int set_count = 0;
    int dropped = 0;
    int saved = env.axil.stall_max;
    env.teach(1);
    s = make_stream(5, 0, 2, 0, 3, 256, -1, -1, 1);
    add_stream(s);
    clear_counters();
    env.axil.stall_max = 0;
    for (int k = 0; k < trials; k++) begin
      alk_frame big = stream_frame(s, $urandom_range(400, 300));
      alk_frame probe = stream_frame(s, 64);
      real lead = 600.0 - 800.0 * k / trials;
      realtime command_at;
      int code;
      bit [127:0] rdata;
      bit flag;

      write_filter(s.handle, s.filter, 1);
      for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, s.filter.pack(0) >> (32 * w));
      env.axil.write_ok(ALK_REG_TBL_INDEX, s.handle);
      env.core_cycles(64);
      fork
        begin
          #(1000.0 - lead - ((big.len() + 7) / 8 + 1) * env.mac_period[0]);
          env.rx[0].send(big);
        end
      join_none
      #(1000.0);
      command_at = $realtime;
      env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'(OpWrite), 4'(TableFilter)});
      begin
        bit [31:0] status;
        bit ok;
        env.axil.poll(ALK_REG_TBL_STATUS, 32'h3, 32'h2, 200, ok);
        env.axil.read_ok(ALK_REG_TBL_STATUS, status);
        if (!ok || status[3:2] != CodeOk) fail($sformatf("trial %0d: the clearing write answered %08h", k, status));
      end
      while (!big.sent) env.core_cycles(8);
      env.drain(2000.0);
      env.model.ibuf_drop[big.id] = 1;
      dropped++;

      table_op(TableFilter, OpRead, s.handle, 0, code, rdata);
      flag = rdata[35];
      if (flag) begin
        set_count++;
        if (big.end_time - command_at < set_first) set_first = big.end_time - command_at;
        env.model.ibuf_drop[probe.id] = 1;
        dropped++;
      end else if (big.end_time - command_at > cleared_last) cleared_last = big.end_time - command_at;
      env.rx[0].send(probe);
      env.drain(2000.0);
    end
    env.axil.stall_max = saved;
    model.set_filter(s.handle, s.filter, 0);

    // the frames that must have left, and every drop counted under a stream reason
    foreach (env.tx[2].frames[i]) begin
      int unsigned id = alk_frame::tag_of(env.tx[2].frames[i].data);
      if (env.model.ibuf_drop.exists(id)) fail($sformatf("frame %0d of stream 5 left although it was dropped", id));
    end
    begin
      bit [31:0] low;
      longint total = 0;
      for (int r = 7; r <= 8; r++) begin
        env.axil.read_ok(env.counter_reg(0, ALK_REG_CNT_DROP + 4 * r), low);
        total += low;
      end
      if (total != dropped)
        fail($sformatf("port 0 counts %0d drops for maximum SDU and blocking, %0d expected", total, dropped));
    end
    $display("blocked flag: %0d of %0d trials ended set, cleared up to %.1f ns, set from %.1f ns", set_count, trials,
             cleared_last, set_first);
    if (set_count == 0 || set_count == trials) fail("the sweep did not cross the meeting of the clear and the frame");
    if (cleared_last > set_first + 20.0)
      fail($sformatf("the flag ended clear with the frame at %.1f ns and set with it at %.1f ns", cleared_last,
                     set_first));
  endtask
endclass
