  longint cbs_model;
  bit cbs_on = 0;
  int cbs_errors = 0;
  int cbs_compared = 0;
  int cbs_rem[2] = '{0, 0};
  int cbs_cls[2] = '{0, 0};
  int cbs_launch_neg = 0;
  longint cbs_model_before;
  longint cbs_charged = 0;
  longint cbs_cycles = 0;
  int cbs_shaper = 0;
  int cbs_class = 3;

  // gate events, as the walker would send them
  typedef struct {
    longint t;
    logic [7:0] states;
    logic [1:0] op;
    logic [3:0] epoch;
    bit now;
    bit hold_done;
  } gev_t;

  gev_t plan_q[$];
  gev_t send_q[$];
  gev_t model_q[$];
  longint lookahead_ns = 2000;
  bit gates_planned = 0;

  function automatic logic [`ALK_GEV_W-1:0] gev_pack(input gev_t e);
    logic [`ALK_GEV_W-1:0] d;
    d = '0;
    d[`ALK_GEV_TIME] = 64'(e.t);
    d[`ALK_GEV_STATES] = e.states;
    d[`ALK_GEV_OP] = e.op;
    d[`ALK_GEV_EPOCH] = e.epoch;
    d[`ALK_GEV_NOW] = e.now;
    return d;
  endfunction

  function automatic gev_t gev(input longint t, input logic [7:0] states, input logic [1:0] op,
                               input logic [3:0] epoch, input bit now);
    gev_t e;
    e.t = t;
    e.states = states;
    e.op = op;
    e.epoch = epoch;
    e.now = now;
    e.hold_done = 0;
    return e;
  endfunction

  // the state in force, sent at once
  task automatic send_now(input logic [7:0] states, input logic [1:0] op);
    gev_t e;
    e = gev(r_at(mac_edges), states, op, mac_epoch, 1);
    send_q.push_back(e);
    model_q.push_back(e);
  endtask

  // events planned ahead leave once they are within the lookahead of the replica
  task automatic plan(input longint t, input logic [7:0] states, input logic [1:0] op);
    plan_q.push_back(gev(t, states, op, mac_epoch, 0));
    gates_planned = 1;
  endtask

  always @(posedge clk_core) begin
    bit took;
    took = gev_valid && gev_ready;
    #0.01;
    if (port_rst_core) begin
      gev_valid = 1'b0;
      send_q.delete();
    end else begin
      if (took) void'(send_q.pop_front());
      gev_valid = (send_q.size() > 0);
      if (gev_valid) gev_data = gev_pack(send_q[0]);
    end
  end

  // model of the gate states in force per MAC cycle, from the events sent; a cycle is numbered by
  // the edge that begins it, and its replica time is r_at of that number
  bit model_known = 0;
  logic [7:0] model_gates = '0;
  bit model_hold = 0;
  bit model_op_hold = 0;
  bit hold_expect_valid = 0;
  bit hold_expect = 0;
  int gate_errors = 0;
  int hold_errors = 0;
  int hold_checked = 0;
  int gate_cycles_checked = 0;
  logic [7:0] gate_hist[longint];
  bit op_hold_hist[longint];

  typedef struct {
    int cls;
    int ch;
    longint from_cycle;
    longint to_cycle;
    bit skip;
    int id;
  } span_t;
  span_t spans[$];
  int span_errors = 0;
  int spans_checked = 0;
  longint launch_cycle[int];
  bit log_launches = $test$plusargs("launch_log");
  longint launch_r[int];

  function automatic int frame_duration(input int len);
    return (len + 7) / 8 + 4;
  endfunction

  function automatic int hold_advance_of(input logic [1:0] op);
    return (op == `ALK_GOP_HOLD) ? int'(cfg_tsel[32+:16]) : int'(cfg_tsel[48+:16]);
  endfunction

  task automatic gate_model_cycle();
    longint n;
    longint r;
    logic [7:0] dut_gates;
    bit dut_now;
    int pending;
    n = mac_edges;
    r = r_at(n);
    dut_gates = u_tsel.u_gate.gate_state;
    dut_now = u_tsel.u_gate.apply && u_tsel.u_gate.now_reg[0];

    if (port_rst_mac) begin
      model_known = 0;
      model_q.delete();
      plan_q.delete();
      hold_expect_valid = 0;
      spans.delete();
      launch_q[0].delete();
      launch_q[1].delete();
      return;
    end

    // the hold request decided in the previous cycle
    if (hold_expect_valid) begin
      hold_checked++;
      if (tx_hold !== hold_expect) begin
        hold_errors++;
        if (hold_errors < 5) $error("cycle %0d: tx_hold %0b, model %0b", n, tx_hold, hold_expect);
      end
    end

    // walker stand-in
    while (plan_q.size() > 0 && plan_q[0].t <= r + lookahead_ns) begin
      send_q.push_back(plan_q[0]);
      model_q.push_back(plan_q[0]);
      void'(plan_q.pop_front());
    end

    // events of an older epoch never apply
    while (model_q.size() > 0 && model_q[0].epoch != mac_epoch && model_q[0].epoch != 4'(mac_epoch + 1))
      void'(model_q.pop_front());

    if (dut_now) begin
      if (model_q.size() == 0 || !model_q[0].now || model_q[0].epoch != mac_epoch) begin
        gate_errors++;
        $error("cycle %0d: state in force applied that the model does not expect", n);
      end else begin
        model_gates = model_q[0].states;
        if (model_q[0].op == `ALK_GOP_HOLD) model_hold = 1;
        if (model_q[0].op == `ALK_GOP_RELEASE) model_hold = 0;
        if (model_q[0].op != `ALK_GOP_SET) model_op_hold = (model_q[0].op == `ALK_GOP_HOLD);
        model_known = 1;
        void'(model_q.pop_front());
      end
    end else if (model_known && model_q.size() > 0 && !model_q[0].now && model_q[0].epoch == mac_epoch
                 && model_q[0].t <= r + `ALK_TS_GATE_LEAD_NS) begin
      model_gates = model_q[0].states;
      if (model_q[0].op != `ALK_GOP_SET) begin
        model_op_hold = (model_q[0].op == `ALK_GOP_HOLD);
        if (!model_q[0].hold_done) model_hold = (model_q[0].op == `ALK_GOP_HOLD);
      end
      void'(model_q.pop_front());
    end

    // hold and release act their advance ahead of the event, on the first one still to act
    if (model_known) begin
      for (int i = 0; i < model_q.size(); i++) begin
        if (model_q[i].epoch == mac_epoch && !model_q[i].now && !model_q[i].hold_done
            && model_q[i].op != `ALK_GOP_SET) begin
          if (model_q[i].t <= r + `ALK_TS_HOLD_LEAD_NS + hold_advance_of(model_q[i].op)
              && !(i == 0 && model_q[0].t <= r + `ALK_TS_GATE_LEAD_NS)) begin
            model_hold = (model_q[i].op == `ALK_GOP_HOLD);
            model_q[i].hold_done = 1;
          end
          break;
        end
      end
    end
    hold_expect_valid = model_known;
    hold_expect = model_hold;

    if (model_known) begin
      gate_cycles_checked++;
      if (dut_gates !== model_gates) begin
        gate_errors++;
        if (gate_errors < 5)
          $error("cycle %0d (replica %0d ns): gate states %02x, model %02x", n, r, dut_gates, model_gates);
      end
    end
    gate_hist[n] = model_known ? model_gates : 8'h00;
    op_hold_hist[n] = model_op_hold;
    if (gate_hist.exists(n - 4000)) begin
      gate_hist.delete(n - 4000);
      op_hold_hist.delete(n - 4000);
    end

    // launches: decided in the cycle before the pulse, the frame occupies its duration from there
    for (int ch = 0; ch < 2; ch++) begin
      if (flush[ch]) begin
        for (int k = 0; k < flush_frames[ch*2+:2]; k++)
          if (launch_q[ch].size() > 0) void'(launch_q[ch].pop_front());
      end
      if (launch[ch]) begin
        int id;
        span_t sp;
        if (launch_q[ch].size() == 0) begin
          span_errors++;
          $error("launch on channel %0d with no fetched frame", ch);
          continue;
        end
        id = launch_q[ch].pop_front();
        if (launch_len[ch*LW+:LW] !== LW'(frames[id].len)) begin
          span_errors++;
          $error("frame %0d launched with length %0d, frame has %0d", id, launch_len[ch*LW+:LW],
                 frames[id].len);
        end
        cbs_launch(ch, id);
        launch_cycle[id] = n - 1;
        if (log_launches) $display("launch of frame %0d on channel %0d in cycle %0d", id, ch, n - 1);
        launch_r[id] = r_at(n - 1);
        sp.cls = frames[id].cls;
        sp.ch = ch;
        sp.from_cycle = n - 1;
        sp.to_cycle = n - 1 + frame_duration(frames[id].len) - 1;
        sp.skip = (ch == 1) && cfg_tsel[0] && mac_cfg[`ALK_MACCFG_PREEMPT_EN];
        sp.id = id;
        spans.push_back(sp);
      end
    end

    cbs_model_before = cbs_model;
    cbs_cycle();

    // every cycle a frame occupies must have its gate open, unless it may overrun into a hold
    pending = 0;
    for (int i = 0; i < spans.size(); i++) begin
      longint c;
      c = spans[i].from_cycle;
      while (c <= spans[i].to_cycle && c <= n) begin
        if (gate_hist.exists(c) && !gate_hist[c][spans[i].cls] && !(spans[i].skip && op_hold_hist[c])) begin
          span_errors++;
          if (span_errors < 5)
            $error("frame %0d of class %0d occupies cycle %0d with its gate closed", spans[i].id,
                   spans[i].cls, c);
          c = spans[i].to_cycle;
        end
        c++;
      end
      spans[i].from_cycle = c;
      if (c > spans[i].to_cycle) spans_checked++;
      else spans[pending++] = spans[i];
    end
    while (spans.size() > pending) void'(spans.pop_back());
  endtask

  // hold events reported to the core
  int hold_events[NC];

  always @(posedge clk_core) begin
    if (!port_rst_core && tsel_evt_hold) hold_events[tsel_evt_hold_class]++;
  end

  // cycle in which the gate event at time t takes effect, counted from cycle n on
  function automatic longint apply_cycle(input longint t, input longint n);
    longint c;
    c = n;
    while (r_at(c) + `ALK_TS_GATE_LEAD_NS < t) c++;
    return c;
  endfunction

  task automatic gate_summary();
    $display("gates: %0d cycles compared, %0d gate errors; hold: %0d cycles compared, %0d errors; %0d frame spans checked, %0d errors",
             gate_cycles_checked, gate_errors, hold_checked, hold_errors, spans_checked, span_errors);
    errors += gate_errors + hold_errors + span_errors;
    if (gates_planned && gate_cycles_checked == 0) begin
      errors++;
      $error("no gate state was compared");
    end
  endtask

  // start the port with gate events: the state in force first, then the planned events
  task automatic start_gates(input logic [7:0] states);
    send_now(states, `ALK_GOP_SET);
  endtask

  // use case: frames wait for their window and start at its opening
  task automatic run_gate_open();
    longint t0;
    longint opens[$];
    int ids[$];
    real worst;
    int exact;
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    // class 7 alone in a window at a varying phase, the other classes in the rest with guard band
    for (int w = 0; w < 40; w++) begin
      longint o;
      o = t0 + w * 3000 + ($urandom % 640);
      opens.push_back(o);
      plan(o, 8'h80, `ALK_GOP_SET);
      plan(o + 400 + ($urandom % 200), 8'h7f, `ALK_GOP_SET);
    end
    fork
      random_traffic_classes(400, 400, 3);
      begin
        for (int w = 0; w < 40; w++) begin
          while (r_at(mac_edges) < opens[w] - 700 - ($urandom % 400)) @(posedge mac_clk);
          build_frame(7, 64 + $urandom % 200, 1);
          ids.push_back(next_id - 1);
        end
      end
    join
    wait_drained(400);
    worst = 0;
    exact = 0;
    foreach (ids[w]) begin
      longint expect_cycle;
      longint stamp;
      if (!launch_cycle.exists(ids[w]) || !first_r.exists(ids[w])) begin
        errors++;
        $error("window %0d: frame %0d never started", w, ids[w]);
        continue;
      end
      expect_cycle = apply_cycle(opens[w], launch_cycle[ids[w]] - 200);
      stamp = first_r[ids[w]];
      if (launch_cycle[ids[w]] != expect_cycle) begin
        errors++;
        $error("window %0d: frame decided in cycle %0d, gate opens in cycle %0d", w,
               launch_cycle[ids[w]], expect_cycle);
      end else begin
        exact++;
      end
      if (stamp - opens[w] > 6 || opens[w] - stamp > 6) begin
        errors++;
        $error("window %0d: first beat at %0d ns, gate opens at %0d ns", w, stamp, opens[w]);
      end
      if ((stamp > opens[w] ? stamp - opens[w] : opens[w] - stamp) > worst)
        worst = (stamp > opens[w] ? stamp - opens[w] : opens[w] - stamp);
    end
    $display("gate_open: %0d windows, %0d started in the opening cycle, worst start error %0.0f ns (limit 6.4 ns)",
             ids.size(), exact, worst);
    if (hold_events[7] != ids.size()) begin
      errors++;
      $error("%0d hold events for class 7, %0d frames waited", hold_events[7], ids.size());
    end
  endtask

  // guard band: the longest frame that fits starts, one byte more waits for the next window
  task automatic run_guard();
    int fitted;
    int refused;
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    fitted = 0;
    refused = 0;
    plan(r_at(mac_edges) + 2100, 8'h00, `ALK_GOP_SET);
    wait_mac(400);
    for (int trial = 0; trial < 24; trial++) begin
      longint o;
      longint c;
      longint n0;
      longint close_t;
      int dmax;
      int len;
      int id;
      bit longer;
      o = r_at(mac_edges) + 2500 + ($urandom % 640);
      n0 = apply_cycle(o, mac_edges);
      dmax = 12 + $urandom % 50;
      // the largest whole ns close that the longest fitting duration still clears
      close_t = r_at(n0) + (32 * dmax + `ALK_TS_GUARD_FIFTHS) / 5 + 1;
      longer = trial % 2;
      len = 8 * (dmax - 4) + longer;
      plan(o, 8'h20, `ALK_GOP_SET);
      plan(close_t, 8'h00, `ALK_GOP_SET);
      plan(close_t + 3000, 8'h20, `ALK_GOP_SET);
      plan(close_t + 6000, 8'h00, `ALK_GOP_SET);
      build_frame(5, len, 1);
      id = next_id - 1;
      while (r_at(mac_edges) < close_t + 7000) @(posedge mac_clk);
      if (!launch_cycle.exists(id)) begin
        errors++;
        $error("trial %0d: %0d B frame never started", trial, len);
      end else if (!longer) begin
        if (launch_cycle[id] != n0) begin
          errors++;
          $error("trial %0d: %0d B frame (%0d cycles) decided in cycle %0d, window opens in %0d",
                 trial, len, dmax, launch_cycle[id], n0);
        end else fitted++;
      end else begin
        if (launch_r[id] < close_t) begin
          errors++;
          $error("trial %0d: %0d B frame (%0d cycles) started in a window it does not fit", trial,
                 len, dmax + 1);
        end else refused++;
      end
    end
    wait_drained(100);
    $display("guard: %0d boundary frames started at the opening, %0d one byte longer kept for the next window",
             fitted, refused);
    if (fitted != 12 || refused != 12) begin
      errors++;
      $error("guard band trials incomplete");
    end
  endtask

  // hold and release with their advances, against the model every cycle
  task automatic run_hold();
    longint t0;
    check_channel = 1;
    tready_pct = 100;
    cfg_tsel[32+:16] = 16'(100 + $urandom % 200);
    cfg_tsel[48+:16] = 16'(50 + $urandom % 100);
    start_port(1'b1, 8'h0f);
    wait_drained(20);
    t0 = r_at(mac_edges) + 3000;
    for (int w = 0; w < 30; w++) begin
      longint h;
      h = t0 + w * 2000 + ($urandom % 640);
      plan(h, 8'hf0, `ALK_GOP_HOLD);
      plan(h + 600 + $urandom % 300, 8'hff, `ALK_GOP_RELEASE);
      plan(h + 1100 + $urandom % 200, 8'hff, `ALK_GOP_SET);
    end
    random_traffic(300, 1000);
    while (r_at(mac_edges) < t0 + 30 * 2000 + 2000) @(posedge mac_clk);
    wait_drained(200);
    // a short advance acts with the gate event
    cfg_tsel[32+:16] = 16'd3;
    cfg_tsel[48+:16] = 16'd0;
    wait_mac(100);
    t0 = r_at(mac_edges) + 3000;
    for (int w = 0; w < 10; w++) begin
      plan(t0 + w * 1500 + ($urandom % 640), 8'hf0, `ALK_GOP_HOLD);
      plan(t0 + w * 1500 + 700 + ($urandom % 100), 8'hff, `ALK_GOP_RELEASE);
    end
    random_traffic(100, 600);
    while (r_at(mac_edges) < t0 + 17000) @(posedge mac_clk);
    wait_drained(200);
    $display("hold: advances %0d and %0d ns, then 3 and 0 ns", 100, 50);
    if (hold_checked < 1000) begin
      errors++;
      $error("hold compared on only %0d cycles", hold_checked);
    end
  endtask

  // credit-based shaper on class 3, checked against an independent credit calculation in steps of
  // 1/625000 bit, with class 3 waiting throughout and its gate open
  task automatic cbs_launch(input int ch, input int id);
    cbs_rem[ch] = frame_duration(frames[id].len);
    cbs_cls[ch] = frames[id].cls;
    if (cbs_on && cbs_cls[ch] == cbs_class && cbs_model_before < 0) cbs_launch_neg++;
  endtask

  task automatic cbs_cycle();
    longint idle;
    longint send;
    longint hi;
    longint lo;
    bit sending;
    longint credit;
    int word;
    word = 2 + 5 * cbs_shaper;
    idle = cfg_tsel[(word+1)*32+:24];
    send = cfg_tsel[(word+2)*32+:24];
    hi = longint'(cfg_tsel[(word+3)*32+:20]) * 625000;
    lo = -longint'(cfg_tsel[(word+4)*32+:20]) * 625000;
    sending = (cbs_rem[0] > 0 && cbs_cls[0] == cbs_class) || (cbs_rem[1] > 0 && cbs_cls[1] == cbs_class);
    credit = (cbs_shaper == 0) ? longint'($signed(u_tsel.u_launch.g_shaper[0].u_cbs.credit_reg))
        : longint'($signed(u_tsel.u_launch.g_shaper[1].u_cbs.credit_reg));
    for (int ch = 0; ch < 2; ch++) if (cbs_rem[ch] > 0) cbs_rem[ch]--;
    if (cbs_on) begin
      cbs_compared++;
      cbs_cycles++;
      if (sending) cbs_charged++;
      if (credit != cbs_model) begin
        cbs_errors++;
        if (cbs_errors < 5) $error("cycle %0d: credit %0d, model %0d", mac_edges, credit, cbs_model);
      end
      if (sending) cbs_model = (cbs_model - 4 * send < lo) ? lo : cbs_model - 4 * send;
      else cbs_model = (cbs_model + 4 * idle > hi) ? hi : cbs_model + 4 * idle;
    end
  endtask

  task automatic run_cbs();
    longint start_cycle;
    int class3;
    longint cycles3;
    real share;
    real expect_share;
    real margin;
    check_channel = 1;
    tready_pct = 100;
    // 2.5 Gb/s idle slope on a 10 Gb/s port, credit limits of 12,000 and 20,000 bits
    cfg_tsel[2*32+:32] = 32'h0000_0031;
    cfg_tsel[3*32+:32] = 32'd2500000;
    cfg_tsel[4*32+:32] = 32'd7500000;
    cfg_tsel[5*32+:32] = 32'd12000;
    cfg_tsel[6*32+:32] = 32'd20000;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    set_cfg(1'b0, 1'b0, 8'h00);
    for (int i = 0; i < 150; i++) build_frame(3, 64 + $urandom % 900, (i % 10 == 0) ? 1 : 0);
    for (int i = 0; i < 400; i++) build_frame(1, 64 + $urandom % 900, 0);
    // long enough for the waiting class to reach its high credit
    wait_mac(1500);
    cbs_model = longint'(cfg_tsel[5*32+:20]) * 625000;
    start_cycle = mac_edges;
    set_cfg(1'b1, 1'b0, 8'h00);
    cbs_on = 1;
    while (count_of(finished, generation) < 300) @(posedge mac_clk);
    cbs_on = 0;
    class3 = 0;
    cycles3 = 0;
    foreach (launch_cycle[id]) begin
      if (frames[id].cls == 3 && launch_cycle[id] >= start_cycle) begin
        class3++;
        cycles3 += (frames[id].len + 20) * 8;
      end
    end
    // credit balance: idle * (cycles - charged) - send * charged = final - initial credit, so the
    // charged share is the idle slope's share within the credit range over the run
    share = real'(cbs_charged) / real'(cbs_cycles);
    expect_share = 2500000.0 / (2500000.0 + 7500000.0);
    margin = (12000.0 + 20000.0) * 625000.0 / (4.0 * 10000000.0 * real'(cbs_cycles));
    $display("cbs: %0d class 3 frames, charged %0.2f%% of %0d cycles, idle slope share %0.2f%% (credit range allows %0.2f%%), line share %0.2f%%",
             class3, 100.0 * share, cbs_cycles, 100.0 * expect_share, 100.0 * margin,
             100.0 * real'(cycles3) / (64.0 * real'(cbs_cycles)));
    $display("cbs: credit compared on %0d cycles, %0d errors, %0d launches with negative credit",
             cbs_compared, cbs_errors, cbs_launch_neg);
    errors += cbs_errors + cbs_launch_neg;
    if (share < expect_share - margin || share > expect_share + margin) begin
      errors++;
      $error("class 3 charged share %0.4f, idle slope gives %0.4f +- %0.4f", share, expect_share, margin);
    end
    if (cbs_compared < 1000) begin
      errors++;
      $error("credit compared on too few cycles");
    end
    wait_drained(600);

    // gates that close on the class and gaps in its traffic, under the bound credit rules
    begin
      longint t0;
      t0 = r_at(mac_edges) + 2500;
      for (int w = 0; w < 20; w++) begin
        plan(t0 + w * 2000, 8'hf7, `ALK_GOP_SET);
        plan(t0 + w * 2000 + 700 + $urandom % 300, 8'hff, `ALK_GOP_SET);
      end
      for (int burst = 0; burst < 8; burst++) begin
        for (int i = 0; i < 6; i++) build_frame(3, 64 + $urandom % 600, (i == 0) ? 1 : 0);
        for (int i = 0; i < 6; i++) build_frame(1, 64 + $urandom % 600, 0);
        wait_drained(200);
        wait_mac(100 + $urandom % 400);
      end
      // a short frame that waited behind long ones leaves positive credit with nothing waiting
      for (int burst = 0; burst < 4; burst++) begin
        for (int i = 0; i < 3; i++) build_frame(1, 1500, 0);
        wait_mac(60);
        build_frame(3, 64, 0);
        wait_drained(200);
      end
      while (r_at(mac_edges) < t0 + 20 * 2000) @(posedge mac_clk);
      wait_drained(200);
    end
  endtask

  task automatic random_traffic_classes(input int count, input int max_len, input int classes);
    for (int i = 0; i < count; i++) begin
      build_frame($urandom % classes, 64 + ($urandom % (max_len - 63)), ($urandom % 5 == 0) ? 1 : 0);
      wait_mac($urandom % 40);
    end
  endtask

  task automatic plan_epoch(input longint t, input logic [7:0] states, input logic [3:0] epoch);
    plan_q.push_back(gev(t, states, `ALK_GOP_SET, epoch, 0));
    gates_planned = 1;
  endtask

  task automatic wait_replica(input longint t);
    while (r_at(mac_edges) < t) @(posedge mac_clk);
  endtask

  task automatic wait_launched(input int id);
    while (!launch_cycle.exists(id)) @(posedge mac_clk);
  endtask

  // the preemptable head frame cannot start while an express frame holds the line, its gate closes,
  // and it goes back to its class queue
  task automatic run_flush_express();
    longint tc;
    int big;
    int late;
    int other;
    int flushes_before;
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b1, 8'b0000_0110);
    wait_drained(20);
    for (int round = 0; round < 6; round++) begin
      flushes_before = flushes_seen;
      tc = r_at(mac_edges) + 3000;
      plan(tc, 8'hfb, `ALK_GOP_SET);
      plan(tc + 3000, 8'hff, `ALK_GOP_SET);
      wait_replica(tc - 1500);
      build_frame(7, 1518, 0);
      big = next_id - 1;
      wait_launched(big);
      build_frame(2, 300, round % 2);
      late = next_id - 1;
      wait_mac(30);
      build_frame(1, 100, 1);
      other = next_id - 1;
      wait_replica(tc + 3000 + 2000);
      if (!launch_r.exists(late) || launch_r[late] < tc + 3000 - `ALK_TS_GATE_LEAD_NS) begin
        errors++;
        $error("round %0d: class 2 frame not kept for its next window", round);
      end
      if (!launch_r.exists(other) || launch_r[other] > tc + 3000) begin
        errors++;
        $error("round %0d: the preemptable channel was not chosen again after the flush", round);
      end
      if (flushes_seen != flushes_before + 1) begin
        errors++;
        $error("round %0d: %0d flushes, expected one", round, flushes_seen - flushes_before);
      end
    end
    wait_drained(100);
    if (tsel_status[`ALK_TS_ST_FLUSHES] != 8'(flushes_seen)) begin
      errors++;
      $error("status counts %0d flushes, %0d seen", tsel_status[`ALK_TS_ST_FLUSHES], flushes_seen);
    end
    $display("flush_express: %0d flushes, %0d frames returned to their class queue", flushes_seen,
             frames_returned);
  endtask

  // the MAC holds the express line past a close, and the class stays closed from then on
  task automatic run_flush_closed();
    longint tc;
    int long_id;
    int others[$];
    int closed[$];
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    tc = r_at(mac_edges) + 3000;
    plan(tc, 8'hef, `ALK_GOP_SET);
    wait_replica(tc - 1500);
    build_frame(6, 1000, 0);
    long_id = next_id - 1;
    wait_launched(long_id);
    wait_mac(2);
    mac_stall[0] = 1;
    build_frame(4, 200, 0);
    closed.push_back(next_id - 1);
    build_frame(4, 64, 0);
    closed.push_back(next_id - 1);
    wait_replica(tc + 50);
    mac_stall[0] = 0;
    for (int i = 0; i < 60; i++) begin
      build_frame(5 + i % 2, 64 + $urandom % 500, (i % 4 == 0) ? 1 : 0);
      others.push_back(next_id - 1);
      if (i % 10 == 0) begin
        build_frame(4, 64 + $urandom % 100, 0);
        closed.push_back(next_id - 1);
      end
      wait_mac($urandom % 30);
    end
    wait_mac(3000);
    foreach (others[i]) begin
      if (!first_r.exists(others[i])) begin
        errors++;
        $error("frame %0d of an open class never left behind the closed class", others[i]);
        break;
      end
    end
    foreach (closed[i]) begin
      if (launch_r.exists(closed[i])) begin
        errors++;
        $error("frame %0d of the closed class started", closed[i]);
      end
    end
    if (flushes_seen == 0) begin
      errors++;
      $error("no flush");
    end
    $display("flush_closed: %0d flushes, %0d open-class frames sent, %0d closed-class frames held",
             flushes_seen, others.size(), closed.size());
  endtask

  // a preemptable frame fetched on the promise of a hold loses it when preemption is switched off
  task automatic run_flush_nopreempt();
    longint th;
    int first;
    int held;
    check_channel = 0;
    tready_pct = 100;
    cfg_tsel[0] = 1'b1;
    start_port(1'b1, 8'b0000_0110);
    wait_drained(20);
    for (int round = 0; round < 4; round++) begin
      int flushes_before;
      flushes_before = flushes_seen;
      set_cfg(1'b1, 1'b1, 8'b0000_0110);
      wait_mac(200);
      th = r_at(mac_edges) + 3000;
      plan(th, 8'hfb, `ALK_GOP_HOLD);
      plan(th + 2000, 8'hff, `ALK_GOP_RELEASE);
      wait_replica(th - 1800);
      build_frame(1, 1518, 0);
      first = next_id - 1;
      wait_launched(first);
      build_frame(2, 1500, round % 2);
      held = next_id - 1;
      while (launch_q[1].size() == 0 || launch_q[1][0] != held) @(posedge mac_clk);
      set_cfg(1'b1, 1'b0, 8'b0000_0110);
      wait_replica(th + 2000 + 3000);
      if (flushes_seen != flushes_before + 1) begin
        errors++;
        $error("round %0d: %0d flushes, expected one", round, flushes_seen - flushes_before);
      end
      if (!launch_r.exists(held) || launch_r[held] < th + 2000 - `ALK_TS_GATE_LEAD_NS) begin
        errors++;
        $error("round %0d: frame %0d did not wait for its next window", round, held);
      end
    end
    wait_drained(100);
    $display("flush_nopreempt: %0d flushes", flushes_seen);
  endtask

  // steps forward and backward: events of the next epoch wait, older ones are dropped
  task automatic run_epoch();
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    fork
      random_traffic_classes(500, 300, 8);
      begin
        for (int round = 0; round < 4; round++) begin
          longint s;
          longint delta;
          longint e;
          logic [7:0] states;
          logic [3:0] next;
          delta = (round % 2) ? -longint'(7000 + $urandom % 30000) : longint'(5000 + $urandom % 30000);
          s = r_at(mac_edges) + 6000;
          states = 8'hff;
          for (longint t = r_at(mac_edges) + 2500; t < s - 300; t += 300 + $urandom % 200) begin
            states = 8'($urandom) | 8'h81;
            plan(t, states, `ALK_GOP_SET);
          end
          // an event of another epoch is never applied
          send_q.push_back(gev(r_at(mac_edges) + 2200, 8'h00, `ALK_GOP_SET, mac_epoch + 4'd3, 0));
          model_q.push_back(gev(r_at(mac_edges) + 2200, 8'h00, `ALK_GOP_SET, mac_epoch + 4'd3, 0));
          wait_replica(s - 1500);
          step_edge = mac_edges;
          while (r_at(step_edge) < s) step_edge++;
          // the replica knows the step instant in its own time ahead of the step
          mac_step_at = 64'(s);
          mac_step_pending = 1'b1;
          step_tenths = delta * 10;
          next = mac_epoch + 4'd1;
          e = r_at(step_edge) + delta;
          states = 8'($urandom) | 8'h81;
          // the state in force after the step, then the events of the new epoch
          send_q.push_back(gev(e, states, `ALK_GOP_SET, next, 1));
          model_q.push_back(gev(e, states, `ALK_GOP_SET, next, 1));
          for (int k = 1; k <= 6; k++) plan_epoch(e + k * 350, 8'($urandom) | 8'h81, next);
          plan_epoch(e + 7 * 350, 8'hff, next);
          wait (mac_epoch == next);
          wait_mac(1200);
        end
      end
    join
    wait_drained(300);
    $display("epoch: 4 steps, epoch now %0d", mac_epoch);
  endtask

  // a window that fills: events every 128 ns, the shortest interval, with traffic
  task automatic run_window();
    longint t0;
    int full_cycles;
    check_channel = 1;
    tready_pct = 100;
    lookahead_ns = 2300;
    start_port(1'b1, 8'b0000_1111);
    wait_drained(20);
    t0 = r_at(mac_edges) + 3000;
    for (int k = 0; k < 150; k++) plan(t0 + k * 128, 8'($urandom) | 8'h11, `ALK_GOP_SET);
    plan(t0 + 150 * 128, 8'hff, `ALK_GOP_SET);
    full_cycles = 0;
    fork
      random_traffic_classes(200, 400, 8);
      while (r_at(mac_edges) < t0 + 151 * 128) begin
        @(posedge mac_clk);
        if (u_tsel.u_gate.count_reg == `ALK_TS_WINDOW) full_cycles++;
      end
    join
    wait_drained(300);
    $display("window: 150 events 128 ns apart, window full in %0d cycles", full_cycles);
    if (full_cycles == 0) begin
      errors++;
      $error("the event window never filled");
    end
  endtask

  // class 1 loses its window to an express frame and is flushed, class 0 waits behind it on the
  // preemptable channel for the next window and must start in it
  task automatic run_flush_behind();
    longint t0;
    int late;
    int worst;
    int ids[$];
    longint opens[$];
    check_channel = 1;
    tready_pct = 100;
    start_port(1'b1, 8'b0000_0011);
    wait_drained(20);
    t0 = r_at(mac_edges) + 4000;
    for (int k = 0; k < 17; k++) begin
      plan(t0 + k * 4000, 8'hfe, `ALK_GOP_SET);
      plan(t0 + k * 4000 + 1000, 8'hfd, `ALK_GOP_SET);
      plan(t0 + k * 4000 + 2000, 8'hfc, `ALK_GOP_SET);
    end
    plan(t0 + 17 * 4000, 8'hff, `ALK_GOP_SET);
    for (int k = 0; k < 16; k++) begin
      longint c;
      c = t0 + (k + 1) * 4000;
      opens.push_back(c + 1000);
      fork
        begin
          wait_replica(c - 1300);
          build_frame(1, 64 + $urandom % 337, k % 3 == 0);
        end
        begin
          wait_replica(c - 400 + 40 * k);
          build_frame(6, 1518, 0);
        end
        begin
          wait_replica(c + 400);
          build_frame(0, 256, k % 2);
          ids.push_back(next_id - 1);
        end
      join
    end
    wait_replica(t0 + 18 * 4000);
    wait_drained(100);
    late = 0;
    worst = 0;
    foreach (ids[k]) begin
      longint limit;
      limit = opens[k] + 1000 - (32 * frame_duration(256) + `ALK_TS_GUARD_FIFTHS) / 5;
      if (!launch_r.exists(ids[k])) begin
        late++;
        errors++;
        $error("round %0d: class 0 frame %0d never started", k, ids[k]);
      end else if (launch_r[ids[k]] < opens[k] - `ALK_TS_GATE_LEAD_NS || launch_r[ids[k]] > limit) begin
        late++;
        errors++;
        $error("round %0d: class 0 frame decided at %0d ns, its window is %0d to %0d ns", k,
               launch_r[ids[k]], opens[k], limit);
      end else if (launch_r[ids[k]] - opens[k] > worst) begin
        worst = int'(launch_r[ids[k]] - opens[k]);
      end
    end
    $display("flush_behind: %0d flushes, %0d class 0 frames outside their window, latest in window %0d ns after the opening",
             flushes_seen, late, worst);
    if (flushes_seen < 4) begin
      errors++;
      $error("only %0d flushes, the case was not reached", flushes_seen);
    end
  endtask

  // both shapers at once: shaper 1 on class 5 checked against the model in every cycle while
  // shaper 0 limits class 2 and class 0 fills the line
  task automatic run_cbs_second();
    longint start_cycle;
    real share;
    real expect_share;
    real margin;
    int class5;
    check_channel = 1;
    tready_pct = 100;
    cbs_shaper = 1;
    cbs_class = 5;
    cfg_tsel[2*32+:32] = 32'h0000_0021;
    cfg_tsel[3*32+:32] = 32'd2500000;
    cfg_tsel[4*32+:32] = 32'd7500000;
    cfg_tsel[5*32+:32] = 32'd12000;
    cfg_tsel[6*32+:32] = 32'd12000;
    cfg_tsel[7*32+:32] = 32'h0000_0051;
    cfg_tsel[8*32+:32] = 32'd1500000;
    cfg_tsel[9*32+:32] = 32'd8500000;
    cfg_tsel[10*32+:32] = 32'd12000;
    cfg_tsel[11*32+:32] = 32'd12000;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    set_cfg(1'b0, 1'b0, 8'h00);
    for (int i = 0; i < 150; i++) build_frame(5, 64 + $urandom % 1400, (i % 10 == 0) ? 1 : 0);
    for (int i = 0; i < 150; i++) build_frame(2, 64 + $urandom % 1400, 0);
    for (int i = 0; i < 400; i++) build_frame(0, 64 + $urandom % 1400, 0);
    wait_mac(1500);
    cbs_model = longint'(cfg_tsel[10*32+:20]) * 625000;
    start_cycle = mac_edges;
    set_cfg(1'b1, 1'b0, 8'h00);
    cbs_on = 1;
    while (count_of(finished, generation) < 250) @(posedge mac_clk);
    cbs_on = 0;
    class5 = 0;
    foreach (launch_cycle[id]) if (frames[id].cls == 5 && launch_cycle[id] >= start_cycle) class5++;
    share = real'(cbs_charged) / real'(cbs_cycles);
    expect_share = 1500000.0 / (1500000.0 + 8500000.0);
    margin = (12000.0 + 12000.0) * 625000.0 / (4.0 * 10000000.0 * real'(cbs_cycles));
    $display("cbs_second: %0d class 5 frames, charged %0.2f%% of %0d cycles, idle slope share %0.2f%% +- %0.2f%%",
             class5, 100.0 * share, cbs_cycles, 100.0 * expect_share, 100.0 * margin);
    $display("cbs_second: credit compared on %0d cycles, %0d errors, %0d launches with negative credit",
             cbs_compared, cbs_errors, cbs_launch_neg);
    errors += cbs_errors + cbs_launch_neg;
    if (share < expect_share - margin || share > expect_share + margin) begin
      errors++;
      $error("class 5 charged share %0.4f, idle slope gives %0.4f +- %0.4f", share, expect_share, margin);
    end
    if (class5 < 20 || cbs_compared < 1000) begin
      errors++;
      $error("too few class 5 frames (%0d) or cycles (%0d) compared", class5, cbs_compared);
    end
    wait_drained(800);
  endtask
