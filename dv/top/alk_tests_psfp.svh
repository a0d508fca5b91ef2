typedef class alk_tests;

// one stream of a test: its key, its filter and where it goes
class alk_psfp_stream;
  int handle;
  int src;
  int dst;
  bit [47:0] da;
  int vid = 1;
  int pcp;
  alk_sfilter filter;
endclass

class alk_psfp_tests;
  alk_env env;
  alk_psfp_model model;
  int num_ports;
  int errors;

  localparam int TableStream = 2;
  localparam int TableFilter = 3;
  localparam int TablePool = 4;
  localparam int TableMeter = 5;
  localparam int TableGate = 8;
  localparam int OpRead = 0;
  localparam int OpWrite = 1;
  localparam int OpInsert = 3;
  localparam int CodeOk = 0;
  localparam int CodeRefused = 3;
  localparam longint CommitLead = 32768;
  localparam int MeterStateIndex = 256;
  localparam int GateOperIndex = 16'h8000;
  localparam bit [15:0] RegGateStatus = 16'h407C;
  localparam int SchedStatusPending = 0;

  alk_psfp_stream streams[$];
  alk_psfp_stream port_streams[16][$];
  alk_psfp_stream loose[16];

  // frames and captures from the last counter clear on
  int first_record[16];
  int first_capture[16];

  // verdicts of the model, by frame id
  alk_psfp_result results[int unsigned];
  int gate_unsure;
  int color_unsure;

  // the meter time of a frame is its last beat plus this latency, known to within the window
  real join_latency = 0.0;
  real join_window = 0.0;

  function new(alk_env env);
    this.env = env;
    num_ports = env.num_ports;
    model = new(num_ports, env.model);
  endfunction

  static function bit known(string name);
    case (name)
      "psfp_uc5", "psfp_gate_edges", "psfp_line_rate", "psfp_short_gate", "psfp_counters", "psfp_irq", "psfp_irq_learn":
      return 1;
      default: return 0;
    endcase
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= 30) $error("%s", text);
  endfunction

  // Every counter is compared here, so the environment's own comparison, which takes every drop
  // it did not predict for an input buffer drop, is left out.
  task run(string name, int frames);
    env.check_counters = 0;
    case (name)
      "psfp_uc5": use_case_5(frames > 0 ? frames : 120);
      "psfp_gate_edges": gate_edges(frames > 0 ? frames : 60);
      "psfp_line_rate": line_rate(frames > 0 ? frames : 300);
      "psfp_short_gate": short_gate(frames > 0 ? frames : 30);
      "psfp_counters": counters(frames > 0 ? frames : 60);
      "psfp_irq": interrupts();
      "psfp_irq_learn": interrupt_learn_drop(frames > 0 ? frames : 40);
      default: fail($sformatf("unknown stream test %s", name));
    endcase
    $display("%s: %0d stamps and %0d meter times within their uncertainty", name, gate_unsure, color_unsure);
    env.errors += errors;
  endtask

  // time

  function real ptp_now();
    return env.ptp.at($realtime);
  endfunction

  // tables

  task table_op(int table_id, int op, int index, bit [127:0] data, output int code, output bit [127:0] rdata);
    int result_index;
    env.table_command(table_id, op, index, data, code, result_index);
    rdata = 0;
    if (op == OpRead && code == CodeOk)
      for (int w = 0; w < 4; w++) begin
        bit [31:0] word;
        env.axil.read_ok(ALK_REG_TBL_DATA0 + 4 * w, word);
        rdata[32*w+:32] = word;
      end
  endtask

  task expect_code(int table_id, int op, int index, bit [127:0] data, int expected, string what);
    int code;
    bit [127:0] rdata;
    table_op(table_id, op, index, data, code, rdata);
    if (code != expected)
      fail($sformatf("%s: table %0d index %0d answered %0d, expected %0d", what, table_id, index, code, expected));
  endtask

  task add_stream(alk_psfp_stream s);
    bit [127:0] data = 0;
    data[47:0] = s.da;
    data[59:48] = s.vid[11:0];
    data[69:60] = s.handle[9:0];
    data[70] = 1;
    expect_code(TableStream, OpInsert, 0, data, CodeOk, "stream insert");
    write_filter(s.handle, s.filter);
    model.add_stream(s.da, s.vid, s.handle);
    streams.push_back(s);
  endtask

  task write_filter(int h, alk_sfilter f, bit blocked = 0);
    expect_code(TableFilter, OpWrite, h, f.pack(blocked), CodeOk, "filter write");
    model.set_filter(h, f, blocked);
  endtask

  task write_meter(int m, alk_meter_cfg c);
    expect_code(TableMeter, OpWrite, m, c.pack(), CodeOk, "meter write");
    model.set_meter(m, c, longint'(ptp_now()));
  endtask

  // the pool entries of the list, then both parameter words
  task write_gate(int g, alk_sgate_config c);
    foreach (c.entries[i]) begin
      expect_code(TablePool, OpWrite, c.start + i, c.entries[i].pack(), CodeOk, "pool write");
      model.set_pool(c.start + i, c.entries[i]);
    end
    expect_code(TableGate, OpWrite, 2 * g, c.word0(), CodeOk, "gate word 0");
    expect_code(TableGate, OpWrite, 2 * g + 1, c.word1(), CodeOk, "gate word 1");
    model.set_gate_admin(g, c);
  endtask

  // Commits the written gates. CurrentTime must be the schedule time of the write plus the lead.
  task commit_gates(output longint current_time, output bit refused);
    bit [31:0] status;
    bit [31:0] low;
    bit [31:0] high;
    real span_start;
    real span_end;
    int committed[$];
    int failed[$];
    env.axil.write_ok(ALK_REG_COMMIT_MASK, 32'h2);
    span_start = ptp_now();
    env.axil.write_ok(ALK_REG_COMMIT_CTRL, 1);
    span_end = ptp_now();
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    refused = status[1];
    current_time = 0;
    if (refused) return;
    env.axil.read_ok(ALK_REG_COMMIT_TIME_LO, low);
    env.axil.read_ok(ALK_REG_COMMIT_TIME_HI, high);
    current_time = {high, low};
    if (current_time - CommitLead < longint'($floor(
            span_start
        )) - 1 || current_time - CommitLead > longint'($ceil(
            span_end
        )) + 1)
      fail($sformatf(
           "commit time %0d, the write was between %.1f and %.1f plus the lead", current_time, span_start, span_end));
    model.commit(current_time, committed, failed);
    $display("stream gates committed at %0d: %0d gates, %0d refused", current_time, committed.size(), failed.size());
  endtask

  // Waits ends every committed gate has changed, then reads each gate's change time and state.
  task wait_gates(bit expect_error = 0);
    longint last_change = 0;
    bit [31:0] status;
    real deadline;
    foreach (model.gates[g]) begin
      alk_sgate_config c = model.last_config(g);
      if (c != null && c.change_time > last_change) last_change = c.change_time;
    end
    env.wait_ptp(real'(last_change) + 1000.0);
    deadline = ptp_now() + 100000.0;
    do begin
      env.axil.read_ok(RegGateStatus, status);
      if (status[SchedStatusPending]) env.core_cycles(200);
    end while (status[SchedStatusPending] && ptp_now() < deadline);
    if (status[SchedStatusPending]) fail("stream gates still pending long after their change time");
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[0]) fail("COMMIT_STATUS.PENDING still set after the stream gates changed");
    if (status[2] != expect_error)
      fail($sformatf("COMMIT_STATUS.CHANGE_ERROR %0d, expected %0d", status[2], expect_error));
    foreach (model.gates[g]) begin
      alk_sgate_config c = model.last_config(g);
      int code;
      bit [127:0] rdata;
      if (c == null) continue;
      table_op(TableGate, OpRead, 2 * g + 1, 0, code, rdata);
      if (code != CodeOk) fail($sformatf("gate %0d: word 1 read answered %0d", g, code));
      else if (rdata[127:64] != c.change_time)
        fail($sformatf("gate %0d: CHANGE %0d, model %0d", g, longint'(rdata[127:64]), c.change_time));
      else if (rdata[34]) fail($sformatf("gate %0d: PENDING after its change", g));
      table_op(TableGate, OpRead, GateOperIndex + 2 * g + 1, 0, code, rdata);
      if (code == CodeOk && rdata[35] != c.enable)
        fail($sformatf("gate %0d: OPERATIONAL %0d, expected %0d", g, rdata[35], c.enable));
    end
  endtask

  // frames

  function alk_frame stream_frame(alk_psfp_stream s, int len, bit dei = 0);
    alk_frame f = env.make(s.src, s.da, env.station(s.src, 0), len, 1, s.vid, s.pcp);
    f.dei = dei;
    if (dei) f.build(len);
    return f;
  endfunction

  // queues a frame so that its first beat's cycle begins within half a MAC cycle of stamp
  task send_stamped(alk_frame f, real stamp);
    int p = f.src;
    env.wait_ptp(stamp - env.mac_period[p] / 2.0);
    env.rx[p].send(f);
    while (!f.sent) env.mac_cycles(p, 1);
  endtask

  // a time at or after from when gate g stays open from margin before it to margin after it
  function real open_time(int g, real from, real margin);
    longint t = longint'(from);
    for (int i = 0; i < 10000; i++) begin
      alk_sgate_state s = model.gates[g].state_at(t);
      if (s.open && s.ends - s.since > 2 * margin) begin
        longint lo = s.since + longint'(margin);
        longint hi = s.ends - longint'(margin);
        if (t < lo) t = lo;
        if (t <= hi) return real'(t);
      end
      t = s.ends;
    end
    return from;
  endfunction

  // counters

  task clear_counters();
    bit [31:0] status;
    int tries = 0;
    env.drain(3000.0);
    env.axil.write_ok(ALK_REG_COUNTER_CTRL, 1);
    env.axil.read_ok(ALK_REG_CNT_STATUS, status);
    if (!status[0]) fail("CNT_STATUS.CLEARING not set after a clear");
    do begin
      env.core_cycles(100);
      env.axil.read_ok(ALK_REG_CNT_STATUS, status);
      tries++;
    end while (status[0] && tries < 200);
    if (status[0]) fail("counter clear still running after 20,000 cycles");
    foreach (env.rx[p]) first_record[p] = env.rx[p].record.size();
    foreach (env.tx[p]) first_capture[p] = env.tx[p].frames.size();
    model.clear_counters();
    results.delete();
  endtask

  // A counter through the window, its low word first. A selection that names no counter answers
  // SLVERR, which ok reports.
  task read_counter(int group, int index, int counter, output longint value, output bit ok);
    bit [31:0] low;
    bit [31:0] high;
    bit [ 1:0] resp;
    env.axil.write_ok(ALK_REG_CNT_SEL,
                      (group << ALK_CNT_SEL_GROUP_SHIFT) | (counter << ALK_CNT_SEL_COUNTER_SHIFT) | index);
    env.axil.read(ALK_REG_CNT_LO, low, resp);
    ok = (resp == 0);
    env.axil.read_ok(ALK_REG_CNT_HI, high);
    value = {high, low};
  endtask

  task check_counter(int group, int index, int counter, longint expected, string what, longint slack = 0);
    longint value;
    bit ok;
    read_counter(group, index, counter, value, ok);
    if (!ok) fail($sformatf("%s: counter %0d.%0d.%0d answered SLVERR", what, group, index, counter));
    else if (value > expected + slack || value < expected - slack)
      fail($sformatf(
           "%s: counter %0d.%0d.%0d reads %0d, model %0d%s",
           what,
           group,
           index,
           counter,
           value,
           expected,
           slack != 0 ? $sformatf(
               " within %0d", slack
           ) : ""
           ));
  endtask

  // the same counter through the port's own window
  task check_port_word(int port, int k, longint expected, string what);
    bit [31:0] low;
    bit [31:0] high;
    longint value;
    env.axil.read_ok(env.counter_reg(port, 16'(4 * k)), low);
    env.axil.read_ok(ALK_REG_CNT_HI, high);
    value = {high, low};
    if (value != expected)
      fail($sformatf("%s: port %0d word %0d reads %0d, model %0d", what, port, k, value, expected));
  endtask

  // Judges every frame sent since the clear in the order of its meter time, checks that each
  // left or not as judged, and marks the dropped ones for the scoreboard.
  task judge_frames();
    alk_frame all[$];
    bit [15:0] seen[int unsigned];
    foreach (env.tx[q])
      for (int i = first_capture[q]; i < env.tx[q].frames.size(); i++) begin
        int unsigned id = alk_frame::tag_of(env.tx[q].frames[i].data);
        if (!seen.exists(id)) seen[id] = 0;
        seen[id][q] = 1;
      end
    foreach (env.rx[p])
      for (int i = first_record[p]; i < env.rx[p].record.size(); i++)
        if (env.rx[p].record[i].sent && !results.exists(env.rx[p].record[i].id)) all.push_back(env.rx[p].record[i]);
    all.sort() with (item.end_time);
    foreach (all[i]) begin
      alk_frame f = all[i];
      bit left = seen.exists(f.id);
      alk_psfp_result r;
      r = model.judge(f, env.model.basic_reason(f), f.start_ptp, env.ptp.at(f.end_time) + join_latency, join_window,
                      left);
      results[f.id] = r;
      if (r.gate_unsure) gate_unsure++;
      if (r.color_unsure) begin
        color_unsure++;
        $display("%s: meter color %0d within the meter time uncertainty, %s", f.describe(), r.color,
                 left ? "left" : "dropped");
      end
      if (!r.forwarded) env.model.ibuf_drop[f.id] = 1;
      if (r.forwarded != left)
        fail($sformatf(
             "%s stamped %.1f: %s, model %s with reason %0d%s",
             f.describe(),
             f.start_ptp,
             left ? "left" : "dropped",
             r.forwarded ? "forwards it" : "drops it",
             r.reason,
             r.policed ? $sformatf(
                 " (filter %0d, color %0d)", r.filter, r.color
             ) : ""
             ));
    end
  endtask

  // frames so far judged before the configuration changes under them
  task settle();
    env.drain(3000.0);
    judge_frames();
  endtask

  // Every counter of every group against the verdicts and captures since the clear.
  task compare_counters(string what);
    longint rx_frames[16];
    longint rx_octets[16];
    longint tx_frames[16];
    longint tx_octets[16];
    longint drop_frames[16];
    longint drop_octets[16];
    longint drop_reason[16][16];
    longint tx_class[16][8];
    int used_meter[int];
    env.drain(5000.0);
    judge_frames();
    foreach (rx_frames[p]) begin
      rx_frames[p]   = 0;
      rx_octets[p]   = 0;
      tx_frames[p]   = 0;
      tx_octets[p]   = 0;
      drop_frames[p] = 0;
      drop_octets[p] = 0;
      for (int r = 0; r < 16; r++) drop_reason[p][r] = 0;
      for (int c = 0; c < 8; c++) tx_class[p][c] = 0;
    end
    foreach (env.rx[p])
      for (int i = first_record[p]; i < env.rx[p].record.size(); i++) begin
        alk_frame f = env.rx[p].record[i];
        alk_psfp_result r;
        if (!f.sent) continue;
        r = results[f.id];
        rx_frames[p]++;
        // a runt ends in the receive unit without its length, so it adds no octets
        if (f.len() >= 64) rx_octets[p] += alk_fwd_model::counted_len(f);
        if (r.reason != 0) begin
          drop_frames[p]++;
          if (f.len() >= 64) drop_octets[p] += alk_fwd_model::counted_len(f);
          drop_reason[p][r.reason]++;
        end
      end
    foreach (env.tx[q])
      for (int i = first_capture[q]; i < env.tx[q].frames.size(); i++) begin
        alk_capture  c = env.tx[q].frames[i];
        int unsigned id = alk_frame::tag_of(c.data);
        tx_frames[q]++;
        tx_octets[q] += c.data.size();
        if (results.exists(id)) tx_class[q][results[id].cls]++;
        else fail($sformatf("%s: port %0d sent a frame the test did not send", what, q));
      end

    for (int p = 0; p < num_ports; p++) begin
      longint expected[32];
      foreach (expected[k]) expected[k] = 0;
      expected[0] = rx_frames[p];
      expected[1] = tx_frames[p];
      expected[4] = rx_octets[p];
      expected[5] = tx_octets[p];
      expected[6] = drop_frames[p];
      expected[7] = drop_octets[p];
      for (int r = 0; r < 16; r++) expected[16+r] = drop_reason[p][r];
      for (int k = 0; k < 32; k++) begin
        if (k >= 10 && k < 16) continue;
        check_counter(ALK_CNT_GROUP_PORT, p, k, expected[k], what);
        check_port_word(p, k, expected[k], what);
      end
      for (int c = 0; c < 8; c++) begin
        check_counter(ALK_CNT_GROUP_CLASS, 8 * p + c, 0, tx_class[p][c], what);
        for (int k = 1; k < 4; k++) check_counter(ALK_CNT_GROUP_CLASS, 8 * p + c, k, 0, what);
      end
    end
    foreach (streams[i]) begin
      int h = streams[i].handle;
      for (int k = 0; k < 6; k++) check_counter(ALK_CNT_GROUP_STREAM, h, k, model.stream_count[h][k], what);
      if (streams[i].filter.meter_en) used_meter[streams[i].filter.meter] = 1;
    end
    foreach (used_meter[m])
      for (int k = 0; k < 3; k++) check_counter(ALK_CNT_GROUP_METER, m, k, model.meter_count[m][k], what, color_unsure);

    // an index no stream uses counts nothing
    check_counter(ALK_CNT_GROUP_STREAM, 1023, 0, 0, what);
    check_counter(ALK_CNT_GROUP_METER, 254, 2, 0, what);
    $display("%s: counters of %0d ports, %0d streams and %0d meters compared", what, num_ports, streams.size(),
             used_meter.size());
  endtask

  // The meter time of a frame against its last beat, from the LAST word of a meter that took it.
  task calibrate_join(alk_psfp_stream s);
    real low = 1.0e9;
    real high = -1.0e9;
    int code;
    bit [127:0] rdata;
    for (int i = 0; i < 8; i++) begin
      alk_frame f = stream_frame(s, $urandom_range(1518, 64));
      real seen;
      send_stamped(f, ptp_now() + 200.0 + $urandom_range(60, 0));
      env.core_cycles(600);
      table_op(TableMeter, OpRead, MeterStateIndex + s.filter.meter, 0, code, rdata);
      if (code != CodeOk) begin
        fail("meter state read refused");
        return;
      end
      seen = real'(longint'(rdata[127:64])) - env.ptp.at(f.end_time);
      if (seen < low) low = seen;
      if (seen > high) high = seen;
    end
    join_latency = (low + high) / 2.0;
    join_window  = (high - low) / 2.0 + 6.0;
    $display("meter time is the last beat plus %.1f to %.1f ns", low, high);
    if (low < 0.0) fail($sformatf("meter time %.1f ns before the frame's last beat", -low));
    if (high - low > 40.0) fail($sformatf("meter time spread of %.1f ns over single frames", high - low));
    env.drain(2000.0);
  endtask

  // streams, gates and meters

  function alk_psfp_stream make_stream(int handle, int src, int dst, int station, int pcp, int sdu = 0, int gate = -1,
                                       int meter = -1, bit block = 0);
    alk_psfp_stream s = new();
    s.handle = handle;
    s.src = src;
    s.dst = dst;
    s.da = env.station(dst, station);
    s.pcp = pcp;
    s.filter = new();
    s.filter.valid = 1;
    s.filter.sdu = sdu;
    s.filter.gate_en = (gate >= 0);
    s.filter.gate = (gate >= 0) ? gate : 0;
    s.filter.meter_en = (meter >= 0);
    s.filter.meter = (meter >= 0) ? meter : 0;
    s.filter.block_en = block;
    return s;
  endfunction

  function alk_meter_cfg meter_cfg(real cir, int cbs, real eir, int ebs, bit cf = 0, bit aware = 0,
                                   bit drop_yellow = 0);
    alk_meter_cfg c = new();
    c.cir = alk_meter_cfg::rate(cir);
    c.cbs = cbs;
    c.eir = alk_meter_cfg::rate(eir);
    c.ebs = ebs;
    c.cf = cf;
    c.color_aware = aware;
    c.drop_yellow = drop_yellow;
    return c;
  endfunction

  // a base time on a whole microsecond at least lead ns ahead
  function longint future_base(longint lead);
    longint t = longint'(ptp_now()) + lead;
    return ((t + 999) / 1000) * 1000;
  endfunction

  // tests

  // A camera stream from port 0 to port 2 sends oversize frames, frames outside its gate's open
  // interval and bursts above its meter's rates. Three conforming streams, one sharing the camera's
  // output at a higher priority, must keep every frame and their latency.
  task use_case_5(int frames);
    alk_psfp_stream camera;
    alk_psfp_stream good[$];
    alk_sgate_config gate;
    longint current_time;
    bit refused;
    real latency_alone[int];
    real latency_with[int];
    real calm_end;
    int camera_sent;

    env.teach(3);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = 0;
      env.rx[p].idle_max = 0;
    end
    write_meter(255, meter_cfg(10.0e9, 1000000, 0.0, 0));
    begin
      alk_psfp_stream probe = make_stream(1000, 1, 3, 2, 0, 0, -1, 255);
      add_stream(probe);
      calibrate_join(probe);
    end

    camera = make_stream(10, 0, 2, 0, 4, 1000, 3, 7);
    good.push_back(make_stream(11, 1, 2, 1, 6, 1522, 4, 8));
    good.push_back(make_stream(12, 3, 1, 1, 2, 1522, 5, 9));
    good.push_back(make_stream(13, 2, 3, 1, 1, 1518));
    write_meter(7, meter_cfg(300.0e6, 3000, 150.0e6, 2000));
    write_meter(8, meter_cfg(2.0e9, 20000, 0.0, 0));
    write_meter(9, meter_cfg(1.0e9, 10000, 1.0e9, 10000, 1));

    // camera window 12 us of a 20 us cycle, the sharing stream in the other 8 us, one gate with an IPV
    begin
      longint base = future_base(40000);
      alk_sgate_config c;
      gate = new();
      gate.base = base;
      gate.cycle = 20000;
      gate.start = 0;
      void'(gate.add(12000, 1));
      void'(gate.add(8000, 0));
      c = new();
      c.base = base % 20000;
      c.cycle = 20000;
      c.start = 8;
      c.init_open = 0;
      void'(c.add(12000, 0));
      void'(c.add(8000, 1));
      write_gate(4, c);
      c = new();
      c.base = base + 3000;
      c.cycle = 10000;
      c.start = 16;
      void'(c.add(10000, 1, 5));
      write_gate(5, c);
      write_gate(3, gate);
    end
    add_stream(camera);
    foreach (good[i]) add_stream(good[i]);
    commit_gates(current_time, refused);
    if (refused) fail("stream gate commit refused");
    wait_gates();
    clear_counters();

    // the conforming streams alone, then with the camera
    good_traffic(good, ptp_now() + 100000.0);
    env.drain(3000.0);
    collect_latency(good, latency_alone);
    calm_end = ptp_now();
    fork
      good_traffic(good, ptp_now() + 250000.0);
      camera_traffic(camera, frames, camera_sent);
    join
    settle();

    // blocking: the next oversize frame blocks the stream ends software rewrites its filter
    camera.filter.block_en = 1;
    write_filter(camera.handle, camera.filter);
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'(1) << ALK_IRQ_STREAM_BLOCKED);
    for (int i = 0; i < 6; i++) begin
      int len = (i == 1) ? 1400 : $urandom_range(900, 64);
      send_stamped(stream_frame(camera, len), open_time(3, ptp_now() + 1000.0, 1500.0));
    end
    settle();
    begin
      int code;
      bit [127:0] rdata;
      bit [31:0] status;
      table_op(TableFilter, OpRead, camera.handle, 0, code, rdata);
      if (!rdata[35]) fail("camera filter not BLOCKED after its oversize frame");
      env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
      if (!status[ALK_IRQ_STREAM_BLOCKED]) fail("IRQ_STATUS.STREAM_BLOCKED not set by the blocked camera");
    end
    camera.filter.block_en = 0;
    write_filter(camera.handle, camera.filter);
    for (int i = 0; i < 4; i++)
      send_stamped(stream_frame(camera, $urandom_range(900, 64)), open_time(3, ptp_now() + 1000.0, 1500.0));
    compare_counters("use case 5");

    // the conforming streams lost nothing and kept their latency
    collect_latency(good, latency_with, calm_end);
    foreach (good[i]) begin
      int h = good[i].handle;
      if (!latency_alone.exists(h) || !latency_with.exists(h)) begin
        fail($sformatf("stream %0d sent no frames in one of the phases", h));
        continue;
      end
      $display("stream %0d: worst latency %.1f ns alone, %.1f ns beside the camera", h, latency_alone[h],
               latency_with[h]);
      if (latency_with[h] > latency_alone[h] + 1000.0)
        fail($sformatf(
             "stream %0d: latency %.1f ns beside the camera, %.1f ns alone", h, latency_with[h], latency_alone[h]));
    end
    report_camera(camera);
  endtask

  function void report_camera(alk_psfp_stream camera);
    int by_reason[16];
    int yellow;
    foreach (results[id]) begin
      alk_psfp_result r = results[id];
      if (!r.policed || r.filter != camera.handle) continue;
      by_reason[r.reason]++;
      if (r.color == 1) yellow++;
    end
    $display("camera: %0d passed (%0d yellow), %0d oversize, %0d blocked, %0d outside the window, %0d red",
             by_reason[0], yellow, by_reason[7], by_reason[8], by_reason[9], by_reason[10]);
    if (by_reason[7] == 0 || by_reason[8] == 0 || by_reason[9] == 0 || by_reason[10] == 0 || yellow == 0)
      fail("the camera did not show every kind of misbehaviour");
  endfunction

  // Frames of each conforming stream well inside its gate's open intervals, one every few us.
  task good_traffic(alk_psfp_stream good[$], real ends);
    // a process of its own, so that the wait covers these feeders and not the drivers
    fork
      begin
        foreach (good[i]) begin
          automatic alk_psfp_stream s = good[i];
          fork
            while (ptp_now() < ends - 5000.0) begin
              alk_frame f = stream_frame(s, $urandom_range(1200, 64));
              real at = ptp_now() + $urandom_range(4000, 1500);
              if (s.filter.gate_en) at = open_time(s.filter.gate, at, 1600.0);
              send_stamped(f, at);
            end
          join_none
        end
        wait fork;
      end
    join
  endtask

  // edge_at traffic on every port at once
  task edge_traffic_all(int frames);
    fork
      begin
        for (int p = 0; p < num_ports; p++) begin
          automatic int q = p;
          fork
            edge_traffic(q, port_streams[q], frames);
          join_none
        end
        wait fork;
      end
    join
  endtask

  // worst latency from last beat in to first beat out of each stream's frames sent after from
  function void collect_latency(alk_psfp_stream good[$], ref real worst[int], input real from = 0.0);
    foreach (good[i]) begin
      alk_psfp_stream s = good[i];
      foreach (env.tx[s.dst].frames[k]) begin
        alk_capture  c = env.tx[s.dst].frames[k];
        int unsigned id = alk_frame::tag_of(c.data);
        foreach (env.rx[s.src].record[j]) begin
          alk_frame f = env.rx[s.src].record[j];
          if (f.id != id || f.da != s.da || env.ptp.at(f.start_time) < from) continue;
          if (!worst.exists(s.handle) || c.first_time - f.end_time > worst[s.handle])
            worst[s.handle] = c.first_time - f.end_time;
        end
      end
    end
  endfunction

  // bursts of two to seven frames, a quarter of them over the maximum SDU, at random places in the
  // gate cycle
  task camera_traffic(alk_psfp_stream camera, int frames, output int sent);
    sent = 0;
    while (sent < frames) begin
      int burst = $urandom_range(7, 2);
      env.wait_ptp(ptp_now() + $urandom_range(9000, 2000));
      for (int i = 0; i < burst && sent < frames; i++) begin
        int len = ($urandom_range(3, 0) == 0) ? $urandom_range(1518, 1001) : $urandom_range(1000, 64);
        env.rx[camera.src].send(stream_frame(camera, len));
        sent++;
      end
      while (env.rx[camera.src].busy()) env.mac_cycles(camera.src, 4);
    end
  endtask

  // Frames of the port's streams stamped within 100 ns either side of their gates' next opening
  // or closing, never closer than 8 ns, so that a replica within a nanosecond cannot move them
  // across the edge_at.
  task edge_traffic(int port, alk_psfp_stream mine[$], int frames);
    for (int i = 0; i < frames; i++) begin
      alk_psfp_stream s = mine[$urandom_range(mine.size()-1, 0)];
      longint opens[$];
      longint closes[$];
      real from = ptp_now() + 700.0;
      longint edge_at;
      int offset;
      model.gates[s.filter.gate].edges(longint'(from), longint'(from) + 40000, opens, closes);
      if (opens.size() == 0 && closes.size() == 0) begin
        send_stamped(stream_frame(s, $urandom_range(200, 64)), from);
        continue;
      end
      if (closes.size() == 0 || (opens.size() > 0 && $urandom_range(1, 0) == 0)) edge_at = opens[0];
      else edge_at = closes[0];
      offset = $urandom_range(100, 8);
      if ($urandom_range(1, 0) == 0) offset = -offset;
      send_stamped(stream_frame(s, $urandom_range(200, 64)), real'(edge_at + offset));
    end
  endtask

  // a gate of two to four intervals of 2 to 5 us, open and closed by turns, some open ones with
  // an IPV, the cycle cutting or holding the last interval, the base in the past or ahead
  function alk_sgate_config random_gate(int start);
    alk_sgate_config c = new();
    int count = $urandom_range(4, 2);
    longint sum = 0;
    bit open = $urandom_range(1, 0);
    c.start = start;
    for (int i = 0; i < count; i++) begin
      longint interval = 1000 * $urandom_range(5, 2);
      void'(c.add(interval, open, (open && $urandom_range(1, 0)) ? $urandom_range(7, 0) : -1));
      sum += interval;
      open = !open;
    end
    c.cycle = sum + 1000 * ($urandom_range(2, 0) - 1);
    c.init_open = $urandom_range(1, 0);
    c.base = $urandom_range(1, 0) ? future_base(40000) + 1000 * $urandom_range(20, 0) : 1000 * $urandom_range(30, 0);
    return c;
  endfunction

  // streams of every port on gates of their own, with frames around the gates' edges
  task gate_edges(int frames);
    int per_port = (num_ports > 8) ? 4 : 8;
    int station_of[16];
    longint current_time;
    bit refused;
    foreach (station_of[q]) station_of[q] = 0;
    for (int p = 0; p < num_ports; p++)
      for (int k = 0; k < per_port; k++) begin
        int g = p * per_port + k;
        int dst = (p + 1 + k % (num_ports - 1)) % num_ports;
        alk_psfp_stream s = make_stream(g, p, dst, station_of[dst]++, $urandom_range(7, 0), 0, g);
        write_gate(g, random_gate(8 * g));
        port_streams[p].push_back(s);
      end
    begin
      int most = 0;
      foreach (station_of[q]) if (station_of[q] > most) most = station_of[q];
      env.teach(most);
    end
    foreach (port_streams[p, k]) add_stream(port_streams[p][k]);
    commit_gates(current_time, refused);
    if (refused) fail("stream gate commit refused");
    wait_gates();
    clear_counters();
    edge_traffic_all(frames);
    compare_counters("gate edges");
    if (gate_unsure != 0)
      fail($sformatf("%0d frames stamped within %.0f ns of an edge", gate_unsure, model.stamp_margin));
  endtask

  // 64 B frames back to back on every port, each to a metered stream. Half the meters color green
  // or red and half yellow or red, so every color shows in whether the frame leaves.
  task line_rate(int frames);
    int per_pair = (num_ports > 4) ? 1 : 2;
    int handle = 0;

    // Every stream has a destination address of its own. Its station index carries bits 3:1 of the
    // output port in bits 7:5, which cancel in the stream identification hash, so no set takes more
    // than one stream.
    env.teach(1);
    write_meter(255, meter_cfg(10.0e9, 1000000, 0.0, 0));
    begin
      alk_psfp_stream probe = make_stream(1000, 0, 1, 31, 0, 0, -1, 255);
      env.rx[1].send(env.make(1, 48'hFFFFFFFFFFFF, probe.da, 64));
      env.drain(3000.0);
      add_stream(probe);
      calibrate_join(probe);
      // tails of every port can meet at the join, which takes a metered frame every second cycle
      join_window += 2.0 * 1.875 * num_ports + 10.0;
    end
    for (int p = 0; p < num_ports; p++)
      for (int q = 0; q < num_ports; q++) begin
        if (q == p) continue;
        for (int k = 0; k < per_pair; k++) begin
          alk_psfp_stream s = make_stream(
              handle, p, q, p * per_pair + k + 32 * (q >> 1), $urandom_range(7, 0), 0, -1, handle % 255
          );
          real rate = 1.0e6 * $urandom_range(1500, 200);
          int burst = $urandom_range(3000, 300);
          if (handle % 2 == 0) write_meter(handle % 255, meter_cfg(rate, burst, 0.0, 0));
          else write_meter(handle % 255, meter_cfg(0.0, 0, rate, burst));
          add_stream(s);
          port_streams[p].push_back(s);
          env.rx[q].send(env.make(q, 48'hFFFFFFFFFFFF, s.da, 64));
          handle++;
        end
      end
    clear_counters();
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = 0;
      env.rx[p].idle_max = 0;
    end
    for (int p = 0; p < num_ports; p++)
      for (int i = 0; i < frames; i++)
        env.rx[p].send(stream_frame(port_streams[p][$urandom_range(port_streams[p].size()-1, 0)], 64));
    compare_counters("line rate");
    begin
      int left = 0;
      int red = 0;
      int yellow = 0;
      foreach (results[id]) begin
        if (results[id].forwarded) left++;
        if (results[id].color == 2) red++;
        if (results[id].color == 1) yellow++;
      end
      $display("line rate: %0d frames judged, %0d left, %0d yellow, %0d red", results.size(), left, yellow, red);
      if (results.size() != frames * num_ports)
        fail($sformatf("%0d frames judged of %0d sent", results.size(), frames * num_ports));
    end
  endtask

  // The specification's shortest intervals and cycles, writes below them refused, and writes
  // refused while the gates are pending.
  task short_gate(int frames);
    alk_sgate_config shortest[$];
    longint current_time;
    bit refused;
    int code;
    bit [127:0] rdata;
    alk_sgate_entry e = new();

    env.teach(4);

    // table checks
    e.open = 1;
    e.ipv = 3;
    e.ipv_en = 1;
    e.interval = 1999;
    e.octet_max = 1234;
    expect_code(TablePool, OpWrite, 100, e.pack(), CodeRefused, "interval of 1999 ns");
    e.interval = 2000;
    expect_code(TablePool, OpWrite, 100, e.pack(), CodeOk, "interval of 2000 ns");
    table_op(TablePool, OpRead, 100, 0, code, rdata);
    begin
      bit [127:0] written = e.pack();
      if (code != CodeOk || rdata[95:0] != written[95:0])
        fail($sformatf("pool entry 100 reads %024h (code %0d), written %024h", rdata[95:0], code, written[95:0]));
    end
    expect_code(TablePool, OpWrite, GateOperIndex + 100, e.pack(), CodeRefused, "pool write with bit 15");
    begin
      alk_sgate_config c = new();
      c.base  = 0;
      c.cycle = 1999;
      expect_code(TableGate, OpWrite, 2 * 40, c.word0(), CodeRefused, "cycle of 1999 ns");
      c.cycle = 2000;
      expect_code(TableGate, OpWrite, 2 * 40, c.word0(), CodeOk, "cycle of 2000 ns");
      expect_code(TableGate, OpWrite, GateOperIndex + 2 * 40, c.word0(), CodeRefused, "gate write with bit 15");
      c.start = 2047;
      c.len   = 2;
      expect_code(TableGate, OpWrite, 2 * 40 + 1, c.word1(), CodeRefused, "list past the pool");
      c.start = 2046;
      expect_code(TableGate, OpWrite, 2 * 40 + 1, c.word1(), CodeOk, "list to the pool's end");
      // gate 40 would be committed with an unwritten list: take it back to disabled
      c.enable = 0;
      c.len = 0;
      c.start = 0;
      expect_code(TableGate, OpWrite, 2 * 40 + 1, c.word1(), CodeOk, "gate 40 disabled");
      model.set_gate_admin(40, c);
    end
    expect_code(TableMeter, OpWrite, MeterStateIndex + 3, 0, CodeRefused, "meter state write");

    // gates of the shortest intervals: two of 2 us, one of 2 us cut to 1 us by a 5 us cycle, one
    // 2 us cycle with one entry, one closed interval held past its 2 us by a 4.5 us cycle
    begin
      longint base = future_base(40000);
      alk_sgate_config c;
      c = new();
      c.start = 0;
      c.cycle = 4000;
      void'(c.add(2000, 1));
      void'(c.add(2000, 0));
      shortest.push_back(c);
      c = new();
      c.start = 4;
      c.cycle = 5000;
      void'(c.add(2000, 0));
      void'(c.add(2000, 1, 6));
      void'(c.add(2000, 0));
      shortest.push_back(c);
      c = new();
      c.start = 8;
      c.cycle = 2000;
      c.init_open = 0;
      void'(c.add(2000, 1, 2));
      shortest.push_back(c);
      c = new();
      c.start = 12;
      c.cycle = 4500;
      void'(c.add(2000, 1));
      void'(c.add(3000, 0));
      shortest.push_back(c);
      foreach (shortest[i]) begin
        shortest[i].base = base + 1000 * i;
        write_gate(i, shortest[i]);
      end
    end
    for (int p = 0; p < num_ports; p++)
      foreach (shortest[g]) begin
        alk_psfp_stream s = make_stream(
            16 * p + g, p, (p + 1 + g % (num_ports - 1)) % num_ports, g, $urandom_range(7, 0), 0, g
        );
        add_stream(s);
        port_streams[p].push_back(s);
      end
    commit_gates(current_time, refused);
    if (refused) fail("stream gate commit refused");
    begin
      bit [31:0] status;
      env.axil.read_ok(RegGateStatus, status);
      if (!status[SchedStatusPending]) fail("stream gate block not PENDING after a commit");
      expect_code(TablePool, OpWrite, 101, e.pack(), CodeRefused, "pool write while pending");
      expect_code(TableGate, OpWrite, 2 * 41, shortest[0].word0(), CodeRefused, "gate write while pending");
    end
    wait_gates();
    clear_counters();
    edge_traffic_all(frames);
    compare_counters("shortest intervals");
    if (gate_unsure != 0)
      fail($sformatf("%0d frames stamped within %.0f ns of an edge", gate_unsure, model.stamp_margin));
  endtask

  // Random traffic that gives every drop reason, with streams on gates, one with an octet budget,
  // meters of every kind, a blocking filter, a priority match and an invalid filter. The counters
  // are compared, cleared, found zero and compared again after more traffic.
  task counters(int frames);
    longint current_time;
    bit refused;
    env.teach(5);
    write_meter(255, meter_cfg(10.0e9, 1000000, 0.0, 0));
    begin
      alk_psfp_stream probe = make_stream(1000, 0, 1, 3, 0, 0, -1, 255);
      add_stream(probe);
      calibrate_join(probe);
    end

    env.axil.write_ok(env.port_reg(3 % num_ports, ALK_REG_PORT_MAX_LEN), 1500);
    env.model.max_len[3%num_ports] = 1500;
    env.vlan_write(20, 1, 16'h0003, 1);

    write_meter(0, meter_cfg(200.0e6, 2000, 100.0e6, 1500, 1));
    write_meter(1, meter_cfg(300.0e6, 3000, 300.0e6, 3000, 0, 1));
    write_meter(2, meter_cfg(150.0e6, 1600, 150.0e6, 1600, 0, 0, 1));
    begin
      alk_sgate_config c = new();
      c.base  = future_base(40000);
      c.cycle = 10000;
      c.start = 0;
      void'(c.add(6000, 1));
      void'(c.add(4000, 0));
      write_gate(0, c);
      c = new();
      c.base = 7000;
      c.cycle = 7000;
      c.start = 4;
      void'(c.add(3000, 0));
      void'(c.add(4000, 1, 7));
      write_gate(1, c);
      c = new();
      c.base = future_base(40000);
      c.cycle = 10000;
      c.start = 8;
      void'(c.add(8000, 1, -1, 3000));
      void'(c.add(2000, 0));
      write_gate(2, c);
    end
    begin
      alk_psfp_stream s = make_stream(400, 0, 2 % num_ports, 3, 4, 0, 2);
      add_stream(s);
      port_streams[0].push_back(s);
    end
    for (int p = 0; p < num_ports; p++) begin
      int q = (p + 1) % num_ports;
      int r = (p + 2) % num_ports;
      alk_psfp_stream s;
      case (p % 4)
        0: s = make_stream(100 + p, p, q, 0, 5, 800, 0, 0);
        1: s = make_stream(100 + p, p, q, 0, 3, 0, -1, 1);
        2: s = make_stream(100 + p, p, q, 0, 2, 1200, -1, -1, 1);
        default: s = make_stream(100 + p, p, q, 0, 6, 0, 1, 2);
      endcase
      add_stream(s);
      port_streams[p].push_back(s);
      write_meter(10 + p, meter_cfg(400.0e6, 2500, 200.0e6, 2000, 1));
      s = make_stream(200 + p, p, r, 1, 3, 1000, 0, 10 + p);
      s.filter.prio_en = 1;
      s.filter.prio = 3;
      add_stream(s);
      port_streams[p].push_back(s);
      loose[p] = make_stream(300 + p, p, r, 2, 0, 100);
      loose[p].filter.valid = 0;
      add_stream(loose[p]);
    end
    commit_gates(current_time, refused);
    if (refused) fail("stream gate commit refused");
    wait_gates();
    clear_counters();
    mixed_traffic(frames);
    compare_counters("random traffic");

    clear_counters();
    compare_counters("after a clear");
    mixed_traffic(frames / 2);
    compare_counters("after a clear and more traffic");

    // selections that name no counter
    begin
      bit [31:0] data;
      bit [1:0] resp;
      longint value;
      bit ok;
      read_counter(ALK_CNT_GROUP_PORT, 0, 12, value, ok);
      if (ok) fail("per-port counter 12 answered OKAY");
      read_counter(ALK_CNT_GROUP_PORT, num_ports, 0, value, ok);
      if (ok && num_ports < 16) fail($sformatf("per-port counter of port %0d answered OKAY", num_ports));
      read_counter(4, 0, 0, value, ok);
      if (ok) fail("counter group 4 answered OKAY");
      env.axil.read(env.counter_reg(0, 16'h2C), data, resp);
      if (resp != 2) fail($sformatf("per-port word 11 answered %0d", resp));
    end
  endtask

  // per port: frames of its streams, unpoliced unicast and broadcast, errored frames, runts, frames
  // over the port's maximum, an unknown VLAN and a VLAN the port is not a member of
  task mixed_traffic(int frames);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = 20;
      env.rx[p].idle_max = 300;
    end
    for (int p = 0; p < num_ports; p++)
      for (int i = 0; i < frames; i++) begin
        alk_frame f;
        int kind = $urandom_range(19, 0);
        alk_psfp_stream s = port_streams[p][$urandom_range(port_streams[p].size()-1, 0)];
        int dst = (p + 3) % num_ports;
        if (dst == p) dst = (p + 1) % num_ports;
        case (kind)
          0, 1, 2, 3, 4, 5, 6, 7: begin
            f = stream_frame(s, $urandom_range(1518, 64), $urandom_range(3, 0) == 0);
            if (s.filter.prio_en && $urandom_range(1, 0)) begin
              f.pcp = $urandom_range(7, 4);
              f.build(f.len());
            end
          end
          8: begin
            f = stream_frame(s, $urandom_range(1518, 64));
            f.mac_error = 1;
          end
          9: f = stream_frame(s, $urandom_range(2000, 1519));
          10: f = stream_frame(loose[p], $urandom_range(1518, 64));
          11: f = env.make(p, env.station(dst, 4), env.station(p, 0), $urandom_range(63, 20));
          12: f = env.make(p, 48'hFFFFFFFFFFFF, env.station(p, 0), $urandom_range(300, 64));
          13: f = env.make(p, env.station(dst, 4), env.station(p, 0), $urandom_range(1518, 64), 1, 77, 1);
          14: f = env.make(p, env.station(dst, 4), env.station(p, 0), $urandom_range(1518, 64), 1, 20, 1);
          default:
          f = env.make(p, env.station(dst, 4), env.station(p, 0), $urandom_range(1518, 64), 1, 1, $urandom_range(7, 0));
        endcase
        env.rx[p].send(f);
      end
    env.drain(3000.0);
  endtask

  // enables and clears one interrupt bit: set, no irq while disabled, irq once enabled, cleared
  // by a write of one unless it is a read-only bit
  task check_irq(int bit_index, string what, bit w1c = 1);
    bit [31:0] status;
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (!status[bit_index]) begin
      fail($sformatf("%s: IRQ_STATUS %08h, bit %0d not set", what, status, bit_index));
      return;
    end
    env.core_cycles(4);
    if (env.axil_vif.irq !== 1'b0) fail($sformatf("%s: irq high with IRQ_ENABLE clear", what));
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 32'(1) << bit_index);
    env.core_cycles(4);
    if (env.axil_vif.irq !== 1'b1) fail($sformatf("%s: irq low with its bit enabled", what));
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, ~(32'(1) << bit_index) & 32'h1FFF);
    env.core_cycles(4);
    if (env.axil_vif.irq !== 1'b0 && (status & ~(32'(1) << bit_index) & 32'h1FFF) == 0)
      fail($sformatf("%s: irq high with only the other bits enabled", what));
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 32'(1) << bit_index);
    if (w1c) begin
      env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'(1) << bit_index);
      env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
      if (status[bit_index]) fail($sformatf("%s: bit %0d still set after its write of one", what, bit_index));
      env.core_cycles(4);
      if (env.axil_vif.irq !== 1'b0) fail($sformatf("%s: irq high after the clear", what));
      env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);
    end
    $display("interrupt %0d (%s): set, masked, raised and %s", bit_index, what, w1c ? "cleared" : "left to its source");
  endtask

  task expect_irq_clear(int bit_index, string what);
    bit [31:0] status;
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (status[bit_index]) fail($sformatf("%s: IRQ_STATUS bit %0d set", what, bit_index));
    env.core_cycles(4);
    if (env.axil_vif.irq !== 1'b0) fail($sformatf("%s: irq high", what));
  endtask

  function alk_frame ptp_frame(int src, int dst, int seqid);
    alk_frame f = new();
    f.src = src;
    f.da = env.station(dst, 0);
    f.sa = env.station(src, 0);
    f.ptp = 1;
    f.msgtype = 0;
    f.seqid = seqid[15:0];
    f.build(100);
    return f;
  endfunction

  // Every source of IRQ_STATUS but the learn drop, each reached from the ports and registers.
  task interrupts();
    bit [31:0] status;
    bit [31:0] entry;
    longint current_time;
    bit refused;
    alk_sgate_config c;
    int code;
    bit [127:0] rdata;

    env.teach(1);
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'h1FFC);
    clear_counters();
    env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
    if (status != 0) fail($sformatf("IRQ_STATUS %08h after every bit was cleared", status));

    // time stamp FIFO pending: counted only while its slot is enabled, gone once read empty
    env.axil.write_ok(ALK_REG_TS_PENDING_EN, 0);
    env.rx[0].send(ptp_frame(0, 1, 11));
    env.drain(2000.0);
    env.axil.read_ok(ALK_REG_TS_PENDING, status);
    if (!status[0]) fail("TS_PENDING bit 0 clear after a PTP frame on port 0");
    expect_irq_clear(0, "time stamp pending while its slot is disabled");
    env.axil.write_ok(ALK_REG_TS_PENDING_EN, 1);
    check_irq(0, "time stamp pending", 0);
    do env.axil.read_ok(ALK_REG_TS_POP, entry); while (entry[31]);
    expect_irq_clear(0, "time stamp FIFO read empty");
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);

    // time stamp overflow on the 17th record of port 1
    env.axil.write_ok(ALK_REG_TS_OVERFLOW_EN, 32'h4);
    for (int i = 0; i < 17; i++) env.rx[1].send(ptp_frame(1, 0, 100 + i));
    env.drain(2000.0);
    env.axil.read_ok(ALK_REG_TS_OVERFLOW, status);
    if (!status[2]) fail($sformatf("TS_OVERFLOW %08h after 17 records on port 1", status));
    check_irq(1, "time stamp overflow", 0);
    env.axil.write_ok(ALK_REG_TS_OVERFLOW, 32'h4);
    expect_irq_clear(1, "time stamp overflow cleared");
    do env.axil.read_ok(ALK_REG_TS_POP + 4 * 2, entry); while (entry[31]);
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);

    // table done, and a command written while the engine is busy
    expect_code(TableFilter, OpRead, 5, 0, CodeOk, "filter read");
    check_irq(2, "table done");
    status = 0;
    begin
      int saved = env.axil.stall_max;
      env.axil.stall_max = 0;
      for (int attempt = 0; attempt < 4 && !status[3]; attempt++) begin
        int table_id = (attempt % 2 == 0) ? TableStream : 0;
        env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'd2, 4'(table_id)});
        env.axil.write_ok(ALK_REG_TBL_CMD, {25'd0, 3'd2, 4'(table_id)});
        env.core_cycles(200);
        env.axil.read_ok(ALK_REG_IRQ_STATUS, status);
      end
      env.axil.stall_max = saved;
      env.axil.read_ok(ALK_REG_TBL_STATUS, entry);
      if (!entry[4]) fail("TBL_STATUS.REFUSED_CMD clear after a command written while busy");
    end
    check_irq(3, "table command refused");
    env.axil.read_ok(ALK_REG_TBL_STATUS, entry);
    if (entry[4]) fail("TBL_STATUS.REFUSED_CMD still set after IRQ_STATUS.TBL_REFUSED was cleared");
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'h4);

    // commit done, commit refused while pending, change error of an enabled empty list
    c = new();
    c.base = future_base(40000);
    c.cycle = 10000;
    c.start = 0;
    void'(c.add(5000, 1));
    void'(c.add(5000, 0));
    write_gate(0, c);
    commit_gates(current_time, refused);
    if (refused) fail("stream gate commit refused");
    env.axil.write_ok(ALK_REG_COMMIT_CTRL, 1);
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (!status[1]) fail("a commit while the stream gates are pending was not refused");
    check_irq(5, "commit refused");
    wait_gates();
    env.core_cycles(20);
    check_irq(4, "commit done");
    c = new();
    c.cycle = 10000;
    c.start = 0;
    c.len = 0;
    expect_code(TableGate, OpWrite, 2 * 9, c.word0(), CodeOk, "gate 9 word 0");
    expect_code(TableGate, OpWrite, 2 * 9 + 1, c.word1(), CodeOk, "gate 9 word 1");
    model.set_gate_admin(9, c);
    commit_gates(current_time, refused);
    if (refused) fail("commit of the empty list refused");
    wait_gates(1);
    check_irq(6, "change error");
    env.axil.read_ok(ALK_REG_COMMIT_STATUS, status);
    if (status[2]) fail("COMMIT_STATUS.CHANGE_ERROR still set after IRQ_STATUS.CHANGE_ERROR was cleared");
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'h10);

    // step applied, and a step refused while one is pending; a step is refused in a commit's lead
    begin
      bit [31:0] low;
      bit [31:0] high;
      bit lead_done;
      env.axil.poll(ALK_REG_COMMIT_STATUS, 32'h8, 32'h0, 20000, lead_done);
      if (!lead_done) fail("COMMIT_STATUS.LEAD still set long after the commit");
      env.axil.write_ok(ALK_REG_STEP_OFFSET_LO, 1000);
      env.axil.write_ok(ALK_REG_STEP_OFFSET_HI, 0);
      env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
      env.axil.read_ok(ALK_REG_STEP_TIME_LO, low);
      env.axil.read_ok(ALK_REG_STEP_TIME_HI, high);
      void'(env.ptp.step($realtime, real'({high, low}), 1000.0));
      env.axil.write_ok(ALK_REG_STEP_CTRL, 1);
      env.axil.read_ok(ALK_REG_STEP_STATUS, status);
      if (!status[8]) fail("a step requested while one is pending was not refused");
      check_irq(8, "step refused");
      env.wait_ptp(real'({high, low}) + 3000.0);
      check_irq(7, "step applied");
    end

    // replica unlock after a reset of port 1, counted only while enabled
    env.axil.write_ok(ALK_REG_REPLICA_UNLOCK_EN, 0);
    env.mac_reset(1, 8);
    env.core_cycles(200);
    env.axil.read_ok(ALK_REG_REPLICA_UNLOCK, status);
    if (!status[1]) fail($sformatf("REPLICA_UNLOCK %08h after a reset of port 1", status));
    expect_irq_clear(9, "replica unlock while disabled");
    env.axil.write_ok(ALK_REG_REPLICA_UNLOCK_EN, 32'h2);
    check_irq(9, "replica unlocked", 0);
    env.axil.write_ok(ALK_REG_REPLICA_UNLOCK, 32'h2);
    expect_irq_clear(9, "replica unlock cleared");
    env.axil.write_ok(ALK_REG_IRQ_ENABLE, 0);
    env.drain(20000.0);

    // a stream that blocks on an oversize frame
    begin
      alk_psfp_stream s = make_stream(77, 2, 3, 0, 1, 500, -1, -1, 1);
      add_stream(s);
      env.rx[2].send(stream_frame(s, 400));
      env.rx[2].send(stream_frame(s, 600));
      env.rx[2].send(stream_frame(s, 300));
      env.drain(2000.0);
      check_irq(10, "stream blocked");
      table_op(TableFilter, OpRead, 77, 0, code, rdata);
      if (!rdata[35]) fail("filter 77 not BLOCKED after its oversize frame");
    end
    compare_counters("interrupt sources");

    // pulse per second: a time set just short of a second boundary
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'h1FFC);
    env.axil.write_ok(ALK_REG_TIME_SET_NS, 999990000);
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_LO, 5);
    env.axil.write_ok(ALK_REG_TIME_SET_SEC_HI, 0);
    env.axil.write_ok(ALK_REG_TIME_SET_FRAC, 0);
    env.axil.write_ok(ALK_REG_TIME_CTRL, 1);
    env.core_cycles(200);
    expect_irq_clear(12, "pulse per second low before the second");
    #(12000.0);
    check_irq(12, "pulse per second");
    env.core_cycles(2000);
    expect_irq_clear(12, "pulse per second high, no new edge_at");
  endtask

  // The learn storm of the forwarding tests. A storm frame needs three cycles of its MAC table bank (DA
  // read, SA read, learn write). On 16 ports a 64 B frame comes every 2.24 core cycles and learns are
  // dropped. On 4 ports one comes every 8.96 cycles, so every learn fits and the interrupt must stay clear.
  task interrupt_learn_drop(int rounds);
    alk_tests forwarding = new(env);
    bit [31:0] dropped;
    real cycles_per_frame = 1.0e9 / (1.875 * 14.881e6 * num_ports);
    env.check_counters = 1;
    env.axil.write_ok(ALK_REG_IRQ_STATUS, 32'h1FFC);
    forwarding.learn_storm(rounds);
    env.axil.read_ok(ALK_REG_CNT_LEARN_DROPS, dropped);
    $display("learn storm: %0d learns dropped, %.2f core cycles per frame", dropped, cycles_per_frame);
    if (cycles_per_frame >= 3.0) begin
      if (dropped != 0) fail($sformatf("%0d learns dropped with every learn fitting its bank", dropped));
      else expect_irq_clear(11, "no learn dropped");
    end else if (dropped == 0) fail("the storm dropped no learn, so the source was not reached");
    else check_irq(11, "learn dropped");
  endtask
endclass
