// per-port counters of one port, and the class counters of one class of it
class alk_port_counts;
  longint value[int];

  function void add(int key, longint amount);
    if (!value.exists(key)) value[key] = 0;
    value[key] += amount;
  endfunction

  function longint get(int key);
    return value.exists(key) ? value[key] : 0;
  endfunction
endclass

// Port resets that cut a frame in either direction, the records the MAC half of the port sends across
// at such a reset, and octet counts of frames longer than the widest PORT_MAX_LEN.
class alk_reset_count_tests extends alk_sched_tests;
  localparam int ClassTx = 'h100;
  localparam int ClassDiscards = 'h102;
  localparam real StampLimit = 1.875;

  // a frame is optional at the scoreboard until this long after a reset of its ports ends
  localparam realtime ResetMargin = 2500.0;

  int offsets[$];
  int trials;

  // first captures of every port not yet looked at by a trial
  int seen_captures[16];

  function new(alk_env env);
    super.new(env);
    offsets = '{ALK_REG_CNT_RX_FRAMES, ALK_REG_CNT_TX_FRAMES, ALK_REG_CNT_IBUF_DROPS, ALK_REG_CNT_OBUF_DISCARDS,
                ALK_REG_CNT_RX_OCTETS, ALK_REG_CNT_TX_OCTETS, ALK_REG_CNT_DROP_FRAMES, ALK_REG_CNT_DROP_OCTETS};
    for (int r = 1; r <= 10; r++) offsets.push_back(ALK_REG_CNT_DROP + 4 * r);
  endfunction

  static function bit known(string name);
    case (name)
      "reset_rx_cut", "reset_tx_cut", "reset_ts_records", "long_octets": return 1;
      default: return 0;
    endcase
  endfunction

  task run(string name, int frames);
    case (name)
      "reset_rx_cut": reset_rx_cut();
      "reset_tx_cut": reset_tx_cut();
      "reset_ts_records": reset_ts_records();
      "long_octets": long_octets(frames > 0 ? frames : 6);
      default: fail($sformatf("unknown reset counting test %s", name));
    endcase
    env.errors += errors;
  endtask

  // counters

  function string counter_name(int offset);
    case (offset)
      ALK_REG_CNT_RX_FRAMES: return "CNT_RX_FRAMES";
      ALK_REG_CNT_TX_FRAMES: return "CNT_TX_FRAMES";
      ALK_REG_CNT_IBUF_DROPS: return "CNT_IBUF_DROPS";
      ALK_REG_CNT_OBUF_DISCARDS: return "CNT_OBUF_DISCARDS";
      ALK_REG_CNT_RX_OCTETS: return "CNT_RX_OCTETS";
      ALK_REG_CNT_TX_OCTETS: return "CNT_TX_OCTETS";
      ALK_REG_CNT_DROP_FRAMES: return "CNT_DROP_FRAMES";
      ALK_REG_CNT_DROP_OCTETS: return "CNT_DROP_OCTETS";
      ClassTx: return "class transmitted frames";
      ClassDiscards: return "class obuf discards";
      default: return $sformatf("CNT_DROP[%0d]", (offset - ALK_REG_CNT_DROP) / 4);
    endcase
  endfunction

  task read_counter(bit [15:0] addr, output longint value);
    bit [31:0] low;
    bit [31:0] high;
    env.axil.read_ok(addr, low);
    env.axil.read_ok(ALK_REG_CNT_HI, high);
    value = {high, low};
  endtask

  task snapshot(int port, int cls, output alk_port_counts counts);
    counts = new();
    foreach (offsets[i]) read_counter(env.counter_reg(port, offsets[i]), counts.value[offsets[i]]);
    if (cls < 0) return;
    for (int counter = 0; counter <= 2; counter += 2) begin
      env.axil.write_ok(ALK_REG_CNT_SEL, (ALK_CNT_GROUP_CLASS << ALK_CNT_SEL_GROUP_SHIFT) |
                                         (counter << ALK_CNT_SEL_COUNTER_SHIFT) | (8 * port + cls));
      read_counter(ALK_REG_CNT_LO, counts.value['h100+counter]);
    end
  endtask

  // Every counter of both snapshots must have moved by its expected step, and by nothing where none
  // is given.
  function void check_steps(string what, int port, alk_port_counts old_counts, alk_port_counts new_counts,
                            alk_port_counts step);
    foreach (old_counts.value[k]) begin
      longint expected = step.get(k);
      longint moved = new_counts.value[k] - old_counts.value[k];
      if (moved != expected)
        fail($sformatf("%s: port %0d %s moved by %0d, expected %0d", what, port, counter_name(k), moved,
                       expected));
    end
  endfunction

  // port state

  function void idle(int low, int high);
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = low;
      env.rx[p].idle_max = high;
    end
  endfunction

  // Waits for the driver's own reset to start and end, and tells the model about it.
  task wait_cut(int port, int cuts_before, realtime limit_ns, output bit cut);
    realtime deadline = $realtime + limit_ns;
    while (env.rx[port].cuts == cuts_before && $realtime < deadline) env.mac_cycles(port, 1);
    cut = env.rx[port].cuts != cuts_before;
    if (!cut) begin
      env.rx[port].disarm_cuts();
      return;
    end
    while (env.rx[port].in_reset) env.mac_cycles(port, 1);
    env.model.mac_reset(port, env.rx[port].reset_start, env.rx[port].reset_end);
  endtask

  // Out of reset, replica locked and configuration delivered, then past the model's reset margin.
  task wait_port_ready(int port);
    bit [31:0] status;
    bit [31:0] locked;
    realtime deadline = $realtime + 200000.0;
    do begin
      env.core_cycles(100);
      env.axil.read_ok(env.port_reg(port, ALK_REG_PORT_STATUS), status);
      env.axil.read_ok(ALK_REG_REPLICA_LOCKED, locked);
    end while ((status[1:0] != 0 || !locked[port]) && $realtime < deadline);
    if (status[1:0] != 0 || !locked[port])
      fail($sformatf("port %0d not back 200 us after its reset: PORT_STATUS %08h, REPLICA_LOCKED %08h", port,
                     status, locked));
    while ($realtime < env.rx[port].reset_end + ResetMargin) env.core_cycles(16);
  endtask

  // Every frame the MACs picked has ended and its counter updates have landed. Drain alone can return
  // while a dropped frame is still on the wire.
  task settle();
    bit busy;
    do begin
      busy = env.rx_busy();
      foreach (env.rx[p]) foreach (env.rx[p].record[i]) if (!env.rx[p].record[i].sent) busy = 1;
      if (busy) env.core_cycles(64);
    end while (busy);
    env.core_cycles(800);
  endtask

  // number of copies of a frame captured on port, and the total over every port
  function int copies_on(alk_frame f, int port);
    int n = 0;
    foreach (env.tx[port].frames[i]) if (alk_frame::tag_of(env.tx[port].frames[i].data) == f.id) n++;
    return n;
  endfunction

  function int copies(alk_frame f);
    int n = 0;
    foreach (env.tx[q]) n += copies_on(f, q);
    return n;
  endfunction

  function alk_capture capture_of(alk_frame f, int port);
    foreach (env.tx[port].frames[i])
    if (alk_frame::tag_of(env.tx[port].frames[i].data) == f.id) return env.tx[port].frames[i];
    return null;
  endfunction

  function void expect_copies(alk_frame f, int port, int n, string what);
    if (copies_on(f, port) != n || copies(f) != n)
      fail($sformatf("%s: %s left %0d times, %0d on port %0d, expected %0d there and nowhere else", what,
                     f.describe(), copies(f), copies_on(f, port), port, n));
  endfunction

  // light traffic among the ports other than the one reset, checked by the scoreboard
  task side_traffic(int avoid, int count);
    for (int i = 0; i < count; i++)
      for (int p = 0; p < num_ports; p++) begin
        int q;
        if (p == avoid) continue;
        do q = other_port(p); while (q == avoid);
        env.rx[p].send(env.make_random(p, env.station(q, 0), env.station(p, 0)));
      end
  endtask

  function alk_frame ptp_frame(int src, int dst, int len, int pcp = 0);
    alk_frame f = new();
    f.src = src;
    f.da = env.station(dst, 0);
    f.sa = env.station(src, 0);
    f.ntags = 0;
    f.pcp = pcp;
    f.ptp = 1;
    f.msgtype = 4'($urandom_range(3, 0));
    f.seqid = f.id[15:0];
    f.build(len);
    return f;
  endfunction

  // Time stamp records of a port and direction that belong to a frame. A record must carry the frame's
  // message type and a time within the specification's bound of the frame's first beat.
  function int stamps_of(alk_frame f, int port, int dir, real first_ptp, string what);
    int n = 0;
    foreach (env.ts_records[i]) begin
      alk_ts_record r = env.ts_records[i];
      real error;
      if (r.used || r.port != port || r.dir != dir || r.seqid != f.seqid) continue;
      r.used = 1;
      n++;
      error = r.time_ns - first_ptp;
      if (r.msgtype != f.msgtype) fail($sformatf("%s: record of %s has message type %0d", what, f.describe(), r.msgtype));
      if (error > StampLimit || error < -StampLimit)
        fail($sformatf("%s: record of %s is %.3f ns off its first beat", what, f.describe(), error));
    end
    if (n > 1) fail($sformatf("%s: %0d records of %s on port %0d direction %0d", what, n, f.describe(), port, dir));
    return n;
  endfunction

  function void expect_stamp(alk_frame f, int port, int dir, real first_ptp, string what);
    if (stamps_of(f, port, dir, first_ptp, what) != 1)
      fail($sformatf("%s: no %s time stamp record of %s on port %0d", what, dir ? "transmit" : "receive",
                     f.describe(), port));
  endfunction

  function void expect_no_stamp(alk_frame f, int port, int dir, string what);
    if (stamps_of(f, port, dir, 0.0, what) != 0)
      fail($sformatf("%s: %s time stamp record of %s on port %0d, which never started there", what,
                     dir ? "transmit" : "receive", f.describe(), port));
  endfunction

  function void check_stray_stamps();
    foreach (env.ts_records[i])
    if (!env.ts_records[i].used)
      fail($sformatf("time stamp record of port %0d direction %0d sequence %0d belongs to no frame",
                     env.ts_records[i].port, env.ts_records[i].dir, env.ts_records[i].seqid));
  endfunction

  // receive

  // A 200-byte frame from port p has its port reset right after its beat k is accepted. The frame
  // is ended and dropped as errored: it counts as a received frame and a drop of reason 1, and its
  // octets only when its delivered bytes are no runt. A frame out of port p and one into it after the
  // reset must pass.
  task rx_cut_trial(int p, int k);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame cut;
    alk_frame out_frame;
    alk_frame in_frame;
    string what = $sformatf("receive cut after beat %0d on port %0d", k, p);
    int q = other_port(p);
    int cuts = env.rx[p].cuts;
    bit done;

    snapshot(p, -1, old_counts);
    side_traffic(p, 2);
    cut = env.make(p, env.station(q, 0), env.station(p, 0), 200);
    env.rx[p].cut_rx_beat = k;
    env.rx[p].send(cut);
    wait_cut(p, cuts, 20000.0, done);
    if (!done) begin
      fail($sformatf("%s: the frame never reached beat %0d", what, k));
      return;
    end
    if (!cut.aborted) fail($sformatf("%s: the MAC delivered the whole frame", what));
    wait_port_ready(p);

    out_frame = env.make(p, env.station(q, 0), env.station(p, 0), $urandom_range(1518, 64));
    in_frame = env.make(q, env.station(p, 0), env.station(q, 0), $urandom_range(1518, 64));
    env.rx[p].send(out_frame);
    env.rx[q].send(in_frame);
    env.drain(3000.0);
    settle();
    snapshot(p, -1, new_counts);

    step.add(ALK_REG_CNT_RX_FRAMES, 2);
    step.add(ALK_REG_CNT_DROP_FRAMES, 1);
    step.add(ALK_REG_CNT_DROP+4, 1);
    step.add(ALK_REG_CNT_RX_OCTETS, env.model.verdict_octets(cut) + out_frame.len());
    step.add(ALK_REG_CNT_DROP_OCTETS, env.model.verdict_octets(cut));
    step.add(ALK_REG_CNT_TX_FRAMES, 1);
    step.add(ALK_REG_CNT_TX_OCTETS, in_frame.len());
    check_steps(what, p, old_counts, new_counts, step);
    expect_copies(cut, q, 0, what);
    expect_copies(out_frame, q, 1, what);
    expect_copies(in_frame, p, 1, what);
    trials++;
  endtask

  task reset_rx_cut();
    env.teach(1);
    idle(0, 0);
    for (int p = 0; p < num_ports; p++)
      for (int k = 1; k <= 8; k++) rx_cut_trial(p, k);
    $display("receive cuts: %0d trials", trials);
    if (trials != 8 * num_ports) fail($sformatf("only %0d of %0d receive trials ran", trials, 8 * num_ports));
  endtask

  // transmit

  // A 400-byte frame into port o has the port reset right after the MAC accepted its beat k. Its first
  // beat was accepted, so it counts as transmitted with its length and is not discarded. A 64-byte
  // frame of the same input and class may follow it: if it waited in the output buffer at the reset it
  // is discarded and counted, and otherwise it leaves once. A frame into port o and one out of it after
  // the reset must pass.
  task tx_cut_trial(int o, int k, bit behind);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame cut;
    alk_frame next;
    alk_frame out_frame;
    alk_frame in_frame;
    string what = $sformatf("transmit cut after beat %0d on port %0d", k, o);
    int q = other_port(o);
    int cuts = env.rx[o].cuts;
    int partial = env.tx[o].partial_dropped;
    int next_out;
    bit done;

    if (behind) what = {what, " with a frame behind"};
    snapshot(o, 0, old_counts);
    side_traffic(o, 2);
    cut = env.make(q, env.station(o, 0), env.station(q, 0), 400);
    env.rx[o].cut_tx_beat = k;
    env.rx[q].send(cut);
    if (behind) begin
      next = env.make(q, env.station(o, 0), env.station(q, 0), 64);
      env.rx[q].send(next);
    end
    wait_cut(o, cuts, 40000.0, done);
    if (!done) begin
      fail($sformatf("%s: the MAC never took beat %0d", what, k));
      return;
    end
    if (env.tx[o].partial_dropped != partial + 1) fail($sformatf("%s: the reset cut no frame on the line", what));
    wait_port_ready(o);

    in_frame = env.make(q, env.station(o, 0), env.station(q, 0), $urandom_range(1518, 64));
    out_frame = env.make(o, env.station(q, 0), env.station(o, 0), $urandom_range(1518, 64));
    env.rx[q].send(in_frame);
    env.rx[o].send(out_frame);
    env.drain(3000.0);
    settle();
    snapshot(o, 0, new_counts);

    next_out = behind ? copies_on(next, o) : 0;
    step.add(ALK_REG_CNT_TX_FRAMES, 2 + next_out);
    step.add(ALK_REG_CNT_TX_OCTETS, cut.len() + in_frame.len() + (next_out ? next.len() : 0));
    step.add(ClassTx, 2 + next_out);
    step.add(ALK_REG_CNT_OBUF_DISCARDS, (behind && !next_out) ? 1 : 0);
    step.add(ClassDiscards, (behind && !next_out) ? 1 : 0);
    step.add(ALK_REG_CNT_RX_FRAMES, 1);
    step.add(ALK_REG_CNT_RX_OCTETS, out_frame.len());
    check_steps(what, o, old_counts, new_counts, step);
    expect_copies(cut, o, 0, what);
    if (behind && copies(next) > next_out) fail($sformatf("%s: %s left another port", what, next.describe()));
    expect_copies(in_frame, o, 1, what);
    expect_copies(out_frame, q, 1, what);
    trials++;
  endtask

  task reset_tx_cut();
    env.check_counters = 0;
    env.teach(1);
    idle(0, 0);
    for (int o = 0; o < num_ports; o++)
      for (int k = 1; k <= 8; k++) tx_cut_trial(o, k, k % 2 == 0);
    $display("transmit cuts: %0d trials", trials);
    if (trials != 8 * num_ports) fail($sformatf("only %0d of %0d transmit trials ran", trials, 8 * num_ports));
  endtask

  // time stamp records

  // A PTP event frame of port p cut after beat k of its 13 or, at its last beat, just finished. A
  // finished frame is received whole: it is forwarded, counted without a drop and has its receive
  // record. A cut frame is dropped as errored and leaves no receive record.
  task rx_stamp_trial(int p, int k);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame f;
    alk_frame next;
    alk_capture c;
    int q = other_port(p);
    int cuts = env.rx[p].cuts;
    int beats;
    bit whole;
    bit done;
    string what;

    f = ptp_frame(p, q, 100);
    beats = (f.len() + 7) / 8;
    if (k == 0) k = beats;
    whole = (k == beats);
    what = $sformatf("receive stamp, reset after beat %0d of %0d on port %0d", k, beats, p);
    snapshot(p, -1, old_counts);
    env.rx[p].cut_rx_beat = k;
    env.rx[p].send(f);
    wait_cut(p, cuts, 20000.0, done);
    if (!done) begin
      fail($sformatf("%s: the frame never reached beat %0d", what, k));
      return;
    end
    wait_port_ready(p);
    next = ptp_frame(p, q, 100);
    env.rx[p].send(next);
    env.drain(3000.0);
    settle();
    env.pop_timestamps();
    snapshot(p, -1, new_counts);

    step.add(ALK_REG_CNT_RX_FRAMES, 2);
    step.add(ALK_REG_CNT_RX_OCTETS, next.len() + env.model.verdict_octets(f));
    if (!whole) begin
      step.add(ALK_REG_CNT_DROP_FRAMES, 1);
      step.add(ALK_REG_CNT_DROP+4, 1);
      step.add(ALK_REG_CNT_DROP_OCTETS, env.model.verdict_octets(f));
    end
    check_steps(what, p, old_counts, new_counts, step);
    if (f.aborted == whole) fail($sformatf("%s: the MAC %s the frame", what, whole ? "cut" : "finished"));
    expect_copies(f, q, whole, what);
    expect_copies(next, q, 1, what);
    if (whole) expect_stamp(f, p, 0, f.start_ptp, what);
    else expect_no_stamp(f, p, 0, what);
    expect_stamp(next, p, 0, next.start_ptp, what);
    c = capture_of(f, q);
    if (c != null) expect_stamp(f, q, 1, c.first_ptp, what);
    c = capture_of(next, q);
    if (c != null) expect_stamp(next, q, 1, c.first_ptp, what);
    trials++;
  endtask

  // A PTP event frame of 100 bytes into port o whose MAC took beat k, or its last beat, right before
  // the reset. It counts as transmitted either way. A finished frame leaves with its transmit record,
  // and a cut one leaves no record.
  task tx_stamp_trial(int o, int k);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame f;
    alk_frame next;
    alk_capture c;
    int q = other_port(o);
    int cuts = env.rx[o].cuts;
    int beats;
    bit whole;
    bit done;
    real first_ptp;
    string what;

    f = ptp_frame(q, o, 100);
    beats = (f.len() + 7) / 8;
    if (k == 0) k = beats;
    whole = (k == beats);
    what = $sformatf("transmit stamp, reset after beat %0d of %0d on port %0d", k, beats, o);
    snapshot(o, 0, old_counts);
    env.rx[o].cut_tx_beat = k;
    env.rx[q].send(f);
    wait_cut(o, cuts, 40000.0, done);
    if (!done) begin
      fail($sformatf("%s: the MAC never took beat %0d", what, k));
      return;
    end
    first_ptp = env.rx[o].tx_first_ptp;
    wait_port_ready(o);
    next = ptp_frame(q, o, 100);
    env.rx[q].send(next);
    env.drain(3000.0);
    settle();
    env.pop_timestamps();
    snapshot(o, 0, new_counts);

    step.add(ALK_REG_CNT_TX_FRAMES, 2);
    step.add(ALK_REG_CNT_TX_OCTETS, f.len() + next.len());
    step.add(ClassTx, 2);
    check_steps(what, o, old_counts, new_counts, step);
    expect_copies(f, o, whole, what);
    expect_copies(next, o, 1, what);
    expect_stamp(f, q, 0, f.start_ptp, what);
    expect_stamp(next, q, 0, next.start_ptp, what);
    c = capture_of(next, o);
    if (c != null) expect_stamp(next, o, 1, c.first_ptp, what);
    if (whole) expect_stamp(f, o, 1, first_ptp, what);
    else expect_no_stamp(f, o, 1, what);
    trials++;
  endtask

  // A PTP event frame of class 0 waits at port o for its gate, which a gate control list keeps closed
  // for 50 us of every 60 us. The port reset discards it: it counts in CNT_OBUF_DISCARDS and the class
  // discards, never leaves, not even once the gate opens, and has no transmit record. A class 0 frame
  // sent after the reset leaves in a later opening.
  task gate_stamp_trial(int o);
    alk_list_config cfgs[int];
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame f;
    alk_frame next;
    alk_capture c;
    bit refused;
    longint now;
    longint base;
    longint cycle = 60000;
    real closed_at;
    int q = other_port(o);
    string what = $sformatf("frame waiting for its gate on port %0d", o);

    cfgs[2+o] = new();
    cfgs[2+o].base = future_base(40000);
    cfgs[2+o].cycle = cycle;
    cfgs[2+o].admin_states = 8'hFF;
    void'(cfgs[2+o].add(50000, 8'hFE));
    void'(cfgs[2+o].add(10000, 8'hFF));
    commit(cfgs, refused, now);
    if (refused) begin
      fail($sformatf("%s: gate list commit refused", what));
      return;
    end
    wait_change(cfgs);
    base = cfgs[2+o].base;
    closed_at = real'(base + ((longint'(ptp_now()) - base) / cycle + 1) * cycle);
    env.wait_ptp(closed_at + 2000.0);

    snapshot(o, 0, old_counts);
    f = ptp_frame(q, o, 100);
    env.rx[q].send(f);
    env.wait_ptp(closed_at + 12000.0);
    if (copies(f) != 0) fail($sformatf("%s: %s left through a closed gate", what, f.describe()));
    env.mac_reset(o, 3);
    wait_port_ready(o);
    next = ptp_frame(q, o, 100);
    env.rx[q].send(next);

    // the later frame leaves in the first opening after the port is back
    begin
      real deadline = ptp_now() + 2 * cycle + 2000.0;
      while (copies(next) == 0 && ptp_now() < deadline) env.core_cycles(200);
    end
    env.drain(3000.0);
    settle();
    env.pop_timestamps();
    snapshot(o, 0, new_counts);

    step.add(ALK_REG_CNT_OBUF_DISCARDS, 1);
    step.add(ClassDiscards, 1);
    step.add(ALK_REG_CNT_TX_FRAMES, 1);
    step.add(ALK_REG_CNT_TX_OCTETS, next.len());
    step.add(ClassTx, 1);
    check_steps(what, o, old_counts, new_counts, step);
    expect_copies(f, o, 0, what);
    expect_copies(next, o, 1, what);
    expect_stamp(f, q, 0, f.start_ptp, what);
    expect_no_stamp(f, o, 1, what);
    expect_stamp(next, q, 0, next.start_ptp, what);
    c = capture_of(next, o);
    if (c != null) begin
      real phase = c.first_ptp - real'(base) - $floor((c.first_ptp - real'(base)) / real'(cycle)) * real'(cycle);
      expect_stamp(next, o, 1, c.first_ptp, what);
      if (phase < 50000.0 - 6.4)
        fail($sformatf("%s: the class 0 frame after the reset started %.1f ns into the cycle, while its gate was closed",
                       what, phase));
    end
    trials++;
  endtask

  // beats after which the reset comes, 0 for the last beat
  task reset_ts_records();
    int rx_beats[$] = '{2, 6, 8, 0};
    int tx_beats[$] = '{1, 4, 0};
    bit [31:0] overflow;
    env.check_counters = 0;
    env.teach(1);
    idle(0, 0);
    env.pop_timestamps();
    env.ts_records.delete();
    for (int p = 0; p < 2; p++) begin
      foreach (rx_beats[i]) rx_stamp_trial(p, rx_beats[i]);
      foreach (tx_beats[i]) tx_stamp_trial(p + 2, tx_beats[i]);
    end
    gate_stamp_trial(1);
    env.pop_timestamps();
    check_stray_stamps();
    env.axil.read_ok(ALK_REG_TS_OVERFLOW, overflow);
    if (overflow != 0) fail($sformatf("time stamp FIFO overflow %08h", overflow));
    $display("time stamp records at port resets: %0d trials", trials);
    if (trials != 15) fail($sformatf("only %0d of 15 time stamp trials ran", trials));
  endtask

  // octets of long frames

  // Too-long frames around and far above 2,047 bytes, and around the longest measured length, on ports 0
  // and 2, port 2 with the widest PORT_MAX_LEN, between ordinary frames on every port. Each port's frame, drop and octet counters
  // must move by the model's verdicts, and each output's transmit counters by its captures.
  task long_octets(int rounds);
    int lengths[$] = '{2001, 2047, 2048, 2049, 2100, 4095, 4096, 4097, 8191, 8192, 9000, 9216, 65535, 65536, 70000};
    int long_ports[2] = '{0, 2};
    alk_port_counts old_counts[16];
    alk_port_counts new_counts[16];
    int captured[16];
    alk_frame sent[16][$];
    int long_count = 0;

    env.teach(1);
    env.axil.write_ok(env.port_reg(2, ALK_REG_PORT_MAX_LEN), 2047);
    env.model.max_len[2] = 2047;
    idle(10, 60);
    for (int p = 0; p < num_ports; p++) begin
      snapshot(p, -1, old_counts[p]);
      captured[p] = env.tx[p].frames.size();
    end

    for (int r = 0; r < rounds; r++)
      for (int p = 0; p < num_ports; p++) begin
        int count = $urandom_range(3, 1);
        for (int i = 0; i < count; i++) begin
          alk_frame f = env.make_random(p, env.station(other_port(p), 0), env.station(p, 0));
          sent[p].push_back(f);
          env.rx[p].send(f);
        end
        if (p == 0 || p == 2) begin
          int len = lengths[(r * 5 + p) % lengths.size()];
          alk_frame f = env.make(p, env.station(other_port(p), 0), env.station(p, 0), len);
          sent[p].push_back(f);
          env.rx[p].send(f);
          long_count++;
        end
      end
    foreach (long_ports[i])
      foreach (lengths[k]) begin
        int p = long_ports[i];
        alk_frame f = env.make(p, env.station(other_port(p), 0), env.station(p, 0), lengths[k]);
        sent[p].push_back(f);
        env.rx[p].send(f);
        long_count++;
      end
    env.drain();
    settle();

    for (int p = 0; p < num_ports; p++) begin
      alk_port_counts step = new();
      string what = $sformatf("long frames, port %0d", p);
      snapshot(p, -1, new_counts[p]);
      foreach (sent[p][i]) begin
        alk_frame f = sent[p][i];
        alk_expect x = env.model.predict(f);
        longint octets = env.model.verdict_octets(f);
        bit dropped = 1;
        foreach (x.cand[j]) if (x.cand[j] != 0) dropped = 0;
        step.add(ALK_REG_CNT_RX_FRAMES, 1);
        step.add(ALK_REG_CNT_RX_OCTETS, octets);
        if (dropped) begin
          int reason = x.reason[0];
          step.add(ALK_REG_CNT_DROP_FRAMES, 1);
          step.add(ALK_REG_CNT_DROP_OCTETS, octets);
          if (reason >= 1 && reason <= 10) step.add(ALK_REG_CNT_DROP+4*reason, 1);
        end
      end
      for (int i = captured[p]; i < env.tx[p].frames.size(); i++) begin
        step.add(ALK_REG_CNT_TX_FRAMES, 1);
        step.add(ALK_REG_CNT_TX_OCTETS, env.tx[p].frames[i].data.size());
      end
      check_steps(what, p, old_counts[p], new_counts[p], step);
      $display("%s: %0d frames, %0d octets received, %0d dropped with %0d octets", what,
               step.get(ALK_REG_CNT_RX_FRAMES), step.get(ALK_REG_CNT_RX_OCTETS),
               step.get(ALK_REG_CNT_DROP_FRAMES),
               step.get(ALK_REG_CNT_DROP_OCTETS));
    end
    $display("long frames: %0d sent", long_count);
  endtask
endclass
