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
  // the unit's logic follows rst_core through its reset stage, one cycle late
  logic rst_core_unit = 1'b1;

  always @(posedge clk_core) rst_core_unit <= rst_core;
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
  logic step_req = 1'b0;
  logic [63:0] step_req_offset = '0;
  wire [63:0] sched_now;
  wire [3:0] sched_epoch;
  wire step_pending;
  wire [63:0] step_at;
  wire [63:0] step_offset;
  wire [3:0] step_epoch;
  wire step_apply;
  wire evt_step_applied;
  wire evt_step_refused;
  wire set_busy;
  wire [N-1:0] replica_locked;
  wire [N*64-1:0] mac_sched_ns;
  wire [N*4-1:0] mac_epoch;
  wire [N-1:0] mac_step_pending;
  wire [N*64-1:0] mac_step_at;
  wire [N+1:0] calc_req_ready;
  wire [N+1:0] calc_resp_valid;
  wire calc_resp_future;
  wire [63:0] calc_resp_start;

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
      .pps           (pps),
      .step_req        (step_req),
      .step_req_offset (step_req_offset),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .step_apply      (step_apply),
      .evt_step_applied(evt_step_applied),
      .evt_step_refused(evt_step_refused),
      .set_busy        (set_busy),
      .replica_locked  (replica_locked),
      .mac_sched_ns    (mac_sched_ns),
      .mac_epoch       (mac_epoch),
      .mac_step_pending(mac_step_pending),
      .mac_step_at     (mac_step_at),
      .calc_req_valid  ('0),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   ('0),
      .calc_req_cycle  ('0),
      .calc_req_now    ('0),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start)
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

  // a set takes effect SET_DELAY cycles after it is sampled, a step at the first cycle whose
  // advance reaches step_at; both start a new epoch
  localparam int SET_DELAY = 62;
  localparam longint unsigned STEP_LEAD = 32768;
  int set_countdown = 0;
  logic [`ALK_TIME_FULL_W-1:0] set_held;
  int model_epoch = 0;
  bit model_step_pending = 0;
  longint unsigned model_step_at;
  longint unsigned model_step_offset;
  int model_guard = 0;
  bit model_set_lead = 0;
  longint unsigned model_set_until;
  int steps_applied = 0;
  int steps_refused_expected = 0;

  function automatic longint unsigned model_flat();
    return model_sec * NS_PER_SEC + (model_sub >> 32);
  endfunction

  always @(posedge clk_core) begin
    if (rst_core_unit) begin
      model_sec = 0;
      model_sub = 0;
      model_pps = 1'b0;
      model_epoch = 0;
      model_step_pending = 0;
      model_set_lead = 0;
      set_countdown = 0;
    end else if (set_countdown == 1) begin
      // a step request meets the set as it applies
      if (step_req) steps_refused_expected++;
      set_countdown = 0;
      model_pps = ((model_sub >> 32) < 500000000);
      model_load(set_held);
      model_epoch = (model_step_pending ? model_epoch + 1 : model_epoch) + 1;
      model_step_pending = 0;
      model_guard = 32;
      model_set_lead = 1;
      model_set_until = model_flat() + STEP_LEAD;
    end else begin
      if (set_countdown > 1) set_countdown--;
      if (set_valid && set_countdown == 0) begin
        set_countdown = SET_DELAY;
        set_held = set_value;
      end
      if (model_guard > 0) model_guard--;
      if (model_set_lead && model_flat() >= model_set_until) model_set_lead = 0;
      if (step_req) begin
        if (model_step_pending || set_countdown != 0 || model_guard != 0 || model_set_lead) begin
          steps_refused_expected++;
        end else begin
          model_step_pending = 1;
          model_step_at = model_flat() + STEP_LEAD;
          model_step_offset = step_req_offset;
        end
      end
      model_pps = ((model_sub >> 32) < 500000000);
      model_sub += model_incr;
      if (model_sub >= NS_PER_SEC * FRAC_ONE) begin
        model_sub -= NS_PER_SEC * FRAC_ONE;
        model_sec += 1;
      end
      if (model_step_pending && model_flat() >= model_step_at) begin
        // jump by the offset, split into seconds and ns independently of the design
        longint signed off, sec_part, ns_part, ns_now;
        off = longint'(model_step_offset);
        sec_part = off / longint'(NS_PER_SEC);
        ns_part = off % longint'(NS_PER_SEC);
        if (ns_part < 0) begin
          ns_part += longint'(NS_PER_SEC);
          sec_part -= 1;
        end
        ns_now = longint'(model_sub >> 32) + ns_part;
        model_sec = longint'(model_sec) + sec_part;
        if (ns_now >= longint'(NS_PER_SEC)) begin
          ns_now -= longint'(NS_PER_SEC);
          model_sec += 1;
        end
        model_sub = ($unsigned(ns_now) << 32) | (model_sub & 64'hffffffff);
        model_epoch++;
        model_step_pending = 0;
        model_guard = 32;
        steps_applied++;
      end
    end
    model_incr = cfg_incr;
    last_core_edge = $realtime;
  end

  // master compared every cycle, after the design has settled
  always @(negedge clk_core) begin
    if (!rst_core_unit) begin
      master_checks++;
      if (time_now !== {model_sec[47:0], model_sub[63:32], model_sub[31:0]}) begin
        master_errors++;
        if (master_errors < 5)
          begin errors++; $error("master %h, model %0d s %0d ns", time_now, model_sec, model_sub >> 32); end
      end
      if (sched_now !== model_flat() || sched_epoch !== 4'(model_epoch)) begin
        master_errors++;
        if (master_errors < 5)
          begin errors++; $error("schedule time %0d epoch %0d, model %0d epoch %0d", sched_now, sched_epoch, model_flat(), model_epoch); end
      end
      // the pending step shows from the cycle after its request, so no request meets a hidden step
      if (step_pending !== model_step_pending
          || (model_step_pending && (step_at !== model_step_at || step_epoch !== 4'(model_epoch + 1)))) begin
        master_errors++;
        if (master_errors < 5)
          begin errors++; $error("step pending %b at %0d epoch %0d, model %b at %0d", step_pending, step_at, step_epoch, model_step_pending, model_step_at); end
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

  // timed steps
  int applied_seen = 0;
  int refused_seen = 0;

  always @(posedge clk_core) begin
    if (evt_step_applied) applied_seen++;
    if (evt_step_refused) refused_seen++;
  end

  task automatic request_step(input longint signed offset);
    @(negedge clk_core);
    step_req = 1'b1;
    step_req_offset = offset;
    @(negedge clk_core);
    step_req = 1'b0;
  endtask

  task automatic test_steps();
    longint signed offsets[8] = '{1, -1, 1000, -1000, 1234567, -3456789, 64'd1000000007, -64'd2000000003};
    foreach (offsets[i]) begin
      request_step(offsets[i]);
      wait_core(100);
      request_step(5);
      while (step_pending) @(posedge clk_core);
      wait_core(40);
      if (mac_time_valid != '1) begin errors++; $error("replicas lost valid time across a step: %b", mac_time_valid); end
    end
    for (int p = 0; p < N; p++) begin
      if (mac_epoch[p*4+:4] !== sched_epoch) begin errors++; $error("replica %0d epoch %0d, master %0d", p, mac_epoch[p*4+:4], sched_epoch); end
    end
    if (applied_seen != 8 || steps_applied != 8 || refused_seen != steps_refused_expected || refused_seen != 8) begin
      errors++;
      $error("steps applied %0d (model %0d), refused %0d (model %0d)", applied_seen, steps_applied, refused_seen, steps_refused_expected);
    end
    $display("steps: %0d applied, %0d refused", applied_seen, refused_seen);
  endtask

  // Step requests from the write of a time set through its lead: in the write cycle, while the set is
  // computed, in the cycle it applies, 40 cycles after it, at random points of the lead and in every
  // cycle around its end, where the first request at or after the set time plus the lead is taken.
  // the register block refuses a commit while set_busy is high, from the set through its lead
  int set_busy_errors = 0;

  task automatic expect_set_busy(bit value, string when);
    @(negedge clk_core);
    if (set_busy !== value) begin
      errors++;
      set_busy_errors++;
      $error("set_busy %b %s, expected %b", set_busy, when, value);
    end
  endtask

  task automatic test_set_step();
    longint unsigned set_flat;
    longint unsigned lead_end;
    longint unsigned taken_at;
    int refused_before;
    int expected_before;
    int applied_before;
    int requests;
    refused_before = refused_seen;
    expected_before = steps_refused_expected;
    applied_before = applied_seen;
    set_flat = 64'd2000 * NS_PER_SEC + 64'd70000;

    @(negedge clk_core);
    set_value = {48'd2000, 32'd70000, 32'h0};
    set_valid = 1'b1;
    step_req = 1'b1;
    step_req_offset = 64'd1000;
    @(negedge clk_core);
    set_valid = 1'b0;
    step_req = 1'b0;
    expect_set_busy(1, "in the cycle after the set");
    wait_core(10);
    expect_set_busy(1, "while the set is computed");
    request_step(1000);
    while (set_countdown != 1) @(negedge clk_core);
    step_req = 1'b1;
    @(negedge clk_core);
    step_req = 1'b0;
    lead_end = set_flat + STEP_LEAD;
    if (!model_set_lead || model_set_until != lead_end) begin
      errors++;
      $error("set lead not started at the set, model lead_end %0d", model_set_until);
    end
    wait_core(39);
    request_step(1000);
    requests = 4;
    for (int k = 0; k < 6; k++) begin
      wait_core(100 + $urandom % 2500);
      expect_set_busy(1, "in the set's lead");
      request_step(-1000);
      requests++;
    end
    if (model_flat() >= lead_end - 100) begin
      errors++;
      $error("random requests ran past the lead");
    end

    // the last cycles of the lead and the first after it, a request in each lead_end one is taken
    while (model_flat() + 10 < lead_end) @(negedge clk_core);
    step_req = 1'b1;
    step_req_offset = 64'd5000;
    while (!step_pending) begin
      @(negedge clk_core);
      requests++;
    end
    step_req = 1'b0;
    expect_set_busy(0, "once a step was taken after the set's lead");
    taken_at = step_at - STEP_LEAD;
    if (taken_at < lead_end || taken_at >= lead_end + 3) begin
      errors++;
      $error("step taken at schedule time %0d, the set lead ends at %0d", taken_at, lead_end);
    end
    while (step_pending) @(posedge clk_core);
    wait_core(40);
    wait_lock("after the set and the step");
    wait_core(4000);

    if (applied_seen - applied_before != 1 || refused_seen - refused_before != requests - 1
        || steps_refused_expected - expected_before != requests - 1) begin
      errors++;
      $error("set lead: %0d requests, %0d refused (model %0d), %0d applied", requests,
             refused_seen - refused_before, steps_refused_expected - expected_before,
             applied_seen - applied_before);
    end
    $display("set lead: %0d requests, %0d refused, step taken at %0d ns after the set", requests,
             refused_seen - refused_before, taken_at - set_flat);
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

  // timed steps seen from the MAC domains: every edge of every valid replica is compared with
  // the ideal line of the epoch it shows, and the switch with the step instant
  localparam real STAMP_BOUND_NS = 1.875;
  localparam real STAMP_WINDOW_NS = 20.0;
  localparam int STAMPS_PER_STEP = 12;

  longint unsigned watch_at = '1;
  longint signed watch_offset = 0;
  logic [3:0] watch_epoch = 4'd1;
  real watch_armed_time = 1.0e30;
  bit step_checks = 0;
  bit excused[N];
  real step_worst_sched[N];
  real step_worst_time[N];
  real step_worst_replica[N];
  real run_worst_sched = 0.0;
  real run_worst_time = 0.0;
  real run_worst_replica = 0.0;
  real run_worst_stamp = 0.0;
  int switches[N];
  int zone_edges[N];
  int valid_drops[N];
  int loads_seen[N];
  int straddles_seen[N];
  int near_drops[N];
  real valid_again[N];
  longint unsigned request_flat = 0;
  longint signed offset_delay[N];
  int double_wraps = 0;
  longint step_edges[N];
  int stamp_count[N];
  longint signed stamp_whole[N][$];
  real stamp_frac[N][$];
  logic [RW-1:0] rx_waiting[N][$];

  function automatic void ideal_flat(input real at, output longint signed whole, output real frac);
    whole = longint'(model_sec * NS_PER_SEC + (model_sub >> 32));
    frac = real'(model_sub & 64'hffffffff) / 4294967296.0
        + (at - last_core_edge) / core_period * (real'(model_incr) / 4294967296.0);
  endfunction

  function automatic longint signed flat_of(input logic [`ALK_TIME_W-1:0] value);
    return longint'(value[79:32]) * longint'(NS_PER_SEC) + longint'(value[31:0]);
  endfunction

  for (genvar p = 0; p < N; p++) begin : g_step_watch
    bit shown_new_last = 0;
    bit checked_last = 0;
    longint signed sched_last = 0;
    bit tx_driving = 0;
    bit rx_driving = 0;

    initial begin
      excused[p] = 0;
      switches[p] = 0;
      zone_edges[p] = 0;
      valid_drops[p] = 0;
      loads_seen[p] = 0;
      straddles_seen[p] = 0;
      near_drops[p] = 0;
      step_edges[p] = 0;
      stamp_count[p] = 0;
      step_worst_sched[p] = 0.0;
      step_worst_time[p] = 0.0;
      step_worst_replica[p] = 0.0;
    end

    // the cycle that adds the offset: its distance from the request and the double ns wrap
    always @(posedge mac_clk[p]) begin
      if (step_checks && dut.g_port[p].u_replica.arm_reg == 2'd1) begin
        offset_delay[p] = longint'(dut.g_port[p].u_replica.flat_reg) - longint'(request_flat);
        if (dut.g_port[p].u_replica.offset_wraps == 2'd2) double_wraps++;
      end
    end

    always @(posedge clk_core) begin
      if (dut.g_port[p].u_loop.fresh && dut.g_port[p].u_loop.straddle) straddles_seen[p]++;
      if (dut.g_port[p].u_loop.fresh && dut.g_port[p].u_loop.want_load && dut.g_port[p].u_loop.s4_near_reg)
        near_drops[p]++;
    end

    always @(posedge mac_clk[p]) begin
      real edge_time;
      longint signed whole;
      longint signed old_whole;
      longint signed line_whole;
      longint signed sched_value;
      real frac;
      real err;
      real old_position;
      bit model_new;
      bit shown_new;
      logic [3:0] epoch_shown;
      edge_time = $realtime;
      #0.01;
      if (step_checks && dut.g_port[p].u_replica.load_now && !excused[p]) loads_seen[p]++;
      if (tx_driving) s_txts_valid[p] = 1'b0;
      tx_driving = 0;
      if (excused[p] && mac_time_valid[p] && valid_again[p] == 0.0) valid_again[p] = edge_time;
      if (step_checks && !excused[p] && !mac_time_valid[p]) begin
        valid_drops[p]++;
        if (valid_drops[p] < 3) begin errors++; $error("port %0d lost valid time during the step test", p); end
      end
      if (step_checks && mac_time_valid[p]) begin
        ideal_flat(edge_time, whole, frac);
        model_new = (4'(model_epoch) == watch_epoch);
        epoch_shown = mac_epoch[p*4+:4];
        shown_new = (epoch_shown == watch_epoch);
        if (!shown_new && epoch_shown != watch_epoch - 4'd1) begin
          errors++;
          $error("port %0d epoch %0d, expected %0d or %0d", p, epoch_shown, watch_epoch - 4'd1, watch_epoch);
        end
        old_whole = model_new ? whole - watch_offset : whole;
        line_whole = shown_new ? old_whole + watch_offset : old_whole;
        sched_value = longint'(mac_sched_ns[p*64+:64]);

        // value against the line of the epoch shown
        err = real'(sched_value - line_whole) - frac;
        if (err < 0) err = -err;
        if (err > step_worst_sched[p]) step_worst_sched[p] = err;
        err = real'(flat_of(mac_time[p*`ALK_TIME_W+:`ALK_TIME_W]) - line_whole) - frac;
        if (err < 0) err = -err;
        if (err > step_worst_time[p]) step_worst_time[p] = err;
        err = real'(longint'(dut.g_port[p].u_replica.sec_reg) * longint'(NS_PER_SEC)
                    + longint'(dut.g_port[p].u_replica.ns_reg) - line_whole)
            + real'(dut.g_port[p].u_replica.frac_reg) / 4294967296.0 - 0.5 - frac;
        if (err < 0) err = -err;
        if (err > step_worst_replica[p]) step_worst_replica[p] = err;
        step_edges[p]++;

        // the switch: the replica shows the new epoch once its rounded time reaches step_at, so
        // the ideal old line at that edge lies between step_at less 1.5 ns and step_at plus 0.5 ns
        old_position = real'(old_whole - longint'(watch_at)) + frac;
        if (shown_new && old_position < -1.5) begin
          errors++;
          $error("port %0d switched %0.3f ns before the step instant", p, -old_position);
        end
        if (!shown_new && old_position >= 0.5) begin
          errors++;
          $error("port %0d still in the old epoch %0.3f ns after the step instant", p, old_position);
        end
        if (old_position >= -1.5 && old_position < 0.5) zone_edges[p]++;

        // the cycle of the switch: the last old value is below step_at, the first new one less
        // the offset is at or above it
        if (shown_new && !shown_new_last && checked_last) begin
          switches[p]++;
          if (!(sched_last < longint'(watch_at) && sched_value - watch_offset >= longint'(watch_at)
                && sched_value - watch_offset - sched_last <= 16)) begin
            errors++;
            $error("port %0d switch not exact: last old %0d, first new %0d, step_at %0d", p, sched_last,
                   sched_value, watch_at);
          end
        end

        // the launcher's view of the pending step
        if (!shown_new && edge_time > watch_armed_time && mac_step_pending[p] !== 1'b1) begin
          errors++;
          $error("port %0d: mac_step_pending low before the step", p);
        end
        if (!shown_new && mac_step_pending[p] && mac_step_at[p*64+:64] !== watch_at) begin
          errors++;
          $error("port %0d: mac_step_at %0d, expected %0d", p, mac_step_at[p*64+:64], watch_at);
        end
        if (shown_new && mac_step_pending[p] !== 1'b0) begin
          errors++;
          $error("port %0d: mac_step_pending high after the step", p);
        end

        // time stamps taken around the instant, checked when read back from the queues
        if (old_position > -STAMP_WINDOW_NS && old_position < STAMP_WINDOW_NS
            && stamp_count[p] < STAMPS_PER_STEP) begin
          logic [RW-1:0] record;
          record = '0;
          record[`ALK_TSREC_TIME] = mac_time[p*`ALK_TIME_W+:`ALK_TIME_W];
          record[`ALK_TSREC_SEQID] = 16'(stamp_count[p]);
          stamp_whole[p].push_back(line_whole);
          stamp_frac[p].push_back(frac);
          s_txts_valid[p] = 1'b1;
          s_txts_data[p*RW+:RW] = record;
          tx_driving = 1;
          rx_waiting[p].push_back(record);
          stamp_count[p]++;
        end
        shown_new_last = shown_new;
        sched_last = sched_value;
        checked_last = 1;
      end else begin
        checked_last = 0;
      end
    end

    // rx records enter in the core domain, one per cycle
    always @(negedge clk_core) begin
      if (rx_waiting[p].size() > 0) begin
        s_rxts_valid[p] = 1'b1;
        s_rxts_data[p*RW+:RW] = rx_waiting[p].pop_front();
        rx_driving = 1;
      end else if (rx_driving) begin
        s_rxts_valid[p] = 1'b0;
        rx_driving = 0;
      end
    end
  end

  // stamps of one step: both queues of every port, against the ideal line of their epoch
  task automatic check_stamps(input string what, input int skip_port);
    for (int p = 0; p < N; p++) begin
      for (int dir = 0; dir < 2; dir++) begin
        for (int i = 0; i < stamp_count[p]; i++) begin
          logic valid;
          logic [RW-1:0] record;
          real err;
          read_record(p, dir, valid, record);
          if (!valid || record[`ALK_TSREC_SEQID] !== 16'(i)) begin
            errors++;
            $error("%s: port %0d dir %0d stamp %0d missing", what, p, dir, i);
            continue;
          end
          err = real'(flat_of(record[`ALK_TSREC_TIME]) - stamp_whole[p][i]) - stamp_frac[p][i];
          if (err < 0) err = -err;
          if (err > run_worst_stamp) run_worst_stamp = err;
          if (err > STAMP_BOUND_NS) begin
            errors++;
            $error("%s: port %0d dir %0d stamp %0d off by %0.3f ns", what, p, dir, i, err);
          end
        end
      end
      if (p != skip_port && stamp_count[p] < 4) begin errors++; $error("%s: port %0d took only %0d stamps", what, p, stamp_count[p]); end
      stamp_count[p] = 0;
      stamp_whole[p].delete();
      stamp_frac[p].delete();
    end
  endtask

  task automatic reset_port(input int p);
    @(negedge mac_clk[p]);
    excused[p] = 1;
    valid_again[p] = 0.0;
    mac_rst[p] = 1'b1;
    @(negedge mac_clk[p]);
    mac_rst[p] = 1'b0;
    // the first cycle after the reset shows no valid time
    @(posedge mac_clk[p]);
    #0.01;
    if (mac_time_valid[p]) begin errors++; $error("port %0d valid in the first cycle after its reset", p); end
  endtask

  // one step under test; reset_at_us > 0 resets port 2 that long after the request
  task automatic timed_step(input longint signed offset, input string rate, input real reset_at_us,
                            input longint unsigned request_at = 0);
    real request_time;
    real relock_time;
    int refused_before;
    string what;
    what = $sformatf("step %0d ns at %s", offset, rate);
    if (request_at == 0) wait_core(1 + $urandom % 64);
    else while (model_flat() < request_at) @(negedge clk_core);
    for (int p = 0; p < N; p++) begin
      step_worst_sched[p] = 0.0;
      step_worst_time[p] = 0.0;
      step_worst_replica[p] = 0.0;
      zone_edges[p] = 0;
      switches[p] = 0;
    end

    // the request is held for two cycles, so the second meets the first in the cycle after it
    refused_before = refused_seen;
    if (request_at == 0) @(negedge clk_core);
    step_req = 1'b1;
    step_req_offset = offset;
    request_flat = sched_now;
    @(negedge clk_core);
    if (!step_pending) begin errors++; $error("%s: step_pending low in the cycle after the request", what); end
    watch_at = step_at;
    watch_offset = offset;
    watch_epoch = step_epoch;
    request_time = $realtime;
    watch_armed_time = request_time + 1000.0;
    @(negedge clk_core);
    step_req = 1'b0;
    wait_core(4);
    if (refused_seen != refused_before + 1) begin errors++; $error("%s: request in the cycle after a step not refused", what); end

    if (reset_at_us > 0.0) begin
      #(reset_at_us * 1000.0 - ($realtime - request_time));
      reset_port(2);
    end

    // a request while the step is pending
    wait_core(200 + $urandom % 200);
    if (step_pending) request_step(17);

    while (sched_epoch != watch_epoch) @(posedge clk_core);
    wait_core(1000);
    if (reset_at_us > 0.0) begin
      relock_time = $realtime;
      while (!mac_time_valid[2]) begin
        @(posedge clk_core);
        if ($realtime - relock_time > 60000.0) $fatal(1, "%s: port 2 did not relock", what);
      end
      excused[2] = 0;
      $display("%s: port 2 reset %0.1f us after the request, valid again %0.2f us %s the step",
               what, reset_at_us, (valid_again[2] - request_time) / 1000.0 - real'(STEP_LEAD) / 1000.0,
               valid_again[2] - request_time < real'(STEP_LEAD) ? "(negative: before)" : "after");
      wait_core(2000);
    end
    for (int p = 0; p < N; p++) begin
      if (mac_epoch[p*4+:4] !== sched_epoch) begin errors++; $error("%s: port %0d epoch %0d, master %0d", what, p, mac_epoch[p*4+:4], sched_epoch); end
      // a port reset during the step switches by itself only if it is valid by then
      if (!(reset_at_us > 0.0 && p == 2) && switches[p] != 1) begin
        errors++;
        $error("%s: port %0d switched %0d times", what, p, switches[p]);
      end
    end
    check_stamps(what, reset_at_us > 0.0 ? 2 : -1);
    for (int p = 0; p < N; p++) begin
      $display("%s: port %0d worst error mac_sched_ns %0.3f ns, mac_time %0.3f ns, replica %0.3f ns over %0d edges, %0d edges near the instant",
               what, p, step_worst_sched[p], step_worst_time[p], step_worst_replica[p], step_edges[p], zone_edges[p]);
      if (step_worst_sched[p] > BOUND_NS || step_worst_time[p] > BOUND_NS || step_worst_replica[p] > BOUND_NS) begin
        errors++;
        $error("%s: port %0d above the %0.1f ns budget", what, p, BOUND_NS);
      end
      if (step_worst_sched[p] > run_worst_sched) run_worst_sched = step_worst_sched[p];
      if (step_worst_time[p] > run_worst_time) run_worst_time = step_worst_time[p];
      if (step_worst_replica[p] > run_worst_replica) run_worst_replica = step_worst_replica[p];
      step_edges[p] = 0;
    end
  endtask

  task automatic test_timed_steps();
    longint signed offsets[8] = '{1, -1, 1000, -1000, 1000000, -1000000, 64'd2000000000, -64'd2000000000};
    int applied_before;
    applied_before = applied_seen;
    @(negedge clk_core);
    watch_epoch = sched_epoch + 4'd1;
    watch_at = sched_now + 64'd1000000000000;
    step_checks = 1;
    foreach (offsets[i]) begin
      @(negedge clk_core);
      cfg_incr = incr_for_ppm(200.0);
      if (i == 0) wait_core(4000);
      timed_step(offsets[i], "+200 ppm", (i == 2) ? 1.0 : 0.0);
    end
    @(negedge clk_core);
    cfg_incr = incr_for_ppm(-200.0);
    wait_core(4000);
    foreach (offsets[i]) begin
      timed_step(offsets[i], "-200 ppm", (i == 5) ? 31.5 : 0.0);
    end

    // the offset of a small negative step has almost a whole second of ns, so a replica that adds it
    // in the cycle its count passes a second wraps twice; a positioning step puts the master where the
    // next request makes one port's offset cycle fall there
    for (int k = 0; k < 6; k++) begin
      int p;
      longint signed target;
      longint signed position;
      longint unsigned place_at;
      p = k % N;
      target = (longint'(NS_PER_SEC) - 3 - offset_delay[p] - 2 * (k / N)) % longint'(NS_PER_SEC);
      if (target < 0) target += longint'(NS_PER_SEC);
      // the positioning request is taken within two ns after place_at, so its step_at is at most
      // two ns above the estimate and the second request, 20 us after the step, waits at most two ns more
      place_at = model_flat() + 1000;
      position = (target - longint'((place_at + STEP_LEAD + 2 + 20000) % NS_PER_SEC)) % longint'(NS_PER_SEC);
      if (position < 0) position += longint'(NS_PER_SEC);
      timed_step(position, "-200 ppm, positioning", 0.0, place_at);
      place_at = watch_at + position + 20000;
      if (model_flat() >= place_at) begin errors++; $error("second edge request placed in the past"); end
      place_at = place_at + ((longint'(target) - longint'(place_at % NS_PER_SEC)) % longint'(NS_PER_SEC)
                             + longint'(NS_PER_SEC)) % longint'(NS_PER_SEC);
      timed_step(-1, "-200 ppm, second edge", 0.0, place_at);
    end
    if (double_wraps == 0) begin errors++; $error("no offset cycle fell where the ns wrap twice"); end
    $display("offset cycles with a double ns wrap: %0d", double_wraps);

    step_checks = 0;
    for (int p = 0; p < N; p++) begin
      if (loads_seen[p] != 0) begin errors++; $error("port %0d was loaded %0d times during the steps", p, loads_seen[p]); end
      if (valid_drops[p] != 0) begin errors++; $error("port %0d lost valid time in %0d cycles", p, valid_drops[p]); end
      $display("port %0d: %0d marks dropped as straddling a step, %0d loads held back close before a step", p,
               straddles_seen[p], near_drops[p]);
    end
    if (applied_seen - applied_before != 28) begin errors++; $error("%0d steps applied, expected 28", applied_seen - applied_before); end
    $display("timed steps: worst error mac_sched_ns %0.3f ns, mac_time %0.3f ns, replica %0.3f ns (budget %0.1f ns), time stamps %0.3f ns (budget %0.3f ns)",
             run_worst_sched, run_worst_time, run_worst_replica, BOUND_NS, run_worst_stamp, STAMP_BOUND_NS);
  endtask

  string test_name = "replica";

  initial begin
    void'($value$plusargs("test=%s", test_name));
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

    if (test_name == "steps") begin
      // steps are refused in the lead of the set above
      while (model_set_lead) @(negedge clk_core);
      test_timed_steps();
    end else if (test_name == "set_step") begin
      test_set_step();
    end else begin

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
    test_steps();
    end

    // replicas follow the flat schedule time
    wait_core(4000);
    for (int p = 0; p < N; p++) begin
      longint signed diff;
      @(posedge mac_clk[p]);
      #0.01;
      diff = longint'(mac_sched_ns[p*64+:64]) - longint'(mac_time[p*`ALK_TIME_W+32+:48]) * 1000000000
          - longint'(mac_time[p*`ALK_TIME_W+:32]);
      if (diff != 0) begin errors++; $error("replica %0d schedule time differs from its {s, ns} by %0d", p, diff); end
    end

    if (master_checks < 1000 || master_errors != 0) begin errors++; $error("master: %0d errors in %0d cycles", master_errors, master_checks); end
    if (pps_errors != 0) begin errors++; $error("pps: %0d errors", pps_errors); end
    $display("master: %0d cycles compared", master_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
