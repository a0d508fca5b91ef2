class alk_ts_record;
  int port;
  int dir;
  bit [15:0] seqid;
  bit [3:0] msgtype;
  real time_ns;
  bit used;
endclass

// called by the top once per slot with the crossbar select of that slot
virtual class alk_slot_observer;
  pure virtual function void on_slot(realtime t, bit [15:0] valid, bit [63:0] sel);
endclass

class alk_env;
  int num_ports;
  virtual alk_mac_if mac[];
  virtual alk_axil_if axil_vif;

  alk_fwd_model model;
  alk_ptp_model ptp;
  alk_mac_rx rx[];
  alk_mac_tx tx[];
  alk_axil_master axil;
  alk_scoreboard sb;
  int errors;
  real mac_period[];

  // identification register, read after resets
  bit [15:0] id_register = ALK_REG_ID;
  bit [31:0] id_value = ALK_ID_VALUE;

  // counters are compared with the scoreboard only where no reset blurs the outcome
  bit check_counters = 1;

  // time stamp records read from the block
  alk_ts_record ts_records[$];
  bit ts_polling;

  // crossbar slots go here while a test watches them
  alk_slot_observer slot_obs;

  // counts of a known miss as name=value fields, printed with the error total at the end
  string miss_fields;

  function new(int ports, virtual alk_axil_if axil_vif);
    num_ports = ports;
    this.axil_vif = axil_vif;
    model = new(ports);
    ptp = new();
    mac = new[ports];
    mac_period = new[ports];
    rx = new[ports];
    tx = new[ports];
    axil = new(axil_vif);
    sb = new(ports, model);
  endfunction

  function void add_port(int p, virtual alk_mac_if vif, real period);
    mac[p] = vif;
    mac_period[p] = period;
    rx[p] = new(vif, p, model, ptp);
    rx[p].period = period;
    tx[p] = new(vif, p, ptp);
    rx[p].link = tx[p];
    rx[p].core_grace = 2000;
    sb.rx = rx;
    sb.tx = tx;
  endfunction

  task start();
    axil.init();
    for (int p = 0; p < num_ports; p++) begin
      automatic int q = p;
      fork
        rx[q].run();
        tx[q].run();
      join_none
    end
  endtask

  function bit [47:0] station(int port, int index);
    return {8'h02, 8'h00, 8'hA1, 8'h00, port[7:0], index[7:0]};
  endfunction

  function alk_frame make(int src, bit [47:0] da, bit [47:0] sa, int len, int ntags = 0, int vid = 0,
                          int pcp = 0);
    alk_frame f = new();
    f.src = src;
    f.da = da;
    f.sa = sa;
    f.ntags = ntags;
    f.vid = vid;
    f.pcp = pcp;
    f.build(len);
    return f;
  endfunction

  function int random_len();
    int r = $urandom_range(99, 0);
    if (r < 30) return 64;
    if (r < 45) return 1518;
    return $urandom_range(1518, 64);
  endfunction

  // Untagged, priority tagged or VLAN 1 tagged with a random PCP, one in eight a PTP event
  // message, with a random express marker.
  function alk_frame make_random(int src, bit [47:0] da, bit [47:0] sa);
    alk_frame f = new();
    int kind = $urandom_range(2, 0);
    f.src = src;
    f.da = da;
    f.sa = sa;
    f.ntags = (kind == 0) ? 0 : 1;
    f.vid = (kind == 2) ? 1 : 0;
    f.pcp = $urandom_range(7, 0);
    f.express = $urandom_range(1, 0);
    if ($urandom_range(7, 0) == 0) begin
      f.ptp = 1;
      f.msgtype = $urandom_range(3, 0);
      f.seqid = $urandom;
      f.build($urandom_range(1518, 72));
    end else begin
      f.build(random_len());
    end
    return f;
  endfunction

  task core_cycles(int n);
    repeat (n) @(posedge axil_vif.clk);
  endtask

  task mac_cycles(int port, int n);
    repeat (n) @(posedge mac[port].clk);
  endtask

  // Waits until the ideal clock reads at least t, in steps of at most 100 ns, so that a time step on
  // the way is seen within 100 ns.
  task wait_ptp(real t);
    forever begin
      realtime target = ptp.when($realtime, t);
      if (target <= $realtime) break;
      if (target - $realtime > 100.0) #(100.0);
      else begin
        // delays in this package round to whole ns, so the last one may end up to 0.5 ns early
        #(target - $realtime);
        break;
      end
    end
    // At the nominal rate every 15 ns of PTP time is a core clock edge, and a register access
    // started in that step can be withdrawn by the master before the slave samples it. Callers
    // therefore resume on a falling edge.
    @(negedge axil_vif.clk);
  endtask

  // Core reset for the given number of cycles. With first_read set, a register read is
  // offered in the first cycle after the reset ends.
  task core_reset(int cycles, bit first_read = 0);
    realtime start_time;
    @(posedge axil_vif.clk);
    axil_vif.rst <= 1;
    for (int p = 0; p < num_ports; p++) mac[p].core_rst <= 1;
    start_time = $realtime;
    core_cycles(cycles);
    axil_vif.rst <= 0;
    for (int p = 0; p < num_ports; p++) mac[p].core_rst <= 0;
    model.core_reset(start_time, $realtime);
    ptp_restart($realtime);
    if (first_read) read_first();
  endtask

  // The master clock counts from zero once the core logic leaves reset, which follows the release of
  // rst_core by the two core cycles of the reset tree.
  localparam realtime CORE_RESET_LATENCY_NS = 2 * 1.875;

  function void ptp_restart(realtime t);
    ptp.start(t + CORE_RESET_LATENCY_NS, 0.0, 1.0);
  endfunction

  task read_first();
    bit [31:0] data;
    bit [1:0] resp;
    int saved = axil.stall_max;
    axil.stall_max = 0;
    axil.read(id_register, data, resp);
    axil.stall_max = saved;
    if (resp != 0 || data != id_value) begin
      $error("first read after core reset: %08h resp %0d, expected %08h", data, resp, id_value);
      errors++;
    end
  endtask

  task mac_reset(int port, int cycles);
    rx[port].reset_request = cycles;
    mac_cycles(port, 2);
    while (rx[port].in_reset) mac_cycles(port, 1);
    model.mac_reset(port, rx[port].reset_start, rx[port].reset_end);
  endtask

  function bit rx_busy();
    foreach (rx[p]) if (rx[p].busy()) return 1;
    return 0;
  endfunction

  function int captured();
    int n = 0;
    foreach (tx[p]) n += tx[p].frames.size();
    return n;
  endfunction

  // Waits for every queued frame to be sent, then for the outputs to stay quiet.
  task drain(realtime quiet_ns = 5000.0, realtime limit_ns = 2000000.0);
    realtime deadline = $realtime + limit_ns;
    realtime last_change;
    int seen;
    while (rx_busy() && $realtime < deadline) core_cycles(64);
    seen = captured();
    last_change = $realtime;
    while ($realtime - last_change < quiet_ns && $realtime < deadline) begin
      core_cycles(64);
      if (captured() != seen) begin
        seen = captured();
        last_change = $realtime;
      end
    end
    if ($realtime >= deadline) begin
      $error("traffic did not drain");
      errors++;
      status();
    end
  endtask

  function void status();
    foreach (rx[p])
    $display(
        "port %0d: %0d offered, %0d waiting, %0d captured, tready %0b, rst %0b",
        p,
        rx[p].record.size(),
        rx[p].pending.size(),
        tx[p].frames.size(),
        mac[p].rx_tready,
        mac[p].rst
    );
  endfunction

  // One frame from every station floods and teaches the table its port.
  // Also waits until every port has transmitted, because a port starts sending only once its
  // time replica is locked.
  task teach(int stations);
    int sent_before[];
    bit all_sent;
    realtime deadline = $realtime + 200000.0;
    sent_before = new[num_ports];
    foreach (tx[p]) sent_before[p] = tx[p].frames.size();
    for (int k = 0; k < stations; k++)
      for (int p = 0; p < num_ports; p++) rx[p].send(make(p, 48'hFFFFFFFFFFFF, station(p, k), 64));
    do begin
      core_cycles(64);
      all_sent = 1;
      foreach (tx[p]) if (tx[p].frames.size() == sent_before[p]) all_sent = 0;
    end while (!all_sent && $realtime < deadline);
    if (!all_sent) begin
      $error("some port never transmitted");
      errors++;
      status();
    end
    drain(3000.0);
  endtask

  task finish(string name, output int total);
    drain(40000.0);
    sb.check();
    sb.report();
    if (check_counters) compare_counters();
    total = errors + sb.errors + axil.errors;
    foreach (rx[p]) total += rx[p].errors;
    foreach (tx[p]) total += tx[p].errors;
    if (sb.frames_in == 0 || sb.copies_out == 0) begin
      $error("%s: no traffic was checked", name);
      total++;
    end
  endtask

  function bit [15:0] port_reg(int port, bit [15:0] offset);
    return ALK_REG_PORT_BASE + ALK_REG_PORT_STRIDE * port + offset;
  endfunction

  function bit [15:0] counter_reg(int port, bit [15:0] offset);
    return ALK_REG_CNT_BASE + ALK_REG_CNT_STRIDE * port + offset;
  endfunction

  task expect_register(bit [15:0] addr, bit [31:0] value, string what);
    bit [31:0] data;
    axil.read_ok(addr, data);
    if (data != value) begin
      $error("%s: read %0d, expected %0d", what, data, value);
      errors++;
    end
  endtask

  // Receive, transmit and drop counters against the outcome of every frame.
  task compare_counters();
    for (int p = 0; p < num_ports; p++) begin
      expect_register(counter_reg(p, ALK_REG_CNT_RX_FRAMES), sb.frames_by_port[p],
                      $sformatf("port %0d received frames", p));
      expect_register(counter_reg(p, ALK_REG_CNT_TX_FRAMES), sb.tx_by_port[p],
                      $sformatf("port %0d transmitted frames", p));
      for (int r = 1; r <= 6; r++) begin
        expect_register(counter_reg(p, ALK_REG_CNT_DROP + 4 * r), sb.drops_by_port[p][r],
                        $sformatf("port %0d drops with reason %0d", p, r));
      end
      expect_register(counter_reg(p, ALK_REG_CNT_IBUF_DROPS), sb.drops_by_port[p][ALK_REASON_IBUF],
                      $sformatf("port %0d input buffer drops", p));
    end
    if (!model.learn_drops_allowed) expect_register(ALK_REG_CNT_LEARN_DROPS, 0, "learn drops");
    $display("counters compared on %0d ports", num_ports);
  endtask

  // Empties every time stamp FIFO that reports an entry.
  task pop_timestamps();
    bit [31:0] pending;
    bit [31:0] entry;
    bit [31:0] ns;
    bit [31:0] sec_lo;
    axil.read_ok(ALK_REG_TS_PENDING, pending);
    for (int s = 0; s < 2 * num_ports; s++) begin
      if (!pending[s]) continue;
      forever begin
        alk_ts_record r;
        axil.read_ok(ALK_REG_TS_POP + 4 * s, entry);
        if (!entry[31]) break;
        axil.read_ok(ALK_REG_TS_NS, ns);
        axil.read_ok(ALK_REG_TS_SEC_LO, sec_lo);
        r = new();
        r.port = s / 2;
        r.dir = s % 2;
        r.seqid = entry[15:0];
        r.msgtype = entry[27:24];
        r.time_ns = sec_lo * 1.0e9 + ns;
        ts_records.push_back(r);
      end
    end
  endtask

  task poll_timestamps();
    ts_polling = 1;
    while (ts_polling) begin
      pop_timestamps();
      core_cycles(200);
    end
  endtask

  // The master clock's increment per core cycle, and the same rate in the ideal clock.
  task set_rate(real ppm);
    longint unsigned incr;
    incr = longint'(1.875 * (1.0 + ppm * 1.0e-6) * 4294967296.0);
    axil.write_ok(ALK_REG_TIME_INCR_FRAC, incr[31:0]);
    axil.write_ok(ALK_REG_TIME_INCR_NS, incr[39:32]);
    ptp.start($realtime, ptp.at($realtime), incr / 4294967296.0 / 1.875);
  endtask

  // Table access through the shadow registers, waiting for the command to complete.
  task table_command(int table_id, int op, int index, bit [127:0] data, output int code,
                     output int result_index);
    bit [31:0] status;
    bit ok;
    for (int w = 0; w < 4; w++) axil.write_ok(ALK_REG_TBL_DATA0 + 4 * w, data[32*w+:32]);
    axil.write_ok(ALK_REG_TBL_INDEX, index);
    axil.write_ok(ALK_REG_TBL_CMD, {25'd0, op[2:0], table_id[3:0]});
    ok = 0;
    for (int i = 0; i < 200 && !ok; i++) begin
      axil.read_ok(ALK_REG_TBL_STATUS, status);
      ok = !status[ALK_TBL_STATUS_BUSY] && status[ALK_TBL_STATUS_DONE];
    end
    if (!ok) begin
      $error("table %0d op %0d did not complete, status %08h", table_id, op, status);
      errors++;
    end
    code = status[3:2];
    result_index = status[31:16];
  endtask

  task vlan_write(int vid, bit valid, bit [15:0] members, bit learn);
    int code;
    int index;
    table_command(1, 1, vid, {110'd0, valid, learn, members}, code, index);
    if (code != 0) begin
      $error("VLAN %0d write answered %0d", vid, code);
      errors++;
    end
    model.set_vlan(vid, valid, members, learn);
  endtask

  task mac_insert(bit [47:0] mac, int vid, bit [15:0] mask);
    int code;
    int index;
    bit [127:0] data = 0;
    data[47:0] = mac;
    data[59:48] = vid;
    data[75:60] = mask;
    data[76] = 1;
    data[77] = 1;
    table_command(0, 3, 0, data, code, index);
    if (code != 0) begin
      $error("MAC insert %012h answered %0d", mac, code);
      errors++;
    end
    model.add_static(mac, vid, mask, $realtime);
  endtask

  task mac_delete(bit [47:0] mac, int vid);
    int code;
    int index;
    bit [127:0] data = 0;
    data[47:0]  = mac;
    data[59:48] = vid;
    table_command(0, 4, 0, data, code, index);
    if (code != 0) begin
      $error("MAC delete %012h answered %0d", mac, code);
      errors++;
    end
    model.remove_entry(mac, vid, $realtime);
  endtask
endclass
