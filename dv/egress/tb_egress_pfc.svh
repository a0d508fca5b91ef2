  // pause request pacing at the MAC
  localparam int PFC_HOLD = 24;
  localparam int FORCED_AGE = 150;
  // forced release age, 14 cycles for decided frames to reach their first beat, the pfc_req
  // register, and a 2,000-byte frame on the line
  localparam int CONTROL_WORST = FORCED_AGE + 14 + 1 + 254;

  longint pfc_origin = -1;
  longint pfc_origin_q[$];
  longint pfc_last_change = -1000;
  logic [NC-1:0] pfc_prev = '1;
  bit pfc_held_prev = 0;
  bit pfc_held_before = 0;
  bit pfc_stuck_seen = 0;
  bit pfc_in_frame[2] = '{0, 0};
  // launches and first beats per channel, counted to this cycle and to the ones before
  int pfc_launched[2] = '{0, 0};
  int pfc_launched_prev[2] = '{0, 0};
  int pfc_accepted[2] = '{0, 0};
  int pfc_accepted_prev[2] = '{0, 0};
  int pfc_accepted_prev2[2] = '{0, 0};
  int pfc_hold_errors = 0;
  int pfc_order_errors = 0;
  int pfc_late = 0;
  int pfc_forced_model = 0;
  int pfc_changes_seen = 0;
  longint pfc_worst = 0;
  int pfc_reset_errors = 0;
  int pfc_express_flushes = 0;

  always @(posedge mac_clk) begin
    if (!port_rst_mac && flush[0]) pfc_express_flushes++;
  end

  function automatic void pfc_model_reset();
    pfc_origin = -1;
    pfc_origin_q.delete();
    pfc_last_change = -1000;
    pfc_prev = pfc_req;
    pfc_in_frame = '{0, 0};
    pfc_launched = '{0, 0};
    pfc_launched_prev = '{0, 0};
    pfc_accepted = '{0, 0};
    pfc_accepted_prev = '{0, 0};
    pfc_accepted_prev2 = '{0, 0};
    if (port_rst_mac && pfc_req !== '1) begin
      pfc_reset_errors++;
      errors++;
      $error("pfc_req %b while the port is held in reset", pfc_req);
    end
  endfunction

  // the cycle that ends here, before the line model looks at pfc_req
  function automatic void pfc_model_cycle(input bit moved_e, input bit moved_p);
    bit moved[2];
    moved[0] = moved_e;
    moved[1] = moved_p;
    pfc_accepted_prev2 = pfc_accepted_prev;
    pfc_accepted_prev = pfc_accepted;
    pfc_launched_prev = pfc_launched;
    for (int ch = 0; ch < 2; ch++) begin
      if (launch[ch]) pfc_launched[ch]++;
      if (moved[ch]) begin
        if (!pfc_in_frame[ch]) pfc_accepted[ch]++;
        pfc_in_frame[ch] = !tlast[ch];
      end
    end
    pfc_held_before = pfc_held_prev;
    pfc_held_prev = tx_hold && mac_cfg[`ALK_MACCFG_PREEMPT_EN];
    if (pfc_req == pfc_prev) begin
      if (pause_req == pfc_req) pfc_origin = -1;
      else if (pfc_origin < 0) pfc_origin = line_cycle;
    end
    if (pfc_origin >= 0 && line_cycle - pfc_origin > CONTROL_WORST && !pfc_stuck_seen) begin
      pfc_stuck_seen = 1;
      errors++;
      $error("request pending for %0d cycles, limit %0d", line_cycle - pfc_origin, CONTROL_WORST);
    end
  endfunction

  // pfc_req differs from the cycle before: the release was in the cycle before this one, when
  // every frame launched by then had to have its first beat taken before it
  function automatic void pfc_model_change();
    longint released;
    bit forced;
    int waiting[2];
    for (int ch = 0; ch < 2; ch++) waiting[ch] = pfc_launched_prev[ch] - pfc_accepted_prev2[ch];
    released = line_cycle - 1;
    forced = (pfc_origin >= 0) && (released - pfc_origin >= FORCED_AGE - 1);
    pfc_changes_seen++;
    if (line_cycle - pfc_last_change < PFC_HOLD) begin
      pfc_hold_errors++;
      errors++;
      $error("pfc_req changed %0d cycles after its last change", line_cycle - pfc_last_change);
    end
    if (waiting[0] != 0 || (waiting[1] != 0 && !pfc_held_before && !forced)) begin
      pfc_order_errors++;
      errors++;
      $error("pfc_req changed with %0d express and %0d preemptable frames decided and not started",
             waiting[0], waiting[1]);
    end
    if (pfc_origin < 0) begin
      errors++;
      $error("pfc_req changed with no request pending");
    end
    if (forced) pfc_forced_model++;
    pfc_origin_q.push_back(pfc_origin);
    pfc_last_change = line_cycle;
    pfc_origin = (pause_req != pfc_req) ? line_cycle : -1;
    pfc_prev = pfc_req;
  endfunction

  // a control frame starts in the next cycle
  function automatic void pfc_model_start();
    longint origin;
    longint waited;
    if (pfc_origin_q.size() == 0) return;
    origin = pfc_origin_q.pop_front();
    if (origin < 0) return;
    waited = line_cycle + 1 - origin;
    if (waited > pfc_worst) pfc_worst = waited;
    if (waited > CONTROL_WORST) begin
      pfc_late++;
      errors++;
      $error("control frame starts %0d cycles after its request, limit %0d", waited, CONTROL_WORST);
    end
  endfunction

  // forced releases reported in the status word, each step of its count taken once
  int forced_reported_total = 0;
  logic [2:0] forced_field_seen = '0;

  always @(posedge clk_core) begin
    if (port_rst_core || !tsel_status[`ALK_TS_ST_READY]) begin
      forced_field_seen = tsel_status[`ALK_TS_ST_FORCED];
    end else begin
      forced_reported_total += int'(3'(tsel_status[`ALK_TS_ST_FORCED] - forced_field_seen));
      forced_field_seen = tsel_status[`ALK_TS_ST_FORCED];
    end
  end

  function automatic int forced_reported();
    return forced_reported_total;
  endfunction

  task automatic pfc_report(input string name, input int changes, input int forced_base);
    int forced_dut;
    wait_mac(40);
    forced_dut = forced_reported() - forced_base;
    $display("%s: %0d request changes, %0d pfc_req changes, %0d control frames, worst delay %0d cycles (limit %0d), %0d forced releases by the rule, %0d reported, %0d hold and %0d order errors",
             name, changes, pfc_changes_seen, line_controls_sent, pfc_worst, CONTROL_WORST,
             pfc_forced_model, forced_dut, pfc_hold_errors, pfc_order_errors);
    if (forced_dut != pfc_forced_model) begin
      errors++;
      $error("%0d forced releases reported, %0d by the rule", forced_dut, pfc_forced_model);
    end
    if (pause_req !== pfc_req) begin
      errors++;
      $error("request %b still pending at the end, pfc_req %b", pause_req, pfc_req);
    end
  endtask

  task automatic wait_cycle(input longint n);
    do begin
      @(posedge mac_clk);
      #0.02;
    end while (mac_edges < n);
  endtask

  task automatic flip_request();
    pause_req = pause_req ^ NC'(1 << ($urandom % NC));
  endtask

  // A change of the request in every cycle from 60 before to 6 after a class 7 opening, with a
  // 1,518-byte frame ending near the opening and the class 7 frame fetched ahead. In guard band mode
  // the long frame is of class 1, which closes at the opening. In preemption mode class 1 is
  // preemptable and may overrun into a Set-And-Hold at the opening.
  task automatic run_control_sweep(input bit preempt);
    longint t0;
    longint opens[$];
    int ids[$];
    int worst;
    int changes;
    int forced_base;
    int long_ids[$];
    int near;
    check_channel = 1;
    line_model = 1;
    if (preempt) begin
      cfg_tsel[0] = 1'b1;
      cfg_tsel[32+:16] = 16'd120;
      cfg_tsel[48+:16] = 16'd0;
    end
    start_port(preempt, preempt ? 8'b0000_0010 : 8'h00);
    wait_drained(20);
    forced_base = forced_reported();
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    for (int k = -60; k <= 6; k++) begin
      longint o;
      o = t0 + longint'(k + 60) * 4000 + longint'($urandom % 640);
      opens.push_back(o);
      plan(o, 8'h80, preempt ? `ALK_GOP_HOLD : `ALK_GOP_SET);
      plan(o + 300, 8'h7f, preempt ? `ALK_GOP_RELEASE : `ALK_GOP_SET);
    end
    changes = 0;
    for (int k = -60; k <= 6; k++) begin
      longint o;
      o = opens[k+60];
      fork
        begin
          // decided to end within about 250 ns of the opening, or across it in preemption mode
          longint lead;
          lead = longint'(frame_duration(1518)) * 64 / 10 + 150 + $urandom % 150;
          if (preempt) lead = lead - 250 + $urandom % 300;
          wait_replica(o - lead);
          build_frame(1, 1518, 0);
          long_ids.push_back(next_id - 1);
        end
        begin
          wait_replica(o - 900);
          build_frame(7, 64 + $urandom % 100, 1);
          ids.push_back(next_id - 1);
        end
        begin
          longint c;
          wait_replica(o - 1000);
          c = apply_cycle(o, mac_edges);
          wait_cycle(c + k);
          flip_request();
          changes++;
          if ($test$plusargs("pfc_log")) $display("offset %0d: change in cycle %0d, opening cycle %0d", k, mac_edges, c);
        end
      join
    end
    wait_replica(opens[$] + 1000);
    wait_drained(200);
    check_openings("control_sweep", ids, opens, 6, worst);

    // the long frame holds the line within 300 ns of the opening, or across it
    near = 0;
    foreach (long_ids[w]) begin
      if (launch_r.exists(long_ids[w])) begin
        longint ends;
        ends = launch_r[long_ids[w]] + longint'(frame_duration(1518)) * 64 / 10;
        if (ends > opens[w] - 300 && launch_r[long_ids[w]] < opens[w]) near++;
      end
    end
    $display("control_sweep: %s mode, %0d of %0d long frames on the line within 300 ns of the opening, worst class 7 start error %0d ns (limit 6.4 ns), %0d flushes",
             preempt ? "preemption" : "guard band", near, long_ids.size(), worst, flushes_seen);
    if (near < long_ids.size() / 2) begin
      errors++;
      $error("only %0d long frames near their opening, the case was not reached", near);
    end
    if (flushes_seen != 0) begin
      errors++;
      $error("%0d flushes, none expected", flushes_seen);
    end
    if (line_controls_sent != changes) begin
      errors++;
      $error("%0d control frames for %0d changes", line_controls_sent, changes);
    end
    pfc_report("control_sweep", changes, forced_base);
  endtask

  // Preemption on, class 0 preemptable and closed at the opening by Set-And-Hold, class 7 express
  // and fetched ahead. A 1,518-byte class 0 frame is offered so that it is decided a chosen number
  // of cycles before the rise of tx_hold, steered by the offsets seen in the windows before, and the
  // request changes in the cycle after that decision. Every offset from 3 cycles before the
  // rise must be reached; none may come once the MAC is held, as a preemptable frame waits then.
  task automatic run_control_hold_edge();
    int advances[3] = '{100, 120, 300};
    int worst_all = 0;
    int forced_base;
    int changes = 0;
    int held_offers = 0;
    check_channel = 1;
    line_model = 1;
    line_hold_first = 1;
    cfg_tsel[0] = 1'b1;
    cfg_tsel[32+:16] = 16'd100;
    cfg_tsel[48+:16] = 16'd0;
    start_port(1'b1, 8'b0000_0001);
    wait_drained(20);
    forced_base = forced_reported();
    foreach (advances[a]) begin
      longint opens[$];
      int ids[$];
      int worst;
      int decided[int];
      longint shift;
      int hits;
      cfg_tsel[32+:16] = 16'(advances[a]);
      wait_mac(50);
      plan(r_at(mac_edges) + 2500, 8'h7f, `ALK_GOP_SET);
      wait_mac(50);
      shift = 0;
      hits = 0;
      for (int w = 0; w < 150 && !(hits == 3 && w >= 21); w++) begin
        longint o;
        int id;
        int target;
        target = -3 + w % 7;
        o = r_at(mac_edges) + 3000 + ($urandom % 640);
        opens.push_back(o);
        plan(o, 8'h80, `ALK_GOP_HOLD);
        plan(o + 400, 8'h7f, `ALK_GOP_RELEASE);
        id = 0;
        fork
          begin
            wait_replica(o - 900);
            build_frame(7, 64 + $urandom % 100, 1);
            ids.push_back(next_id - 1);
          end
          begin
            wait_replica(o - advances[a] - 9 - 160 + shift + target * 64 / 10);
            build_frame(0, 1518, 0);
            id = next_id - 1;
          end
          begin
            // changes at random well ahead, then one in the cycle after the class 0 decision, so
            // that it is pending with its hold over when the decided frame is not yet counted
            wait_replica(o - advances[a] - 1300);
            repeat (60) begin
              @(posedge mac_clk);
              #0.02;
              if ($urandom % 2) begin
                flip_request();
                changes++;
              end
            end
            wait_replica(o - advances[a] - 400);
            do begin
              @(posedge mac_clk);
              #0.02;
            end while (!launch[1] && r_at(mac_edges) < o);
            if (launch[1]) begin
              flip_request();
              changes++;
            end
          end
          begin
            longint rise;
            wait_replica(o - advances[a] - 400);
            do begin
              @(posedge mac_clk);
              #0.02;
            end while (!tx_hold);
            rise = mac_edges;
            wait_replica(o + 200);
            if (launch_cycle.exists(id)) begin
              longint offset;
              offset = launch_cycle[id] - rise;
              if (offset >= -3 && offset <= -1 && !decided.exists(int'(offset))) begin
                decided[int'(offset)] = 1;
                hits++;
              end
              if (offset >= 0 && offset < 60) begin
                errors++;
                $error("preemptable frame %0d decided %0d cycles into the hold", id, offset);
              end
              // steer the next offers towards their target
              if (target < 0 && offset < 0) shift += (target - offset) * 32 / 10;
            end else begin
              held_offers++;
            end
          end
        join
      end
      wait_replica(opens[$] + 1000);
      wait_drained(200);
      check_openings("control_hold_edge", ids, opens, 6, worst);
      if (worst > worst_all) worst_all = worst;
      $display("control_hold_edge: advance %0d ns, %0d windows, class 0 frames decided 3, 2 and 1 cycles before the rise: %0d %0d %0d, worst class 7 start error %0d ns",
               advances[a], opens.size(), decided.exists(-3), decided.exists(-2), decided.exists(-1),
               worst);
      for (int d = -3; d <= -1; d++) begin
        if (!decided.exists(d)) begin
          errors++;
          $error("advance %0d ns: no class 0 frame decided %0d cycles before the rise", advances[a], -d);
        end
      end
    end

    // a class 0 frame offered after the rise waits for the hold and is flushed at its close, as
    // without a change of the request; an express frame is never flushed
    $display("control_hold_edge: %0d class 0 frames offered too late to be decided before the hold, %0d flushes, %0d of them express",
             held_offers, flushes_seen, pfc_express_flushes);
    if (pfc_express_flushes != 0) begin
      errors++;
      $error("%0d express frames flushed, none expected", pfc_express_flushes);
    end
    while (pause_req != pfc_req) @(posedge mac_clk);
    pfc_report("control_hold_edge", changes, forced_base);
  endtask

  // Entries of 128 ns open classes 4 to 7 in turn, with a 64-byte frame waiting at every opening,
  // while the request changes every 1.5 us. No release finds room, so each one is forced and
  // counted, and a frame behind it may start late. The conforming list makes every fourth entry
  // 512 ns long, so each 896 ns cycle has a gap of 435 ns after its frame, every release finds
  // room and none is forced, and every frame starts within 6.4 ns.
  task automatic run_control_packed(input bit conforming);
    longint t0;
    longint opens[$];
    int ids[$];
    int cls[$];
    longint frame_opens[$];
    int late;
    int worst;
    int changes;
    int forced_base;
    longint t;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    forced_base = forced_reported();
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h00, `ALK_GOP_SET);
    t = t0;
    for (int w = 0; w < 200; w++) begin
      int c;
      int length;
      c = 4 + w % 4;
      length = (conforming && (w % 4 == 3)) ? 512 : 128;
      opens.push_back(t);
      cls.push_back(c);
      plan(t, 8'(1 << c), `ALK_GOP_SET);
      t += length;
    end
    plan(t, 8'hff, `ALK_GOP_SET);
    changes = 0;
    fork
      begin
        // each frame is offered once the window before it of its class has closed, and only when
        // the frame before it has gone, so a late frame does not push the later ones back
        foreach (opens[w]) begin
          wait_replica(opens[w] - 370);
          if (class_q[cls[w]].size() == 0 && fetched_q[cls[w]].size() == 0) begin
            build_frame(cls[w], 64, (w % 4 == 0) ? 1 : 0);
            ids.push_back(next_id - 1);
            frame_opens.push_back(opens[w]);
          end
        end
      end
      begin
        wait_replica(t0 + 300);
        while (r_at(mac_edges) < t - 1500) begin
          wait_replica(r_at(mac_edges) + 1500);
          #0.02;
          flip_request();
          changes++;
        end
      end
    join
    wait_replica(t + 2000);
    wait_drained(200);
    late = 0;
    worst = 0;
    foreach (ids[w]) begin
      longint error;
      if (!first_r.exists(ids[w])) begin
        errors++;
        $error("window %0d: frame %0d never started", w, ids[w]);
        continue;
      end
      error = first_r[ids[w]] - frame_opens[w];
      if (error < 0) error = -error;
      if (error > 6) late++;
      if (error > worst) worst = int'(error);
    end
    $display("control_packed: %s list, %0d windows, %0d frames started late, worst %0d ns",
             conforming ? "conforming" : "alternating 128 ns", ids.size(), late, worst);
    if (conforming) begin
      if (late != 0 || pfc_forced_model != 0) begin
        errors++;
        $error("conforming list: %0d late starts and %0d forced releases, none expected", late,
               pfc_forced_model);
      end
    end else if (pfc_forced_model < changes - 1) begin
      errors++;
      $error("alternating list: %0d forced releases for %0d changes", pfc_forced_model, changes);
    end
    pfc_report("control_packed", changes, forced_base);
  endtask

  // Preemption on, the alternating 128 ns list on classes 6 and 7 with every other class open, so
  // each release is forced, while class 1 sends 2,000-byte preemptable frames and class 2 sends
  // 2,000-byte express frames. A preemptable frame waiting behind an express frame must not hold
  // the forced release, and every control frame starts within the worst delay.
  task automatic run_control_forced();
    longint t0;
    longint t;
    int changes;
    int forced_base;
    bit stop;
    check_channel = 1;
    line_model = 1;
    start_port(1'b1, 8'b0000_0010);
    wait_drained(20);
    forced_base = forced_reported();
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h3f, `ALK_GOP_SET);
    t = t0;
    for (int w = 0; w < 400; w++) begin
      plan(t, 8'h3f | 8'(1 << (6 + w % 2)), `ALK_GOP_SET);
      t += 128;
    end
    plan(t, 8'hff, `ALK_GOP_SET);
    changes = 0;
    stop = 0;
    fork
      begin
        while (!stop) begin
          build_frame(1, 2000, ($urandom % 4 == 0) ? 1 : 0);
          while (class_q[1].size() + inject_q.size() > 1 && !stop) @(posedge mac_clk);
        end
      end
      begin
        while (!stop) begin
          wait_mac(100 + $urandom % 300);
          build_frame(2, 2000, ($urandom % 4 == 0) ? 1 : 0);
          while (class_q[2].size() > 0 && !stop) @(posedge mac_clk);
        end
      end
      begin
        wait_replica(t0 + 300);
        while (r_at(mac_edges) < t - 3500) begin
          wait_replica(r_at(mac_edges) + 2500 + $urandom % 1000);
          #0.02;
          flip_request();
          changes++;
        end
        stop = 1;
      end
    join
    wait_replica(t + 2000);
    wait_drained(400);
    if (pfc_forced_model < changes / 2) begin
      errors++;
      $error("only %0d forced releases for %0d changes", pfc_forced_model, changes);
    end
    pfc_report("control_forced", changes, forced_base);
  endtask

  // A port reset with a change pending and with a change in the hold of the one before. pfc_req
  // reads all ones in reset, and after it the request is released at once, as the launcher is not
  // ready and no frame can start.
  task automatic pfc_port_reset();
    #0.02;
    mac_rst = 1'b1;
    generation++;
    @(posedge mac_clk);
    #0.02;
    mac_rst = 1'b0;
    wait (port_rst_mac);
    #0.02;
    mac_generation = generation;
    mac_cfg = '0;
    mac_time_valid = 1'b0;
    stamp_q.delete();
    @(negedge port_rst_mac);
    #0.02;
    mac_cfg[`ALK_MACCFG_DELIVERED] = 1'b1;
    mac_cfg[`ALK_MACCFG_TX_EN] = 1'b1;
  endtask

  task automatic run_control_reset();
    int checked = 0;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    for (int r = 0; r < 2; r++) begin
      int waited;
      if (r == 0) begin
        // the MAC takes no beat, so a decided frame waits for its first beat and holds the change
        line_model = 0;
        mac_stall = 2'b11;
        build_frame(7, 200, 0);
        wait (launch != 2'b00);
        wait_mac(2);
        #0.02;
        flip_request();
        wait_mac(40 + $urandom % 60);
        if (pause_req == pfc_req) begin
          errors++;
          $error("reset case %0d: the change was released before the reset", r);
        end
      end else begin
        // one change released at once while the launcher is not ready, the next within its hold
        mac_cfg[`ALK_MACCFG_TX_EN] = 1'b0;
        flip_request();
        wait (pfc_req == pause_req);
        wait_mac(3);
        #0.02;
        flip_request();
        wait_mac(5);
        if (pause_req == pfc_req) begin
          errors++;
          $error("reset case %0d: the change in the hold was released", r);
        end
      end
      pfc_port_reset();
      waited = 0;
      while (pfc_req != pause_req && waited < 10) begin
        @(posedge mac_clk);
        waited++;
      end
      $display("control_reset: case %0d, request released %0d cycles after the reset", r, waited);
      if (pfc_req != pause_req) begin
        errors++;
        $error("reset case %0d: request %b not released after the reset, pfc_req %b", r, pause_req,
               pfc_req);
      end else checked++;
      mac_stall = 2'b00;
      wait_mac(2);
      line_model = 1;
      send_now(8'hff, `ALK_GOP_SET);
      wait_mac(50);
      mac_time_valid = 1'b1;
      build_frame(3, 200, 1);
      wait_drained(100);
    end
    if (checked != 2) begin
      errors++;
      $error("only %0d reset cases checked", checked);
    end
  endtask
