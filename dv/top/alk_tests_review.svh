// Design review cases at full load
class alk_review_tests;
  alk_env env;
  int num_ports;
  int errors;

  localparam real CorePeriod = 1.875;
  localparam int TableMac = 0;
  localparam int OpLookup = 2;
  localparam int OpDelete = 4;
  localparam int CodeOk = 0;
  localparam int CodeNotFound = 1;
  localparam int StatusTimeout = 5;

  // the register block gives up on a table owner after this many core cycles
  localparam int TableTimeout = 4095;

  // aging tick interval I = 2
  localparam int AgePeriod = 2048;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
  endfunction

  static function bit known(string name);
    case (name)
      "review_age_flood", "review_mac_reset_xoff": return 1;
      default: return 0;
    endcase
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 30) $error("%s", text);
  endfunction

  task run(string name, int frames);
    case (name)
      "review_age_flood": age_flood(frames > 0 ? frames : 250);
      "review_mac_reset_xoff": mac_reset_xoff(frames > 0 ? frames : 700);
      default: fail($sformatf("unknown review test %s", name));
    endcase
    env.errors += errors;
  endtask

  // MAC table access

  function bit [10:0] mac_hash(bit [47:0] mac, int vid);
    bit [59:0] key = {vid[11:0], mac};
    return key[10:0] ^ key[21:11] ^ key[32:22] ^ key[43:33] ^ key[54:44] ^ {6'b0, key[59:55]};
  endfunction

  // A command on the MAC table, with the core cycles from the TBL_CMD handshake to the first status
  // read that finds it done.
  task mac_command(int op, bit [47:0] mac, output int code, output int index, output bit [127:0] entry,
                   output int cycles, output bit timed_out);
    bit [127:0] data = 0;
    bit [31:0] status;
    int command_edge;
    int read_edge;
    bit done = 0;
    data[47:0]  = mac;
    data[59:48] = 1;
    for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
    env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(op), 4'(TableMac)}, env.axil.edge_now(), command_edge);
    while (!done) begin
      env.axil.read_at(ALK_REG_TBL_STATUS, env.axil.edge_now(), status, read_edge);
      done = !status[ALK_TBL_STATUS_BUSY] && status[ALK_TBL_STATUS_DONE];
      if (!done && read_edge - command_edge > 2 * TableTimeout) break;
    end
    cycles = read_edge - command_edge;
    code = status[3:2];
    index = status[31:16];
    timed_out = status[StatusTimeout];
    entry = 0;
    if (done && code == CodeOk)
      for (int w = 0; w < 4; w++) begin
        bit [31:0] word;
        env.axil.read_ok(ALK_REG_TBL_DATA0 + 4 * w, word);
        entry[32*w+:32] = word;
      end
    if (!done) fail($sformatf("MAC table op %0d on %012h still busy after %0d cycles", op, mac, cycles));
  endtask

  // Looks the key up and checks presence, port mask and set against the expectation.
  task expect_key(bit [47:0] mac, bit present, bit [15:0] mask, string what);
    int code;
    int index;
    int cycles;
    bit timed_out;
    bit [127:0] entry;
    mac_command(OpLookup, mac, code, index, entry, cycles, timed_out);
    if (timed_out) fail($sformatf("%s: LOOKUP of %012h timed out", what, mac));
    if (!present && code != CodeNotFound)
      fail($sformatf("%s: %012h answered %0d with mask %04h, expected absent", what, mac, code, entry[75:60]));
    if (present && code != CodeOk) fail($sformatf("%s: %012h answered %0d, expected present", what, mac, code));
    if (present && code == CodeOk &&
        (entry[75:60] != mask || entry[76] || index[12:2] != mac_hash(mac, 1)))
      fail($sformatf("%s: %012h at index %0d with mask %04h, static %0d, expected set %0d and mask %04h", what,
                     mac, index, entry[75:60], entry[76], mac_hash(mac, 1), mask));
  endtask

  task read_aged(output longint count);
    bit [31:0] value;
    env.axil.read_ok(ALK_REG_CNT_AGE, value);
    count = value;
  endtask

  // 1. Aging and a DELETE in the set of a hot station

  // Ports 1 to 15 send 64-byte frames at line rate to the station of port 0, whose entry stays
  // dynamic and is kept alive by the hits alone. Two other keys of its set are learned from port 5
  // just before the flood. One is deleted while the flood runs and the other is left to age. Class 0
  // is limited to 8 cells per input, so that the input buffers drop most frames and drain quickly.
  // Every frame may be dropped there but may leave only on port 0.
  task age_flood(int frames);
    bit [47:0] hot = env.station(0, 0);
    bit [47:0] deleted = hot ^ ((48'd1 << 33) | (48'd1 << 44));
    bit [47:0] aged = hot ^ ((48'd1 << 34) | (48'd1 << 45));
    alk_frame learner;
    realtime learned_by;
    realtime age_deadline;
    realtime flood_start;
    realtime flood_end;
    longint aged_before;
    longint aged_after;
    int code;
    int index;
    int cycles;
    bit timed_out;
    bit [127:0] entry;
    int captured_before;
    int captured;
    int removed_after_learn = -1;
    int removed_after_flood = -1;

    if (num_ports != 16) fail("the flood of one station needs fifteen senders");
    if (mac_hash(deleted, 1) != mac_hash(hot, 1) || mac_hash(aged, 1) != mac_hash(hot, 1))
      fail("the test keys are not in the set of the hot station");

    env.teach(1);
    env.axil.write_ok(ALK_REG_CLASS_CELLS, {5'd0, 11'd8, 5'd0, 11'd8});
    env.axil.write_ok(ALK_REG_AGE_PERIOD, AgePeriod);
    env.model.set_age_period(AgePeriod, 1, $realtime);
    read_aged(aged_before);

    // the two keys of the set, learned from port 5
    env.rx[5].send(env.make(5, env.station(6, 0), deleted, 64));
    learner = env.make(5, env.station(6, 0), aged, 64);
    env.rx[5].send(learner);
    while (!learner.sent) env.core_cycles(8);
    learned_by = learner.end_time + env.model.learn_max;
    age_deadline = learned_by + env.model.age_max;

    // flood
    for (int p = 1; p < num_ports; p++) begin
      env.rx[p].idle_min = 0;
      env.rx[p].idle_max = 0;
    end
    captured_before = env.tx[0].frames.size();
    flood_start = $realtime;
    for (int i = 0; i < frames; i++)
      for (int p = 1; p < num_ports; p++) begin
        alk_frame f = env.make(p, hot, env.station(p, 0), 64);
        env.model.whole_drop_allowed[f.id] = 1;
        env.rx[p].send(f);
      end
    flood_end = flood_start + frames * 67.2;
    if (age_deadline > flood_end - 1000.0)
      fail($sformatf("the flood ends %.0f ns after the aging deadline, too short", flood_end - age_deadline));

    // delete once the hot station is hit at the full rate
    while ($realtime < learned_by) env.core_cycles(16);
    mac_command(OpDelete, deleted, code, index, entry, cycles, timed_out);
    $display("age flood: DELETE in the hot set done after %0d cycles, index %0d", cycles, index);
    if (timed_out || code != CodeOk || cycles >= TableTimeout)
      fail($sformatf("DELETE in the hot set answered %0d after %0d cycles, time-out %0d", code, cycles, timed_out));
    else if (index[12:2] != mac_hash(hot, 1) || entry[47:0] != deleted || entry[76])
      fail($sformatf("DELETE removed %012h at index %0d, static %0d", entry[47:0], index, entry[76]));
    env.model.remove_entry(deleted, 1, $realtime);
    expect_key(deleted, 0, 0, "after the DELETE");
    expect_key(aged, 1, 16'h0020, "before its aging");

    // the untouched key must be aged out while the flood still runs
    while ($realtime < age_deadline) env.core_cycles(64);
    if ($realtime > flood_end) fail("the flood ended before the aging deadline");
    read_aged(aged_after);
    expect_key(aged, 0, 0, "at the aging deadline");
    expect_key(hot, 1, 16'h0001, "hot station at the aging deadline");
    if (aged_after - aged_before != 1)
      fail($sformatf("CNT_AGE counted %0d removals during the flood, expected 1", aged_after - aged_before));

    // egress of the hot port, shown for the record
    while (env.rx_busy()) env.core_cycles(64);
    captured = env.tx[0].frames.size() - captured_before;
    $display("age flood: %0d frames offered, %0d reached port 0 by the end of the flood, %0d aged in it", frames *
             (num_ports - 1), captured, aged_after - aged_before);

    // where the key outlived the flood, the time of its removal tells a slow sweep from a held one
    if (aged_after == aged_before) begin
      realtime quiet = $realtime;
      bit gone = 0;
      while (!gone && $realtime < quiet + 20000.0) begin
        mac_command(OpLookup, aged, code, index, entry, cycles, timed_out);
        gone = (code == CodeNotFound);
        if (!gone) env.core_cycles(256);
      end
      $display("age flood: untouched key %s %.0f ns after its learn, %.0f ns after the last flood frame",
               gone ? "removed" : "still present", $realtime - learner.end_time, $realtime - quiet);
      if (gone) begin
        removed_after_learn = int'($realtime - learner.end_time);
        removed_after_flood = int'($realtime - quiet);
      end
    end
    env.miss_fields = $sformatf("aged=%0d removed_after_learn_ns=%0d removed_after_flood_ns=%0d",
                                aged_after - aged_before, removed_after_learn, removed_after_flood);
    env.drain();
  endtask

  // 2. MAC reset of a port whose lossless class is above XOFF

  // Port 0 sends class 3 frames at line rate to port 2, whose MAC is stopped, until the partner is
  // paused with the class between its XOFF level and the end of its headroom. Port 0's MAC alone is
  // then reset. The reset is not reported to the model, because no frame may be lost. The input buffer
  // keeps its frames and no frame is on either wire of port 0.
  task mac_reset_xoff(int frames);
    localparam int Out = 2;
    localparam int ResetCycles = 24;

    // the output buffer takes 257 frames before the input buffer holds any, XOFF fires at 224
    // descriptors, and the partner may still start the 119 frames of the headroom
    localparam int TakenByOutput = 257;
    localparam int XoffDescriptors = 224;
    localparam int Headroom = 119;

    // leave reset within 16 cycles, then the synchronizer and request register (4) and pfc_req (1)
    localparam int ReleaseBound = 16 + 4 + 1;

    int sent;
    int reset_cycles = 0;
    int after_reset = -1;
    int first_change = -1;
    bit [7:0] first_value;
    int wrong_in_reset = 0;
    int released = 0;
    int resumed = 0;
    bit watching = 1;

    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
    env.teach(1);
    env.tx[Out].stopped = 1;
    env.rx[0].idle_min = 0;
    env.rx[0].idle_max = 0;
    for (int i = 0; i < frames; i++)
      env.rx[0].send(env.make(0, env.station(Out, 0), env.station(0, 0), 64, 1, 1, 3));
    while (env.rx[0].busy() && !env.rx[0].paused[3]) env.core_cycles(16);
    while (env.rx[0].mid_frame) env.mac_cycles(0, 1);
    env.mac_cycles(0, 8);
    sent = frames - env.rx[0].pending.size();
    $display("mac reset xoff: partner paused after %0d frames, XOFF due at frame %0d", sent,
             TakenByOutput + XoffDescriptors);
    if (!env.rx[0].paused[3] || env.mac[0].pfc_req !== 8'h08)
      fail($sformatf("class 3 not in XOFF before the reset, pfc_req %02h", env.mac[0].pfc_req));
    if (sent < TakenByOutput + XoffDescriptors - 4 || sent > TakenByOutput + XoffDescriptors + Headroom)
      fail($sformatf("the partner stopped after %0d frames, outside XOFF and its headroom", sent));

    // pfc_req and the partner, every MAC cycle of port 0
    fork
      while (watching) begin
        @(posedge env.mac[0].clk);
        if (env.mac[0].rst) begin
          reset_cycles++;
          // the reset reaches the logic two cycles in, and pfc_req is registered after it
          if (reset_cycles > 3 && env.mac[0].pfc_req !== 8'hFF) wrong_in_reset++;
        end else if (reset_cycles > 0) begin
          after_reset++;
          if (first_change < 0 && env.mac[0].pfc_req !== 8'hFF) begin
            first_change = after_reset;
            first_value = env.mac[0].pfc_req;
          end
          if (first_change >= 0 && env.mac[0].pfc_req[3] !== 1'b1) released++;
        end
        if (!env.rx[0].paused[3]) resumed++;
      end
    join_none

    env.rx[0].reset_request = ResetCycles;
    env.mac_cycles(0, 2);
    while (env.rx[0].in_reset) env.mac_cycles(0, 1);
    env.mac_cycles(0, 1000);
    watching = 0;
    env.mac_cycles(0, 1);

    $display("mac reset xoff: %0d reset cycles, first change %0d cycles after the reset to %02h", reset_cycles,
             first_change, first_value);
    if (wrong_in_reset != 0) fail($sformatf("pfc_req not all ones in %0d cycles of the reset", wrong_in_reset));
    if (first_change < 0) fail("pfc_req stayed all ones after the reset");
    else if (first_change > ReleaseBound || first_value !== 8'h08)
      fail($sformatf("first request after the reset %02h after %0d cycles, expected 08 within %0d", first_value,
                     first_change, ReleaseBound));
    if (released != 0) fail($sformatf("class 3 released in %0d cycles after the reset", released));
    if (resumed != 0) fail($sformatf("the partner resumed class 3 in %0d cycles", resumed));

    // output open again, every frame must leave
    env.tx[Out].stopped = 0;
    env.drain();
    if (env.rx[0].pending.size() != 0 || env.rx[0].paused[3])
      fail("port 0 was never resumed after the output drained");
  endtask
endclass

// 3. A stream of meter writes under line-rate metered traffic
class alk_review_psfp_tests extends alk_psfp_tests;
  localparam int MeterWritten = 200;
  localparam int FirstWrittenHandle = 900;

  // a meter write is applied in the cycle after its handshake and waits at most 15 cycles more
  localparam int WriteCycles = 17;
  localparam real WriteMargin = 5.0;
  localparam int WritesPerColor = 32;

  realtime write_from[$];
  realtime write_to[$];
  bit write_green[$];
  bit writing;
  int writes;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "review_meter_writes";
  endfunction

  task run(string name, int frames);
    env.check_counters = 0;
    case (name)
      "review_meter_writes": meter_writes(frames > 0 ? frames : 300);
      default: fail($sformatf("unknown review test %s", name));
    endcase
    env.errors += errors;
  endtask

  // The written meter goes between all green and all yellow every few writes, so that the count of
  // each color tells which write every frame followed. Each command waits only for the one before it,
  // and the data words are written again only where the color changes.
  task write_loop(alk_meter_cfg green_cfg, alk_meter_cfg yellow_cfg);
    bit [31:0] status;
    int command_edge;
    bit done;
    env.axil.write_ok(ALK_REG_TBL_INDEX, MeterWritten);
    while (writing) begin
      bit green = (writes / WritesPerColor) % 2;
      bit [127:0] word = green ? green_cfg.pack() : yellow_cfg.pack();
      if (writes % WritesPerColor == 0)
        for (int w = 0; w < 4; w++) env.axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, word[32*w+:32]);
      env.axil.write_at(ALK_REG_TBL_CMD, {25'd0, 3'(OpWrite), 4'(TableMeter)}, env.axil.edge_now(),
                        command_edge);
      write_from.push_back(env.ptp.at(env.axil.edge_time(command_edge)) - WriteMargin);
      write_to.push_back(env.ptp.at(env.axil.edge_time(command_edge + WriteCycles)) + WriteMargin);
      write_green.push_back(green);
      writes++;
      done = 0;
      for (int i = 0; i < 100 && !done; i++) begin
        env.axil.read_ok(ALK_REG_TBL_STATUS, status);
        done = !status[ALK_TBL_STATUS_BUSY] && status[ALK_TBL_STATUS_DONE];
      end
      if (!done || status[3:2] != CodeOk || status[5])
        fail($sformatf("meter write %0d answered %08h", writes, status));
    end
  endtask

  // Every port sends 64-byte frames at line rate, a quarter of them of a stream of the written meter
  // and the rest of streams whose meters are never written. The other meters must color exactly as
  // the model says, with the join window widened by the one grant slot that a write may take.
  task meter_writes(int frames);
    int per_pair = (num_ports > 4) ? 1 : 2;
    int handle = 0;
    alk_psfp_stream written[16];
    alk_meter_cfg green_cfg = meter_cfg(20.0e9, 100000, 0.0, 0);
    alk_meter_cfg yellow_cfg = meter_cfg(0.0, 0, 20.0e9, 100000);
    int total = 0;
    int sure_green = 0;
    int sure_yellow = 0;
    int unsure = 0;
    longint counts[3];
    bit ok;

    env.teach(1);
    write_meter(255, meter_cfg(10.0e9, 1000000, 0.0, 0));
    begin
      alk_psfp_stream probe = make_stream(1000, 0, 1, 31, 0, 0, -1, 255);
      env.rx[1].send(env.make(1, 48'hFFFFFFFFFFFF, probe.da, 64));
      env.drain(3000.0);
      add_stream(probe);
      calibrate_join(probe);
      join_window += 2.0 * 1.875 * num_ports + 10.0 + 2.0 * 1.875;
    end

    // streams of the other meters, as in the line rate test
    for (int p = 0; p < num_ports; p++)
      for (int q = 0; q < num_ports; q++) begin
        if (q == p) continue;
        for (int k = 0; k < per_pair; k++) begin
          alk_psfp_stream s = make_stream(
              handle, p, q, p * per_pair + k + 32 * (q >> 1), $urandom_range(7, 0), 0, -1, handle % MeterWritten
          );
          real rate = 1.0e6 * $urandom_range(1500, 200);
          int burst = $urandom_range(3000, 300);
          if (handle % 2 == 0) write_meter(handle % MeterWritten, meter_cfg(rate, burst, 0.0, 0));
          else write_meter(handle % MeterWritten, meter_cfg(0.0, 0, rate, burst));
          add_stream(s);
          port_streams[p].push_back(s);
          env.rx[q].send(env.make(q, 48'hFFFFFFFFFFFF, s.da, 64));
          handle++;
        end
      end

    // one stream of the written meter per port
    write_meter(MeterWritten, green_cfg);
    for (int p = 0; p < num_ports; p++) begin
      int q = (p + 1) % num_ports;
      written[p] = make_stream(FirstWrittenHandle + p, p, q, 16 + p + 32 * (q >> 1), $urandom_range(7, 0), 0, -1,
                               MeterWritten);
      add_stream(written[p]);
      env.rx[q].send(env.make(q, 48'hFFFFFFFFFFFF, written[p].da, 64));
    end
    clear_counters();

    foreach (env.rx[p]) begin
      env.rx[p].idle_min = 0;
      env.rx[p].idle_max = 0;
    end
    for (int p = 0; p < num_ports; p++)
      for (int i = 0; i < frames; i++) begin
        alk_psfp_stream s = ($urandom_range(3, 0) == 0) ? written[p] :
            port_streams[p][$urandom_range(port_streams[p].size() - 1, 0)];
        env.rx[p].send(stream_frame(s, 64));
      end

    // writes until the last frame has been taken
    env.axil.stall_max = 0;
    writes = 0;
    writing = 1;
    fork
      write_loop(green_cfg, yellow_cfg);
    join_none
    while (env.rx_busy()) env.core_cycles(64);
    env.core_cycles(200);
    writing = 0;
    env.core_cycles(400);
    settle();

    // Each frame of the written meter takes the configuration of the last write before its meter
    // time, and is unsure only where its meter time window overlaps a write of the other color.
    foreach (env.rx[p])
      for (int i = first_record[p]; i < env.rx[p].record.size(); i++) begin
        alk_frame f = env.rx[p].record[i];
        real low;
        real high;
        bit could_green = 1;
        bit could_yellow = 0;
        if (!f.sent || !results.exists(f.id) || results[f.id].meter != MeterWritten || !results[f.id].meter_en)
          continue;
        total++;
        low = env.ptp.at(f.end_time) + join_latency - join_window;
        high = env.ptp.at(f.end_time) + join_latency + join_window;
        foreach (write_from[w]) begin
          if (write_to[w] < low) begin
            could_green = write_green[w];
            could_yellow = !write_green[w];
          end else if (write_from[w] <= high) begin
            if (write_green[w]) could_green = 1;
            else could_yellow = 1;
          end
        end
        if (could_green && could_yellow) unsure++;
        else if (could_green) sure_green++;
        else sure_yellow++;
      end

    for (int c = 0; c < 3; c++) begin
      read_counter(ALK_CNT_GROUP_METER, MeterWritten, c, counts[c], ok);
      if (!ok) fail($sformatf("meter %0d counter %0d answered SLVERR", MeterWritten, c));
    end
    $display("meter writes: %0d writes, %0d frames of the written meter, %0d green and %0d yellow for sure, %0d unsure",
             writes, total, sure_green, sure_yellow, unsure);
    $display("meter writes: the written meter counted %0d green, %0d yellow and %0d red", counts[0], counts[1],
             counts[2]);
    if (writes < 50) fail($sformatf("only %0d meter writes during the traffic", writes));
    if (counts[0] + counts[1] + counts[2] != total || counts[2] != 0)
      fail($sformatf("the written meter colored %0d frames, %0d red, of %0d sent", counts[0] + counts[1] + counts[2],
                     counts[2], total));
    if (counts[0] < sure_green || counts[0] > sure_green + unsure || counts[1] < sure_yellow ||
        counts[1] > sure_yellow + unsure)
      fail($sformatf("the written meter counted %0d green and %0d yellow, the writes allow %0d to %0d green",
                     counts[0], counts[1], sure_green, sure_green + unsure));

    // the written meter is judged above, so the model takes its counts before the full comparison
    for (int c = 0; c < 3; c++) model.meter_count[MeterWritten][c] = counts[c];
    compare_counters("meter writes");
  endtask
endclass
