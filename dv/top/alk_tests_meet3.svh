class alk_meet3_tests extends alk_meet2_tests;
  localparam bit [23:0] PcpIdentity = 24'hFAC688;
  localparam int PcpProbe = 3;
  localparam int ClassPreempt = 5;
  localparam bit [31:0] DescsOpen = 32'h08000000;
  localparam bit [31:0] DescsClosed = 32'h00000000;
  localparam bit [31:0] SharedOpen = 32'h00010300;
  localparam bit [31:0] SharedClosed = 32'h000F0300;

  function new(alk_env env);
    super.new(env);
  endfunction

  // edges ahead of now that leave room to send a frame offset ns before a write
  function int lead(real offset, int room);
    return room + ((offset > 0.0) ? int'(offset / CorePeriod) : 0);
  endfunction

  static function bit known(string name);
    case (name)
      "meet3_pcp_map", "meet3_class_descs", "meet3_ibuf_shared", "meet3_pfc_levels", "meet3_set_words",
          "meet3_mgmt_mask", "meet3_mac_cfg_tx":
      return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    env.axil.stall_max = 0;
    case (name)
      "meet3_pcp_map": pcp_map();
      "meet3_class_descs": admission(ALK_REG_CLASS_DESCS, DescsClosed, DescsOpen, "CLASS_DESCS");
      "meet3_ibuf_shared": admission(ALK_REG_IBUF_SHARED, SharedClosed, SharedOpen, "IBUF_SHARED");
      "meet3_pfc_levels": pfc_levels();
      "meet3_set_words": set_words_meet();
      "meet3_mgmt_mask": mgmt_mask();
      "meet3_mac_cfg_tx": mac_cfg_tx();
      default: fail($sformatf("unknown meeting test %s", name));
    endcase
    env.errors += errors;
  endtask

  // 1. PORT_PCP_MAP while a frame of the port is received

  function bit [23:0] probe_map(int cls);
    bit [23:0] value = PcpIdentity;
    value[3*PcpProbe+:3] = 3'(cls);
    return value;
  endfunction

  // A 512-byte frame with PCP 3 from port 0 to port 2, whose MAC sends class 5 on the preemptable channel.
  // Port 0 maps PCP 3 to class 3 or class 5, so the channel shows the class the frame was given. The write
  // takes effect offset ns after the frame's first beat.
  task map_trial(bit to_preempt, real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 512, 1, 1, PcpProbe);
    bit [23:0] old_value = probe_map(to_preempt ? PcpProbe : ClassPreempt);
    bit [23:0] new_value = probe_map(to_preempt ? ClassPreempt : PcpProbe);
    int target;
    int write_edge;
    int classes[$];
    int channel = -1;
    bit [1:0] allowed = 0;
    real effect;
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_PCP_MAP), 32'(old_value));
    env.model.set_pcp_map(0, old_value, $realtime);
    env.core_cycles(20);
    target = env.axil.edge_now() + lead(offset, 60);
    fork
      send_first_beat_at(0, f, env.axil.edge_time(target) - offset);
    join_none
    env.axil.write_at(env.port_reg(0, ALK_REG_PORT_PCP_MAP), 32'(new_value), target, write_edge);
    effect = env.axil.edge_time(write_edge + 1);
    env.model.set_pcp_map(0, new_value, effect);
    wait_sent(f);
    env.drain(2000.0);
    foreach (env.tx[2].frames[i])
      if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) channel = env.tx[2].frames[i].channel;
    env.model.classes_of(f, classes);
    foreach (classes[i]) allowed[(classes[i] == ClassPreempt) ? 1 : 0] = 1;
    position = f.start_time - effect;
    took_new = (channel == (to_preempt ? 1 : 0));
    if (channel < 0)
      fail($sformatf("frame starting %.1f ns from a PCP map write never left port 2", position));
    else if (!allowed[channel])
      fail($sformatf("frame starting %.1f ns from a PCP map write of class %0d over %0d left on channel %0d",
                     position, new_value[3*PcpProbe+:3], old_value[3*PcpProbe+:3], channel));
  endtask

  task pcp_map();
    bit [31:0] preempt_value = 32'h200 | (32'd1 << (1 + ClassPreempt)) | 32'd1;
    int idle_edge;
    env.teach(1);
    env.tx[2].preempt_enable = 1;
    env.axil.write_ok(env.port_reg(2, ALK_REG_PORT_MAC_CFG), preempt_value);
    wait_cfg_idle(idle_edge);
    for (int direction = 0; direction < 2; direction++) begin
      real position[$];
      bit outcome[$];
      bit took_new;
      real at;
      for (real offset = -400.0; offset <= 1000.0; offset += 350.0) begin
        map_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
        map_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      check_crossing(position, outcome, $sformatf("PCP map %s against a frame", direction ? "to class 5" :
                                                  "back to class 3"), 0);
    end
    env.axil.write_ok(env.port_reg(0, ALK_REG_PORT_PCP_MAP), 32'(PcpIdentity));
    env.model.set_pcp_map(0, PcpIdentity, $realtime);
    env.axil.write_ok(env.port_reg(2, ALK_REG_PORT_MAC_CFG), 32'h200);
    env.drain();
  endtask

  // 2. CLASS_DESCS and IBUF_SHARED during admission

  // A 128-byte frame of class 0 from port 0 to port 2 with the register at a value that drops it or one
  // that admits it. The class 0 cell minimum is zero and its maximum 1,024, so that the register alone
  // decides. The write lands offset ns after the frame's last beat (ahead of it when negative).
  task admit_trial(bit [15:0] address, bit [31:0] closed, bit [31:0] open, bit opening, real offset,
                   output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 128);
    real last_beat_at;
    int target;
    int write_edge;
    bit forwarded = 0;
    env.axil.write_ok(address, opening ? closed : open);
    env.core_cycles(20);
    target = env.axil.edge_now() + lead(offset, 100);
    last_beat_at = env.axil.edge_time(target) - offset;
    fork
      send_first_beat_at(0, f, last_beat_at - 15 * env.mac_period[0]);
    join_none
    env.axil.write_at(address, opening ? open : closed, target, write_edge);
    wait_sent(f);
    env.drain(1500.0);
    foreach (env.tx[2].frames[i]) if (alk_frame::tag_of(env.tx[2].frames[i].data) == f.id) forwarded = 1;
    took_new = (forwarded == opening);
    position = env.axil.edge_time(write_edge + 1) - f.end_time;
    if (!forwarded) env.model.ibuf_drop[f.id] = 1;
    if (position < 0.0 && !took_new)
      fail($sformatf("frame ending %.1f ns after a write of %08h took effect was judged by %08h", -position,
                     opening ? open : closed, opening ? closed : open));
    if (position >= AdmitMargin && took_new)
      fail($sformatf("frame ending %.1f ns before a write of %08h was judged by it", position,
                     opening ? open : closed));
  endtask

  // levels of the class 0 word that decides a flow control trial, and the word that keeps out of it
  bit [15:0] level_address;
  bit [15:0] idle_address;
  bit [31:0] idle_levels;

  task trial(int kind, bit [15:0] address, bit [31:0] closed, bit [31:0] open, bit direction, real offset,
             output bit took_new, output real position);
    if (kind == 0) admit_trial(address, closed, open, direction, offset, took_new, position);
    else level_trial(offset, took_new, position);
  endtask

  // A coarse sweep finds where the outcome changes, and the write is then placed in each cycle around the
  // last beat and around that point.
  task sweep(int kind, bit [15:0] address, bit [31:0] closed, bit [31:0] open, bit direction, string what);
    real position[$];
    bit outcome[$];
    real low = 1.0e9;
    real high = -1.0e9;
    bit took_new;
    real at;
    for (real offset = -300.0; offset <= 2700.0; offset += (offset < 300.0) ? 600.0 : 1200.0) begin
      trial(kind, address, closed, open, direction, offset, took_new, at);
      position.push_back(-at);
      outcome.push_back(took_new);
      if (took_new && offset > high) high = offset;
      if (!took_new && offset < low) low = offset;
    end
    for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
      trial(kind, address, closed, open, direction, offset, took_new, at);
      position.push_back(-at);
      outcome.push_back(took_new);
    end
    if (low < 1.0e8 && high > -1.0e8) begin
      real lo = high;
      real hi = low;
      while (hi - lo > 4.0) begin
        real middle = (lo + hi) / 2.0;
        trial(kind, address, closed, open, direction, middle, took_new, at);
        position.push_back(-at);
        outcome.push_back(took_new);
        if (took_new) lo = middle;
        else hi = middle;
      end
      for (real offset = lo - 2.0; offset <= hi + 2.0; offset += 1.875) begin
        trial(kind, address, closed, open, direction, offset, took_new, at);
        position.push_back(-at);
        outcome.push_back(took_new);
      end
    end
    check_crossing(position, outcome, what, 0);
  endtask

  task admission(bit [15:0] address, bit [31:0] closed, bit [31:0] open, string what);
    env.teach(1);
    env.axil.write_ok(ALK_REG_CLASS_CELLS, CellsOpen);
    sweep(0, address, closed, open, 0, $sformatf("%s closed against admission", what));
    sweep(0, address, closed, open, 1, $sformatf("%s opened against admission", what));
    env.axil.write_ok(address, open);
    env.axil.write_ok(ALK_REG_CLASS_CELLS, 32'h04000020);
    if (address == ALK_REG_CLASS_DESCS) env.axil.write_ok(address, 32'h08000040);
    env.drain();
  endtask

  // 3. Flow control levels during admission

  function bit [31:0] levels(int xon, int xoff);
    return (32'(xon) << 16) | 32'(xoff);
  endfunction

  // Class 0 gets no output buffer space (its minimum 0 and the other classes' minimums summing to 512), so
  // its frames stay in the input buffer and its counts are exact.
  task hold_class0(bit hold);
    for (int c = 0; c < 8; c++)
      env.axil.write_ok(ALK_REG_OBUF_MIN + 4 * c, !hold ? 32 : (c == 0) ? 0 : (c == 1) ? 74 : 73);
  endtask

  // Lossless class 0 holds four 64-byte frames, so one cell and one descriptor each, under levels of XOFF 5
  // and XON 2. A fifth frame reaches XOFF by those levels. The write raises XOFF to 8, which leaves 5 in
  // the hysteresis band, so pfc_req of port 0 rises exactly when the fifth admission was evaluated with
  // the old levels. The write lands offset ns after the fifth frame's last beat.
  task level_trial(real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, env.station(2, 0), env.station(0, 0), 64);
    real last_beat_at;
    int target;
    int write_edge;
    bit [7:0] early;
    hold_class0(1);
    env.axil.write_ok(idle_address, idle_levels);
    env.axil.write_ok(level_address, levels(2, 5));
    env.core_cycles(100);
    env.rx[0].pause_seen = 0;
    for (int i = 0; i < 4; i++) env.rx[0].send(env.make(0, env.station(2, 0), env.station(0, 0), 64));
    while (env.rx[0].busy()) env.core_cycles(8);
    env.core_cycles(300);
    early = env.rx[0].pause_seen;
    target = env.axil.edge_now() + lead(offset, 100);
    last_beat_at = env.axil.edge_time(target) - offset;
    fork
      send_first_beat_at(0, f, last_beat_at - 7 * env.mac_period[0]);
    join_none
    env.axil.write_at(level_address, levels(2, 8), target, write_edge);
    wait_sent(f);
    env.core_cycles(800);
    took_new = !env.rx[0].pause_seen[0];
    position = env.axil.edge_time(write_edge + 1) - f.end_time;
    if (early != 0) fail($sformatf("pfc_req %02h with four frames held below XOFF", early));
    if (env.rx[0].pause_seen[7:1] != 0)
      fail($sformatf("pfc_req %02h asserted for lossy classes", env.rx[0].pause_seen));
    if (position < 0.0 && !took_new)
      fail($sformatf("frame ending %.1f ns after a level write took effect reached the old XOFF", -position));
    if (position >= AdmitMargin && took_new)
      fail($sformatf("frame ending %.1f ns before a level write was judged by the new levels", position));

    // release and drain
    env.axil.write_ok(level_address, levels(100, 200));
    hold_class0(0);
    env.drain(1500.0);
  endtask

  task pfc_levels();
    env.teach(1);
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h01);
    env.model.lossless_mask = 8'h01;
    level_address = ALK_REG_CLASS_DESC_PFC;
    idle_address = ALK_REG_CLASS_CELL_PFC;
    idle_levels = levels(1900, 2000);
    sweep(1, 0, 0, 0, 0, "descriptor XOFF raised against admission");
    level_address = ALK_REG_CLASS_CELL_PFC;
    idle_address = ALK_REG_CLASS_DESC_PFC;
    idle_levels = levels(3900, 4000);
    sweep(1, 0, 0, 0, 0, "cell XOFF raised against admission");
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC, levels(128, 256));
    env.axil.write_ok(ALK_REG_CLASS_DESC_PFC, levels(96, 224));
    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 0);
    env.model.lossless_mask = 0;
    env.drain();
  endtask

  // 4. Time set words while a set converts or is in its lead

  // One set word is written distance cycles from a taken set (ahead of it when negative), with a value 0.5 s
  // or 1 s away. The set must load the words of its own cycle, and the word must read back as written.
  task set_word_trial(int distance, bit seconds_word);
    longint value = longint'(ptp_now()) + 1000000;
    longint changed;
    bit [15:0] address;
    bit [31:0] word;
    bit [31:0] readback;
    int set_edge;
    int word_edge;
    real written_at;
    string what;
    if (seconds_word) begin
      changed = value + NsPerSecond;
      address = ALK_REG_TIME_SET_SEC_LO;
      word = 32'(changed / NsPerSecond);
    end else begin
      changed = (value / NsPerSecond) * NsPerSecond + (value % NsPerSecond + NsPerSecond / 2) % NsPerSecond;
      address = ALK_REG_TIME_SET_NS;
      word = 32'(changed % NsPerSecond);
    end
    set_words(value);
    if (distance < 0) begin
      env.axil.write_at(address, word, env.axil.edge_now() + 8, word_edge);
      env.axil.write_at(ALK_REG_TIME_CTRL, 1, word_edge - distance, set_edge);
    end else begin
      env.axil.write_at(ALK_REG_TIME_CTRL, 1, env.axil.edge_now() + 8, set_edge);
      env.axil.write_at(address, word, set_edge + distance, word_edge);
    end
    written_at = env.axil.edge_time(set_edge);
    step_epoch = (step_epoch + 1) % 16;
    what = $sformatf("%s written %0d cycles from a set", seconds_word ? "TIME_SET_SEC_LO" : "TIME_SET_NS",
                     word_edge - set_edge);
    env.axil.read_ok(address, readback);
    if (readback != word) fail($sformatf("%s: reads %08h, %08h written", what, readback, word));
    anchor_set((word_edge < set_edge) ? changed : value, written_at, what);
    expect_status(0, what);
    $display("set words: %s, the set took the %s value", what, (word_edge < set_edge) ? "new" : "old");
    env.wait_ptp(ptp_now() + SetLead + 2000);
  endtask

  task set_words_meet();
    int distances[$] = '{-3, 3, 40, 70, 8000};
    bit [31:0] status;
    env.teach(1);
    env.axil.read_ok(ALK_REG_STEP_STATUS, status);
    step_epoch = status[7:4];
    foreach (distances[k]) set_word_trial(distances[k], k % 2);
  endtask

  // 5. MGMT_MASK while a link-local frame is received

  // A 512-byte frame to 01-80-C2-00-00-0E from port 0, with MGMT_MASK switched between port 2 and port 3.
  // The write takes effect offset ns after the frame's first beat.
  task mgmt_trial(bit to_third, real offset, output bit took_new, output real position);
    alk_frame f = env.make(0, 48'h0180C200000E, env.station(0, 0), 512);
    bit [15:0] old_value = to_third ? 16'h0004 : 16'h0008;
    bit [15:0] new_value = to_third ? 16'h0008 : 16'h0004;
    int target;
    int write_edge;
    int masks[$];
    bit [15:0] seen = 0;
    bit [15:0] allowed[$];
    bit matched = 0;
    real effect;
    env.axil.write_ok(ALK_REG_MGMT_MASK, 32'(old_value));
    env.model.set_mgmt_mask(old_value, $realtime);
    env.core_cycles(20);
    target = env.axil.edge_now() + lead(offset, 60);
    fork
      send_first_beat_at(0, f, env.axil.edge_time(target) - offset);
    join_none
    env.axil.write_at(ALK_REG_MGMT_MASK, 32'(new_value), target, write_edge);
    effect = env.axil.edge_time(write_edge + 1);
    env.model.set_mgmt_mask(new_value, effect);
    wait_sent(f);
    env.drain(2000.0);
    foreach (env.tx[p]) foreach (env.tx[p].frames[i]) if (alk_frame::tag_of(env.tx[p].frames[i].data) == f.id) seen[p] = 1;
    env.model.mgmt_masks_of(f, masks);
    foreach (masks[i]) if (seen == 16'(masks[i])) matched = 1;
    took_new = (seen == new_value);
    position = f.start_time - effect;
    if (!matched)
      fail($sformatf("link-local frame starting %.1f ns from a write of MGMT_MASK %04h over %04h left on %04h",
                     position, new_value, old_value, seen));
  endtask

  task mgmt_mask();
    env.teach(1);
    for (int direction = 0; direction < 2; direction++) begin
      real position[$];
      bit outcome[$];
      bit took_new;
      real at;
      for (real offset = -400.0; offset <= 1000.0; offset += 350.0) begin
        mgmt_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      for (real offset = -8.0; offset <= 8.0; offset += 1.875) begin
        mgmt_trial(direction, offset, took_new, at);
        position.push_back(at);
        outcome.push_back(took_new);
      end
      check_crossing(position, outcome, $sformatf("MGMT_MASK set to port %0d against a link-local frame",
                                                  direction ? 3 : 2), 0);
    end
    env.axil.write_ok(ALK_REG_MGMT_MASK, 0);
    env.model.set_mgmt_mask(0, $realtime);
    env.drain();
  endtask

  // 6. PORT_MAC_CFG reaching the MAC domain while the port transmits

  function int channel_of(bit [31:0] value);
    return (value[0] && value[1 + ClassPreempt]) ? 1 : 0;
  endfunction

  // Six 800-byte class 5 frames from port 0 leave port 2 back to back, and the new value is written shift
  // cycles after the second has started. A frame whose first beat came before the write took effect must
  // keep the old channel, the class may move only once, and a frame sent once the train has left must take
  // the new channel.
  task tx_cfg_trial(int shift, bit [31:0] old_value, bit [31:0] new_value, ref real position[$],
                    ref bit outcome[$]);
    alk_frame sent[$];
    alk_frame late;
    int first = env.tx[2].frames.size();
    int write_edge;
    int idle_edge;
    real effect;
    real first_new = 1.0e18;
    real last_old = -1.0e18;
    int seen = 0;
    for (int i = 0; i < 6; i++) begin
      sent.push_back(env.make(0, env.station(2, 0), env.station(0, 0), 800, 1, 1, ClassPreempt));
      env.rx[0].send(sent[i]);
    end
    for (int i = 0; i < 20000 && env.tx[2].frames.size() < first + 2; i++) env.core_cycles(1);
    env.axil.write_at(env.port_reg(2, ALK_REG_PORT_MAC_CFG), new_value, env.axil.edge_now() + shift, write_edge);
    effect = env.axil.edge_time(write_edge + 1);
    wait_cfg_idle(idle_edge);
    for (int i = 0; i < 20000 && env.tx[2].frames.size() < first + 6; i++) env.core_cycles(8);
    for (int i = first; i < env.tx[2].frames.size(); i++) begin
      alk_capture c = env.tx[2].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      bit took_new = (c.channel == channel_of(new_value));
      bit ours = 0;
      foreach (sent[j]) if (sent[j].id == id) ours = 1;
      if (!ours) continue;
      seen++;
      position.push_back(c.first_time - effect);
      outcome.push_back(took_new);
      if (took_new && c.first_time < first_new) first_new = c.first_time;
      if (!took_new && c.first_time > last_old) last_old = c.first_time;
      if (c.first_time < effect && took_new)
        fail($sformatf("frame starting %.1f ns before a PORT_MAC_CFG write of %03h took its channel",
                       effect - c.first_time, new_value));
    end
    if (seen != 6) fail($sformatf("%0d of 6 class 5 frames left port 2", seen));
    if (last_old > first_new)
      fail($sformatf("class 5 went back to the channel of %03h %.1f ns after it had moved", old_value,
                     last_old - first_new));

    // a frame sent once the train has left
    env.drain(1000.0);
    first = env.tx[2].frames.size();
    late = env.make(0, env.station(2, 0), env.station(0, 0), 128, 1, 1, ClassPreempt);
    env.rx[0].send(late);
    for (int i = 0; i < 20000 && env.tx[2].frames.size() < first + 1; i++) env.core_cycles(8);
    if (env.tx[2].frames.size() < first + 1) fail("a class 5 frame after the train never left port 2");
    else if (env.tx[2].frames[first].channel != channel_of(new_value))
      fail($sformatf("a class 5 frame after the train left on channel %0d with PORT_MAC_CFG %03h",
                     env.tx[2].frames[first].channel, new_value));
  endtask

  task mac_cfg_tx();
    bit [31:0] express_value = 32'h200;
    bit [31:0] preempt_value = 32'h200 | (32'd1 << (1 + ClassPreempt)) | 32'd1;
    real position[$];
    bit outcome[$];
    int idle_edge;
    env.teach(1);
    env.tx[2].preempt_enable = 1;
    env.axil.write_ok(env.port_reg(2, ALK_REG_PORT_MAC_CFG), express_value);
    wait_cfg_idle(idle_edge);
    for (int k = 0; k < 12; k++) begin
      bit to_preempt = (k % 2 == 0);
      tx_cfg_trial(4 + 31 * k, to_preempt ? express_value : preempt_value, to_preempt ? preempt_value :
                   express_value, position, outcome);
      env.drain(1000.0);
    end
    check_crossing(position, outcome, "PORT_MAC_CFG against frames on the line", 0);
    env.axil.write_ok(env.port_reg(2, ALK_REG_PORT_MAC_CFG), express_value);
    env.drain();
  endtask
endclass
