`timescale 1ns / 1fs
`include "alk_defs.vh"

module tb_time;

  localparam int N = 3;
  localparam int RW = `ALK_TSREC_W;
  localparam longint unsigned NS_PER_SEC = 64'd1000000000;
  localparam longint unsigned FRAC_ONE = 64'd1 << 32;
  localparam real BOUND_NS = 1.0;

  int errors = 0;

  // clocks: the core and every MAC run off their nominal rate by a few tens of ppm
  real core_ppm;
  real mac_ppm[N];
  real core_period;
  real mac_period[N];

  logic clk_core = 1'b0;
  logic rst_core = 1'b1;
  logic [N-1:0] mac_clk = '0;
  logic [N-1:0] mac_rst = '1;
  wire [N-1:0] port_rst_mac;
  wire [N-1:0] port_rst_core;

  logic [`ALK_INCR_W-1:0] cfg_incr;
  logic set_valid = 1'b0;
  logic [`ALK_TIME_FULL_W-1:0] set_value = '0;
  wire [`ALK_TIME_FULL_W-1:0] time_now;
  wire [N*`ALK_TIME_W-1:0] mac_time;
  wire [N-1:0] mac_time_valid;
  logic [N-1:0] s_rxts_valid = '0;
  logic [N*RW-1:0] s_rxts_data = '0;
  logic [N-1:0] s_txts_valid = '0;
  logic [N*RW-1:0] s_txts_data = '0;
  logic ts_rd_req = 1'b0;
  logic [`ALK_PORT_W-1:0] ts_rd_port = '0;
  logic ts_rd_dir = 1'b0;
  wire ts_rd_valid;
  wire [`ALK_TBL_DATA_W-1:0] ts_rd_data;
  wire [2*N-1:0] ts_pending;
  wire [2*N-1:0] ts_overflow;
  wire pps;

  for (genvar p = 0; p < N; p++) begin : g_reset
    alk_port_reset u_port_reset (
        .clk_core     (clk_core),
        .rst_core     (rst_core),
        .mac_clk      (mac_clk[p]),
        .mac_rst      (mac_rst[p]),
        .port_rst_core(port_rst_core[p]),
        .port_rst_mac (port_rst_mac[p])
    );
  end

  alk_time #(
      .NUM_PORTS(N)
  ) dut (
      .clk_core      (clk_core),
      .rst_core      (rst_core),
      .mac_clk       (mac_clk),
      .port_rst_mac  (port_rst_mac),
      .port_rst_core (port_rst_core),
      .cfg_incr      (cfg_incr),
      .set_valid     (set_valid),
      .set_value     (set_value),
      .time_now      (time_now),
      .mac_time      (mac_time),
      .mac_time_valid(mac_time_valid),
      .s_rxts_valid  (s_rxts_valid),
      .s_rxts_data   (s_rxts_data),
      .s_txts_valid  (s_txts_valid),
      .s_txts_data   (s_txts_data),
      .ts_rd_req     (ts_rd_req),
      .ts_rd_port    (ts_rd_port),
      .ts_rd_dir     (ts_rd_dir),
      .ts_rd_valid   (ts_rd_valid),
      .ts_rd_data    (ts_rd_data),
      .ts_pending    (ts_pending),
      .ts_overflow   (ts_overflow),
      .pps           (pps)
  );

  initial begin
    core_ppm = real'(int'($urandom % 81) - 40);
    core_period = 1.875 * (1.0 + core_ppm * 1e-6);
    #(($urandom % 1000) * 0.001);
    forever #(core_period / 2.0) clk_core = ~clk_core;
  end

  for (genvar p = 0; p < N; p++) begin : g_mac_clock
    initial begin
      // the first ports take the extremes of the range, the others a random offset
      if (p == 0) mac_ppm[p] = 100.0;
      else if (p == 1) mac_ppm[p] = -100.0;
      else mac_ppm[p] = real'(int'($urandom % 201) - 100);
      mac_period[p] = 6.4 * (1.0 + mac_ppm[p] * 1e-6);
      #(($urandom % 6400) * 0.001);
      forever #(mac_period[p] / 2.0) mac_clk[p] = ~mac_clk[p];
    end
  end

  // reference master: the increment register and the clock, advanced at every core edge
  longint unsigned model_sec;
  longint unsigned model_sub;  // ns * 2^32 + fraction
  longint unsigned model_incr;
  longint unsigned model_incr_next;
  real last_core_edge;
  int master_errors = 0;
  longint master_checks = 0;
  int pps_errors = 0;
  logic model_pps;
  bit pps_seen_high = 0;
  bit pps_seen_low = 0;
  bit sec_carry_seen = 0;
  longint unsigned prev_sec;

  function automatic void model_load(input logic [`ALK_TIME_FULL_W-1:0] value);
    model_sec = value[111:64];
    model_sub = {value[63:32], value[31:0]};
  endfunction

  always @(posedge clk_core) begin
    if (rst_core) begin
      model_sec = 0;
      model_sub = 0;
      model_pps = 1'b0;
    end else if (set_valid) begin
      model_pps = ((model_sub >> 32) < 500000000);
      model_load(set_value);
    end else begin
      model_pps = ((model_sub >> 32) < 500000000);
      model_sub += model_incr;
      if (model_sub >= NS_PER_SEC * FRAC_ONE) begin
        model_sub -= NS_PER_SEC * FRAC_ONE;
        model_sec += 1;
      end
    end
    model_incr = cfg_incr;
    last_core_edge = $realtime;
  end

  // master compared every cycle, after the design has settled
  always @(negedge clk_core) begin
    if (!rst_core) begin
      master_checks++;
      if (time_now !== {model_sec[47:0], model_sub[63:32], model_sub[31:0]}) begin
        master_errors++;
        if (master_errors < 5)
          begin errors++; $error("master %h, model %0d s %0d ns", time_now, model_sec, model_sub >> 32); end
      end
      if (pps !== model_pps) begin
        pps_errors++;
        if (pps_errors < 5) begin errors++; $error("pps %b, model %b", pps, model_pps); end
      end
      if (pps) pps_seen_high = 1;
      if (!pps && pps_seen_high) pps_seen_low = 1;
      if (time_now[111:64] == prev_sec + 1) sec_carry_seen = 1;
      prev_sec = time_now[111:64];
    end
  end

  // ideal master at a real time, in ns from the model's second
  function automatic real ideal_ns(input real at, output longint unsigned sec);
    real base;
    sec  = model_sec;
    base = real'(model_sub >> 32) + real'(model_sub & 64'hffffffff) / 4294967296.0;
    return base + (at - last_core_edge) / core_period * (real'(model_incr) / 4294967296.0);
  endfunction

  // replica error at each MAC edge, from the internal fraction as the outputs only show whole ns
  real worst_error[N];
  real worst_output[N];
  longint samples[N];
  bit measuring = 0;

  for (genvar p = 0; p < N; p++) begin : g_measure
    initial begin
      worst_error[p] = 0.0;
      worst_output[p] = 0.0;
      samples[p] = 0;
    end

    always @(posedge mac_clk[p]) begin
      real edge_time;
      real ideal;
      real replica;
      real output_ns;
      real err;
      longint unsigned ideal_sec;
      edge_time = $realtime;
      #0.01;
      if (measuring && mac_time_valid[p]) begin
        ideal = ideal_ns(edge_time, ideal_sec);
        replica = real'(dut.g_port[p].u_replica.ns_reg)
            + real'(dut.g_port[p].u_replica.frac_reg) / 4294967296.0 - 0.5;
        output_ns = real'(mac_time[p*`ALK_TIME_W+:32]);
        replica += (real'(mac_time[p*`ALK_TIME_W+32+:48]) - real'(ideal_sec)) * 1e9;
        output_ns += (real'(mac_time[p*`ALK_TIME_W+32+:48]) - real'(ideal_sec)) * 1e9;
        err = replica - ideal;
        if (err < 0) err = -err;
        if (err > worst_error[p]) worst_error[p] = err;
        err = output_ns - ideal;
        if (err < 0) err = -err;
        if (err > worst_output[p]) worst_output[p] = err;
        samples[p]++;
      end
    end
  end

  task automatic wait_core(input int cycles);
    repeat (cycles) @(posedge clk_core);
  endtask

  task automatic wait_lock(input string what);
    real start;
    start = $realtime;
    while (mac_time_valid != '1) begin
      @(posedge clk_core);
      if ($realtime - start > 200000.0) begin
        $fatal(1, "%s: replicas not locked after 200 us (valid %b)", what, mac_time_valid);
      end
    end
    $display("%s: all replicas locked after %0.1f us", what, ($realtime - start) / 1000.0);
  endtask

  function automatic logic [`ALK_INCR_W-1:0] incr_for_ppm(input real ppm);
    return `ALK_INCR_W'(longint'(1.875 * (1.0 + ppm * 1e-6) * 4294967296.0 + 0.5));
  endfunction

  task automatic report_errors(input string what);
    for (int p = 0; p < N; p++) begin
      $display("%s: port %0d (MAC %0.0f ppm, core %0.0f ppm): worst replica error %0.3f ns, worst output error %0.3f ns over %0d cycles",
               what, p, mac_ppm[p], core_ppm, worst_error[p], worst_output[p], samples[p]);
      if (samples[p] < 1000) begin errors++; $error("%s: port %0d measured only %0d cycles", what, p, samples[p]); end
      if (worst_error[p] > BOUND_NS)
        begin errors++; $error("%s: port %0d replica error %0.3f ns above %0.1f ns", what, p, worst_error[p], BOUND_NS); end
      if (worst_output[p] > BOUND_NS + 0.5)
        begin errors++; $error("%s: port %0d output error %0.3f ns above %0.1f ns", what, p, worst_output[p], BOUND_NS + 0.5); end
      worst_error[p] = 0.0;
      worst_output[p] = 0.0;
      samples[p] = 0;
    end
  endtask

  task automatic set_time(input longint unsigned sec, input longint unsigned ns);
    @(negedge clk_core);
    set_value = {sec[47:0], ns[31:0], 32'h12345678};
    set_valid = 1'b1;
    @(negedge clk_core);
    set_valid = 1'b0;
  endtask

  // time stamp queues
  int ts_checks = 0;

  function automatic logic [RW-1:0] make_record(input int port, input int dir, input int index);
    logic [RW-1:0] record;
    record = '0;
    record[`ALK_TSREC_TIME] = {16'(port), 16'(dir), 16'(index), 32'(index * 7919)};
    record[`ALK_TSREC_MSGTYPE] = 4'(index);
    record[`ALK_TSREC_SEQID] = 16'(index * 3 + port);
    return record;
  endfunction

  task automatic read_record(input int port, input int dir, output logic valid,
                             output logic [RW-1:0] record);
    @(negedge clk_core);
    ts_rd_req = 1'b1;
    ts_rd_port = port;
    ts_rd_dir = dir;
    @(negedge clk_core);
    ts_rd_req = 1'b0;
    if (!ts_rd_valid) begin errors++; $error("no read answer one cycle after the request"); end
    valid = ts_rd_data[127];
    record = ts_rd_data[RW-1:0];
    if (!valid && ts_rd_data[RW-1:0] != '0) begin errors++; $error("empty read returned data"); end
  endtask

  task automatic check_queue(input int port, input int dir, input int count);
    logic valid;
    logic [RW-1:0] record;
    for (int i = 0; i < count; i++) begin
      read_record(port, dir, valid, record);
      if (!valid) begin errors++; $error("port %0d dir %0d: entry %0d missing", port, dir, i); end
      else if (record !== make_record(port, dir, i))
        begin errors++; $error("port %0d dir %0d: entry %0d out of order or wrong", port, dir, i); end
      else ts_checks++;
    end
    read_record(port, dir, valid, record);
    if (valid) begin errors++; $error("port %0d dir %0d: read past the last entry returned valid", port, dir); end
    else ts_checks++;
    if (ts_pending[2*port+dir]) begin errors++; $error("port %0d dir %0d: pending after the queue was drained", port, dir); end
  endtask

  int overflow_seen[2*N];

  always @(posedge clk_core) begin
    for (int i = 0; i < 2 * N; i++) if (ts_overflow[i]) overflow_seen[i]++;
  end

  task automatic test_queues();
    // rx: seventeen records into a queue of sixteen, the last one is dropped
    for (int i = 0; i < 17; i++) begin
      @(negedge clk_core);
      s_rxts_valid[0] = 1'b1;
      s_rxts_data[0+:RW] = make_record(0, 0, i);
    end
    @(negedge clk_core);
    s_rxts_valid[0] = 1'b0;
    wait_core(2);
    if (overflow_seen[0] != 1) begin errors++; $error("rx overflow pulses %0d, expected 1", overflow_seen[0]); end
    if (!ts_pending[0] || ts_pending[1]) begin errors++; $error("pending %b after rx writes", ts_pending); end

    // tx: records written in the MAC domain of port 1
    for (int i = 0; i < 17; i++) begin
      @(negedge mac_clk[1]);
      s_txts_valid[1] = 1'b1;
      s_txts_data[RW+:RW] = make_record(1, 1, i);
      @(negedge mac_clk[1]);
      s_txts_valid[1] = 1'b0;
    end
    wait_core(20);
    if (overflow_seen[3] != 1) begin errors++; $error("tx overflow pulses %0d, expected 1", overflow_seen[3]); end
    if (!ts_pending[3]) begin errors++; $error("tx pending not set"); end
    for (int i = 0; i < 2 * N; i++)
      if (i != 0 && i != 3 && overflow_seen[i] != 0) begin errors++; $error("overflow on queue %0d", i); end

    check_queue(0, 0, 16);
    check_queue(1, 1, 16);
    check_queue(2, 0, 0);
    $display("time stamp queues: %0d reads checked", ts_checks);
  endtask

  initial begin
    cfg_incr = incr_for_ppm(0.0);
    model_incr = cfg_incr;
    $display("core %0.0f ppm", core_ppm);
    wait_core(5);
    for (int p = 0; p < N; p++) repeat (3) @(negedge mac_clk[p]);
    @(negedge clk_core);
    rst_core = 1'b0;
    mac_rst = '0;

    set_time(64'd1000, 64'd10000);
    wait_lock("start");
    wait_core(4000);

    // steady state, then the rate moved by plus and minus 200 ppm
    measuring = 1;
    wait_core(30000);
    report_errors("steady");
    @(negedge clk_core);
    cfg_incr = incr_for_ppm(200.0);
    wait_core(30000);
    report_errors("rate +200 ppm");
    @(negedge clk_core);
    cfg_incr = incr_for_ppm(-200.0);
    wait_core(30000);
    report_errors("rate -200 ppm");
    measuring = 0;
    @(negedge clk_core);
    cfg_incr = incr_for_ppm(0.0);

    // half-second edge of pps, then a seconds carry
    set_time(64'd77, 64'd499999500);
    wait_core(600);
    set_time(64'h0000_00ff_ffff, 64'd999999600);
    wait_core(600);
    if (!pps_seen_high || !pps_seen_low) begin errors++; $error("pps did not toggle"); end
    if (!sec_carry_seen) begin errors++; $error("no seconds carry seen"); end
    if (mac_time_valid != '0) begin errors++; $error("replicas still valid after a time set: %b", mac_time_valid); end

    // a set moves the master by seconds; the replicas follow
    set_time(64'd123456, 64'd400000000);
    wait_lock("after set");
    wait_core(4000);
    measuring = 1;
    wait_core(20000);
    report_errors("after set");
    measuring = 0;

    // a reset of one MAC domain drops its replica only, which then locks again
    @(negedge mac_clk[2]);
    mac_rst[2] = 1'b1;
    @(negedge mac_clk[2]);
    mac_rst[2] = 1'b0;
    wait_core(8);
    if (mac_time_valid[2]) begin errors++; $error("replica 2 still valid after its MAC reset"); end
    if (mac_time_valid[1:0] != 2'b11) begin errors++; $error("other replicas lost lock on a MAC reset: %b", mac_time_valid); end
    wait_lock("after MAC reset");
    wait_core(4000);
    measuring = 1;
    wait_core(10000);
    report_errors("after MAC reset");
    measuring = 0;

    test_queues();

    if (master_checks < 1000 || master_errors != 0) begin errors++; $error("master: %0d errors in %0d cycles", master_errors, master_checks); end
    if (pps_errors != 0) begin errors++; $error("pps: %0d errors", pps_errors); end
    $display("master: %0d cycles compared", master_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
