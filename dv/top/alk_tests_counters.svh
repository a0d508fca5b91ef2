// one counter read made while traffic runs
class alk_counter_read;
  int group;
  int index;
  int counter;
  longint value;
  realtime address_time;
  realtime data_time;
  int latency;
endclass

class alk_counter_tests extends alk_psfp_tests;
  // latency of every read of a stream or meter counter, core cycles from the address handshake to the
  // first edge with rvalid high
  int read_latency = 10;

  // an update reaches its counter within this many core cycles of its statistics record
  int update_cycles = 700;

  // the statistics record leaves this many core cycles after the join
  int record_cycles = 12;

  alk_counter_read reads[$];
  bit reading;
  bit reader_done;
  int worst_latency;
  int best_latency = 1 << 30;
  int off_latency;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "counter_latency";
  endfunction

  task run(string name, int frames);
    env.check_counters = 0;
    case (name)
      "counter_latency": counter_latency(frames > 0 ? frames : 200);
      default: fail($sformatf("unknown counter test %s", name));
    endcase
    $display("%s: %0d stamps and %0d meter times within their uncertainty", name, gate_unsure, color_unsure);
    env.errors += errors;
  endtask

  // A read with the data channel ready from the start. Returns the core cycles from the address
  // handshake to the data handshake.
  task timed_read(bit [15:0] addr, output bit [31:0] data, output bit [1:0] resp, output int latency,
                  output realtime address_time, output realtime data_time);
    virtual alk_axil_if vif = env.axil.vif;
    env.axil.lock();
    vif.arvalid <= 1;
    vif.araddr  <= addr;
    vif.rready  <= 1;
    @(posedge vif.clk);
    while (!vif.arready) @(posedge vif.clk);
    address_time = $realtime;
    vif.arvalid <= 0;
    latency = 0;
    do begin
      @(posedge vif.clk);
      latency++;
    end while (!vif.rvalid);
    data_time = $realtime;
    data = vif.rdata;
    resp = vif.rresp;
    vif.rready <= 0;
    env.axil.reads++;
    env.axil.busy = 0;
  endtask

  // Stream and meter counters read at random through the window while traffic runs, each low word
  // timed.
  task reader(int meters[$]);
    while (reading) begin
      alk_counter_read r = new();
      bit [31:0] low;
      bit [31:0] high;
      bit [1:0] resp;
      int ignored;
      realtime ignored_time;
      if ($urandom_range(2, 0) == 0 && meters.size() > 0) begin
        r.group = ALK_CNT_GROUP_METER;
        r.index = meters[$urandom_range(meters.size() - 1, 0)];
        r.counter = $urandom_range(2, 0);
      end else begin
        r.group = ALK_CNT_GROUP_STREAM;
        r.index = streams[$urandom_range(streams.size() - 1, 0)].handle;
        r.counter = $urandom_range(5, 0);
      end
      env.axil.write_ok(ALK_REG_CNT_SEL, (r.group << ALK_CNT_SEL_GROUP_SHIFT) |
                                         (r.counter << ALK_CNT_SEL_COUNTER_SHIFT) | r.index);
      timed_read(ALK_REG_CNT_LO, low, resp, r.latency, r.address_time, r.data_time);
      if (resp != 0) fail($sformatf("counter %0d.%0d.%0d read answered %0d", r.group, r.index, r.counter, resp));
      timed_read(ALK_REG_CNT_HI, high, resp, ignored, ignored_time, ignored_time);
      if (resp != 0) fail($sformatf("CNT_HI read answered %0d", resp));
      r.value = {high, low};
      if (r.latency > worst_latency) worst_latency = r.latency;
      if (r.latency < best_latency) best_latency = r.latency;
      if (r.latency != read_latency) off_latency++;
      reads.push_back(r);
      env.core_cycles($urandom_range(20, 0));
    end
    reader_done = 1;
  endtask

  // Every read against the records that reached the counter before the address handshake and those that
  // may have been made by the data handshake, both from the policing model.
  task check_reads();
    int checked = 0;
    real update_time = (record_cycles + update_cycles) * 1.875;
    foreach (reads[k]) begin
      alk_counter_read r = reads[k];
      longint certain;
      longint possible;
      model.counter_range(r.group, r.index, r.counter, env.ptp.at(r.address_time) - update_time,
                          env.ptp.at(r.data_time), join_window, certain, possible);
      checked++;
      if (r.value < certain || r.value > possible)
        fail($sformatf("counter %0d.%0d.%0d read %0d at %.1f ns, model %0d to %0d", r.group, r.index, r.counter,
                       r.value, r.address_time, certain, possible));
    end
    $display("counter reads: %0d checked against the model", checked);
  endtask

  // Policing at line rate on every port, every frame metered, while stream and meter counters are read
  // throughout. Every read value lies between the model's counts, and every read takes the
  // specification's fixed latency. The counters are compared with the model once the traffic has
  // drained.
  task counter_latency(int frames);
    int handle = 0;
    int meters[$];
    env.teach(1);
    write_meter(255, meter_cfg(10.0e9, 1000000, 0.0, 0));
    begin
      alk_psfp_stream probe = make_stream(1000, 0, 1, 31, 0, 0, -1, 255);
      env.rx[1].send(env.make(1, 48'hFFFFFFFFFFFF, probe.da, 64));
      env.drain(3000.0);
      add_stream(probe);
      calibrate_join(probe);
      join_window += 2.0 * 1.875 * num_ports + 10.0;
    end

    // One stream per input and output, each with a meter of its own where there are enough, so every
    // frame is metered and every color occurs. Station bits 7:5 carry bits 3:1 of the output, which
    // cancel in the stream identification hash.
    for (int p = 0; p < num_ports; p++)
      for (int q = 0; q < num_ports; q++) begin
        alk_psfp_stream s;
        real rate;
        int burst;
        if (q == p) continue;
        s = make_stream(handle, p, q, p + 32 * (q >> 1), $urandom_range(7, 0), 0, -1, handle % 255);
        rate = 1.0e6 * $urandom_range(3000, 200);
        burst = $urandom_range(3000, 300);
        if (handle < 255) begin
          if (handle % 2 == 0) write_meter(handle, meter_cfg(rate, burst, 0.0, 0));
          else write_meter(handle, meter_cfg(rate / 2.0, burst, rate / 2.0, burst));
          meters.push_back(handle);
        end
        add_stream(s);
        port_streams[p].push_back(s);
        env.rx[q].send(env.make(q, 48'hFFFFFFFFFFFF, s.da, 64));
        handle++;
      end
    clear_counters();
    foreach (env.rx[p]) begin
      env.rx[p].idle_min = 0;
      env.rx[p].idle_max = 0;
    end
    for (int p = 0; p < num_ports; p++)
      for (int i = 0; i < frames; i++)
        env.rx[p].send(stream_frame(port_streams[p][$urandom_range(port_streams[p].size()-1, 0)], 64));
    reading = 1;
    fork
      reader(meters);
    join_none
    while (env.rx_busy()) env.core_cycles(64);
    reading = 0;
    wait (reader_done);
    compare_counters("after the reads");
    check_reads();
    $display("counter reads: %0d made under line rate, %0d to %0d cycles from address to data, %0d of them not %0d",
             reads.size(), best_latency, worst_latency, off_latency, read_latency);
    if (reads.size() < 10) fail($sformatf("only %0d counter reads during the traffic", reads.size()));
    if (off_latency != 0)
      fail($sformatf("%0d counter reads took %0d to %0d cycles, the specification's latency is %0d", off_latency,
                     best_latency, worst_latency, read_latency));
  endtask
endclass
