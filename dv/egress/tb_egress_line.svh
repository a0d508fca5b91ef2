  // tests on one line shared by both channels, paced as the MAC paces it

  // flushes of the preemptable channel behind a frame still on the wire
  int busy_flushes = 0;

  always @(posedge mac_clk) begin
    if (!port_rst_mac && flush[1] && tvalid[1] && !(tready[1] && tlast[1])) busy_flushes++;
  end

  // first-beat error of each waiting frame against its opening, in ns
  task automatic check_openings(input string name, input int ids[$], input longint opens[$],
                                input int limit_ns, output int worst);
    worst = 0;
    foreach (ids[w]) begin
      longint stamp;
      longint error;
      if (!first_r.exists(ids[w])) begin
        errors++;
        $error("%s: window %0d, frame %0d never started", name, w, ids[w]);
        continue;
      end
      stamp = first_r[ids[w]];
      error = (stamp > opens[w]) ? stamp - opens[w] : opens[w] - stamp;
      if (error > limit_ns) begin
        errors++;
        $error("%s: window %0d, first beat at %0d ns, gate opens at %0d ns", name, w, stamp, opens[w]);
      end
      if (int'(error) > worst) worst = int'(error);
    end
  endtask

  // a length whose last beat holds 1 to 4 bytes half of the time, the lengths whose duration was
  // one cycle short of the pacing before
  function automatic int paced_length(input int max_len);
    int len;
    len = 64 + $urandom % (max_len - 63);
    if ($urandom % 2) len = (len & ~7) + 1 + $urandom % 4;
    return (len > max_len) ? max_len - 7 : len;
  endfunction

  // class 7 alone in a window, the other classes back to back up to the close under the guard band,
  // on a paced line: each class 7 frame starts within 6 ns of its opening, and after every express
  // frame the next first beat is possible within the frame's duration
  task automatic run_pacing();
    longint t0;
    longint opens[$];
    int ids[$];
    int worst;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    for (int w = 0; w < 40; w++) begin
      longint o;
      o = t0 + w * 3000 + ($urandom % 640);
      opens.push_back(o);
      plan(o, 8'h80, `ALK_GOP_SET);
      plan(o + 300, 8'h7f, `ALK_GOP_SET);
    end
    fork
      begin
        for (int i = 0; i < 700; i++) begin
          build_frame($urandom % 3, paced_length(600), ($urandom % 5 == 0) ? 1 : 0);
          while (inject_q.size() + class_q[0].size() + class_q[1].size() + class_q[2].size() > 3)
            @(posedge mac_clk);
        end
      end
      begin
        for (int w = 0; w < 40; w++) begin
          wait_replica(opens[w] - 900);
          build_frame(7, 64 + $urandom % 100, 1);
          ids.push_back(next_id - 1);
        end
      end
    join
    wait_drained(400);
    check_openings("pacing", ids, opens, 6, worst);
    $display("pacing: %0d windows, worst start error %0d ns (limit 6.4 ns), %0d frame ends checked against their duration, %0d late",
             ids.size(), worst, line_free_checked, line_free_errors);

    // The longest gap after a frame comes when the frame before it left 4 bytes owed. Two class 3
    // frames of 64 B start back to back at their opening, and a class 2 frame of 65 to 68 B,
    // fetched ahead for its own opening, follows them at once. Its close is placed where the
    // frame would just fit the duration ceil((L + 20) / 8) + 1 used before, one cycle short of
    // ceil(L / 8) + 4, and class 7 opens there.
    begin
      int reached;
      longint n0;
      longint d3;
      longint close_t;
      int last_id;
      int len3;
      reached = 0;
      ids.delete();
      opens.delete();
      plan(r_at(mac_edges) + 2100, 8'h00, `ALK_GOP_SET);
      wait_mac(400);
      for (int trial = 0; trial < 12; trial++) begin
        longint o;
        o = r_at(mac_edges) + 2500 + ($urandom % 640);
        n0 = apply_cycle(o, mac_edges);
        len3 = 65 + $urandom % 4;
        d3 = n0 + 8 + 8 + 3;
        close_t = r_at(d3) + (32 * ((len3 + 27) / 8 + 1) + `ALK_TS_GUARD_FIFTHS) / 5 + 1;
        plan(o, 8'h08, `ALK_GOP_SET);
        plan(r_at(n0 + 10), 8'h0c, `ALK_GOP_SET);
        plan(close_t, 8'h80, `ALK_GOP_SET);
        plan(close_t + 400, 8'h0c, `ALK_GOP_SET);
        plan(close_t + 1400, 8'h00, `ALK_GOP_SET);
        build_frame(3, 64, 0);
        build_frame(3, 64, 0);
        build_frame(2, len3, 1);
        last_id = next_id - 1;
        // class 7 comes once the class 2 frame is fetched, so that it queues behind it
        while (mac_edges < n0 + 4) @(posedge mac_clk);
        build_frame(7, 64 + $urandom % 100, 1);
        ids.push_back(next_id - 1);
        opens.push_back(close_t);
        wait_replica(close_t + 600);
        wait_replica(close_t + 1400);
        if (!launch_cycle.exists(last_id - 1) || launch_cycle[last_id-1] != d3 - 10) begin
          errors++;
          $error("trial %0d: the second class 3 frame was not decided back to back", trial);
        end else if (launch_cycle.exists(last_id) && launch_cycle[last_id] == d3) begin
          reached++;
        end
      end
      plan(r_at(mac_edges) + 2100, 8'hff, `ALK_GOP_SET);
      wait_drained(100);
      check_openings("pacing", ids, opens, 6, worst);
      $display("pacing: %0d of 12 frames of 65 to 68 B decided one cycle short of their duration before a close, worst class 7 start error %0d ns",
               reached, worst);
      if (reached != 0) begin
        errors++;
        $error("%0d frames started that do not fit by ceil(L / 8) + 4 cycles", reached);
      end
    end
    if (line_free_checked < 300) begin
      errors++;
      $error("only %0d frame ends were checked", line_free_checked);
    end
  endtask

  // A best-effort frame that arrives when it only just fits before its close: fetched then, its
  // first beats would come too late to start, it would be returned, and the beats still streaming
  // in would hold back the class 7 frame fetched behind it. Each round places a 900 to 1100 B
  // frame a little further ahead of the last instant at which it fits.
  task automatic run_fetch_lead();
    longint t0;
    longint opens[$];
    int ids[$];
    int worst;
    int flushes_before;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    flushes_before = flushes_seen;
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    for (int w = 0; w < 40; w++) begin
      opens.push_back(t0 + w * 4000 + ($urandom % 640));
      plan(opens[w], 8'h80, `ALK_GOP_SET);
      plan(opens[w] + 300, 8'h7f, `ALK_GOP_SET);
    end
    for (int w = 0; w < 40; w++) begin
      int len;
      longint last_fit;
      len = 900 + $urandom % 201;
      last_fit = opens[w] - (32 * frame_duration(len) + `ALK_TS_GUARD_FIFTHS) / 5;
      wait_replica(opens[w] - 1000);
      build_frame(7, 64 + $urandom % 100, w % 2);
      ids.push_back(next_id - 1);
      wait_replica(last_fit - 3 * w);
      build_frame($urandom % 3, len, 0);
    end
    wait_drained(400);
    check_openings("fetch_lead", ids, opens, 6, worst);
    $display("fetch_lead: %0d windows, worst start error %0d ns (limit 6.4 ns), %0d flushes", ids.size(),
             worst, flushes_seen - flushes_before);
    if (flushes_seen != flushes_before) begin
      errors++;
      $error("%0d frames were fetched too late to start and returned", flushes_seen - flushes_before);
    end
  endtask

  // Preemption on, classes 0 and 1 preemptable, class 1 open for the first 1000 ns of each 4000 ns
  // cycle and class 0 for the next 1000 ns. A class 1 frame starts at the opening, a second one
  // is fetched behind it, and a 1518 B express frame preempts the first one, so the second one can
  // no longer end before its close. It must be returned at once, while the first one is still
  // held, so that the class 0 frame queued for the next window starts in it.
  task automatic run_flush_busy();
    longint t0;
    longint opens[$];
    int ids[$];
    int late;
    check_channel = 1;
    line_model = 1;
    queue_fetches = 1;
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
          build_frame(1, 300 + $urandom % 61, k % 3 == 0);
          wait_mac(4);
          build_frame(1, 64 + $urandom % 37, 0);
        end
        begin
          wait_replica(c + 170 + 3 * k);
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
    foreach (ids[k]) begin
      longint limit;
      limit = opens[k] + 1000 - (32 * frame_duration(256) + `ALK_TS_GUARD_FIFTHS) / 5;
      if (!launch_r.exists(ids[k]) || launch_r[ids[k]] < opens[k] - `ALK_TS_GATE_LEAD_NS
          || launch_r[ids[k]] > limit) begin
        late++;
        errors++;
        $error("round %0d: class 0 frame %0d not decided in its window %0d to %0d ns", k, ids[k],
               opens[k], limit);
      end
    end
    $display("flush_busy: %0d flushes, %0d of them behind a frame on the wire, %0d preemptions, %0d class 0 frames outside their window",
             flushes_seen, busy_flushes, line_cuts, late);
    if (line_cuts < 8) begin
      errors++;
      $error("%0d preemptions, the case was not reached", line_cuts);
    end
    if (busy_flushes < 8) begin
      errors++;
      $error("only %0d frames were flushed while the frame ahead of them was on the wire", busy_flushes);
    end
  endtask

  // The same case with a long second frame (300 to 400 bytes), so that most of its beats are still
  // coming from obuf when it is returned. They must not hold back the class 0 frame once the
  // preempted frame ends, which is late in the class 0 window.
  task automatic run_flush_long();
    longint t0;
    longint opens[$];
    int ids[$];
    int late;
    check_channel = 1;
    line_model = 1;
    queue_fetches = 1;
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
          build_frame(1, 280 + $urandom % 41, k % 3 == 0);
          wait_mac(4);
          build_frame(1, 300 + $urandom % 101, 0);
        end
        begin
          wait_replica(c + 30 + 2 * k);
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
    foreach (ids[k]) begin
      longint limit;
      limit = opens[k] + 1000 - (32 * frame_duration(256) + `ALK_TS_GUARD_FIFTHS) / 5;
      if (!launch_r.exists(ids[k]) || launch_r[ids[k]] < opens[k] - `ALK_TS_GATE_LEAD_NS
          || launch_r[ids[k]] > limit) begin
        late++;
        errors++;
        $error("round %0d: class 0 frame %0d not decided in its window %0d to %0d ns", k, ids[k],
               opens[k], limit);
      end
    end
    $display("flush_long: %0d flushes, %0d of them behind a frame on the wire, %0d preemptions, %0d class 0 frames outside their window",
             flushes_seen, busy_flushes, line_cuts, late);
    if (line_cuts < 8) begin
      errors++;
      $error("%0d preemptions, the case was not reached", line_cuts);
    end
    if (busy_flushes < 8) begin
      errors++;
      $error("only %0d frames were flushed while the frame ahead of them was on the wire", busy_flushes);
    end
  endtask

  // Preemption on, class 0 preemptable. Class 0 frames of 1518 bytes keep the line busy when a
  // Set-And-Hold-MAC event holds the MAC for 8 us, in which class 7 express frames run now and then,
  // so the class 0 frame on the line is cut and stays preempted. Every change of pfc_req in the hold
  // must give its control frame within the worst delay of the interface, which the line model
  // checks, so the control frames go between the fragments of the held frame.
  task automatic run_control_held();
    longint t0;
    int changes;
    check_channel = 1;
    line_model = 1;
    start_port(1'b1, 8'b0000_0001);
    wait_drained(20);
    t0 = r_at(mac_edges) + 4000;
    for (int w = 0; w < 6; w++) begin
      plan(t0 + w * 12000, 8'hff, `ALK_GOP_HOLD);
      plan(t0 + w * 12000 + 8000, 8'hff, `ALK_GOP_RELEASE);
    end
    changes = 0;
    for (int w = 0; w < 6; w++) begin
      longint h;
      h = t0 + w * 12000;
      fork
        begin
          wait_replica(h - 1500 + $urandom % 200);
          build_frame(0, 1518, 0);
          build_frame(0, 1518, 0);
        end
        begin
          for (int i = 0; i < 6; i++) begin
            wait_replica(h + 500 + i * 1200 + $urandom % 300);
            build_frame(7, 64 + $urandom % 400, i % 2);
          end
        end
        begin
          for (int i = 0; i < 5; i++) begin
            wait_replica(h + 700 + i * 1400 + $urandom % 400);
            @(posedge mac_clk);
            #0.02;
            pause_req = pause_req ^ NC'(1 << ($urandom % NC));
            changes++;
          end
        end
      join
    end
    wait_replica(t0 + 6 * 12000 + 2000);
    wait_drained(100);
    $display("control_held: %0d request changes, %0d control frames, %0d of them between the fragments of a held frame, worst delay %0d cycles, %0d late (limit %0d cycles plus %0d for each control frame ahead)",
             changes, line_controls_sent, line_controls_between, line_control_worst,
             line_control_late, frame_duration(2000), frame_duration(64));
    if (line_controls_sent != changes) begin
      errors++;
      $error("%0d control frames for %0d changes", line_controls_sent, changes);
    end
    if (line_controls_between < 20) begin
      errors++;
      $error("only %0d control frames went between fragments, the case was not reached",
             line_controls_between);
    end
  endtask

  function automatic bit near_opening(input longint opens[$], input longint t, input longint lead);
    foreach (opens[w]) if (t > opens[w] - lead && t < opens[w] + 50) return 1;
    return 0;
  endfunction

  // Pause requests change while best-effort frames run up to the class 7 openings. In the first
  // part every change comes in the middle of an express frame, ahead of the next decision and at
  // least 1 us before an opening. In the second part the changes come at any time, at most one in
  // any microsecond. No class 7 frame may start late and no fetched frame may be flushed.
  task automatic run_control();
    longint t0;
    longint opens[$];
    int ids[$];
    int worst_first;
    int worst_any;
    int part_ids[2][$];
    longint part_opens[2][$];
    int changes;
    bit stop_changes;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    t0 = r_at(mac_edges) + 3000;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    for (int w = 0; w < 60; w++) begin
      opens.push_back(t0 + w * 3000 + ($urandom % 640));
      plan(opens[w], 8'h80, `ALK_GOP_SET);
      plan(opens[w] + 300, 8'h7f, `ALK_GOP_SET);
    end
    changes = 0;
    stop_changes = 0;
    fork
      begin
        for (int i = 0; i < 1000; i++) begin
          build_frame($urandom % 3, paced_length(800), ($urandom % 5 == 0) ? 1 : 0);
          while (inject_q.size() + class_q[0].size() + class_q[1].size() + class_q[2].size() > 3)
            @(posedge mac_clk);
          if (stop_changes) break;
        end
      end
      begin
        for (int w = 0; w < 60; w++) begin
          wait_replica(opens[w] - 900);
          build_frame(7, 64 + $urandom % 100, 1);
          ids.push_back(next_id - 1);
          part_ids[w >= 30].push_back(next_id - 1);
          part_opens[w >= 30].push_back(opens[w]);
        end
        stop_changes = 1;
      end
      begin
        while (!stop_changes) begin
          if (r_at(mac_edges) < opens[29] + 500) begin
            // inside an express frame with at least six beats to go, and not in the microsecond
            // before an opening, when the last frame before it may already be decided
            wait_mac(20 + $urandom % 80);
            while (!(g_mac[0].in_frame && frames[g_mac[0].cur_id].len - g_mac[0].cur_pos > 48)
                   || near_opening(opens, r_at(mac_edges), 1000))
              @(posedge mac_clk);
          end else begin
            // at any time, at most one change in any microsecond
            wait_replica(r_at(mac_edges) + 1000 + $urandom % 400);
          end
          #0.02;
          pause_req = pause_req ^ NC'(1 << ($urandom % NC));
          changes++;
        end
      end
    join
    wait_drained(400);
    check_openings("control", part_ids[0], part_opens[0], 6, worst_first);
    check_openings("control", part_ids[1], part_opens[1], 6, worst_any);
    $display("control: %0d request changes, %0d control frames; worst class 7 start error %0d ns with changes inside frames, %0d ns with changes at any time (limit 6.4 ns)",
             changes, line_controls_sent, worst_first, worst_any);
    if (flushes_seen != 0) begin
      errors++;
      $error("%0d flushes, none expected", flushes_seen);
    end
    if (line_controls_sent < 100) begin
      errors++;
      $error("only %0d control frames were sent", line_controls_sent);
    end
  endtask
