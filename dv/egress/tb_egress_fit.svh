  // A 1518 B frame on the line and a 624 B frame (D = 82) waiting behind it, with the close placed
  // so that the waiting frame fits by less than a ns in the cycle its backlog reaches the fetch
  // limit, swept over 30 closes. Nothing holds the line longer than predicted, so no fetched frame
  // may fail a later check and be returned.
  task automatic run_fetch_margin();
    int flushes_before;
    int sent_before = 0;
    check_channel = 1;
    line_model = 1;
    start_port(1'b0, 8'h00);
    wait_drained(20);
    flushes_before = flushes_seen;
    for (int w = 0; w < 30; w++) begin
      int long_id;
      int short_id;
      longint fetch_r;
      longint close_at;
      build_frame(0, 1518, w % 2);
      long_id = next_id - 1;
      wait_launched(long_id);
      build_frame(1, 624, 0);
      short_id = next_id - 1;

      // the backlog is 32 cycles from the cycle after launch plus D - 32, where the fit needs
      // 5 (C - R) > 32 (32 + 82) + 55, which 741 ns meets by 0.4 ns
      fetch_r = r_at(launch_cycle[long_id] + 1 + frame_duration(1518) - 32);
      close_at = fetch_r + 741 + (w % 15) - 7;
      plan(close_at, 8'h80, `ALK_GOP_SET);
      plan(close_at + 300, 8'h7f, `ALK_GOP_SET);
      wait_launched(short_id);
      if (launch_r[short_id] < close_at) sent_before++;
      wait_drained(20);
    end
    $display("fetch_margin: 30 closes, %0d frames sent ahead of their close, %0d flushes", sent_before,
             flushes_seen - flushes_before);
    if (sent_before == 0) begin
      errors++;
      $error("no waiting frame was sent ahead of its close, the closes missed the fetch limit");
    end
    if (flushes_seen != flushes_before) begin
      errors++;
      $error("%0d fetched frames were returned with nothing holding the line", flushes_seen - flushes_before);
    end
  endtask

  // Entries of 128 ns alternate class 7 alone and classes 0 to 6, a 64-byte class 7 frame waits for
  // every class 7 opening and best-effort frames of 64 to 80 bytes always wait. A best-effort window
  // holds one such frame but not two, so a second one fetched ahead for it would be returned in
  // front of the class 7 frame fetched for the next opening. Every class 7 frame must start within
  // 6.4 ns of its opening, and nothing holds the line longer than predicted, so no fetched frame may
  // be returned.
  task automatic run_fetch_window(input bit preempt);
    localparam int Entries = 16;
    localparam int Cycles = 100;
    longint t0;
    longint t_end;
    longint opens[$];
    longint starts[$];
    int flushes_before;
    int late;
    int missed;
    int worst;
    bit feeding;
    check_channel = 1;
    line_model = 1;
    queue_fetches = 1;
    start_port(preempt, preempt ? 8'h7f : 8'h00);
    wait_drained(20);
    flushes_before = flushes_seen;

    // the list with its base in the past, one event per entry
    t0 = r_at(mac_edges) + 3000;
    t_end = t0 + Cycles * Entries * 128;
    plan(t0 - 2000, 8'h7f, `ALK_GOP_SET);
    for (int e = 0; e < Cycles * Entries; e++) begin
      plan(t0 + e * 128, (e % 2 == 0) ? 8'h80 : 8'h7f, `ALK_GOP_SET);
      if (e % 2 == 0 && e >= Entries) opens.push_back(t0 + e * 128);
    end
    plan(t_end, 8'hff, `ALK_GOP_SET);

    feeding = 1;
    fork
      begin
        wait_replica(t_end - 256);
        feeding = 0;
      end
      while (feeding) begin
        int be_waiting;
        if (class_q[7].size() < 3) build_frame(7, 64, ($urandom % 8 == 0) ? 1 : 0);
        be_waiting = 0;
        for (int c = 0; c < 7; c++) be_waiting += class_q[c].size();
        if (be_waiting < 6) build_frame($urandom % 7, 64 + $urandom % 17, ($urandom % 8 == 0) ? 1 : 0);
        @(posedge mac_clk);
      end
    join
    wait_drained(200);

    // the class 7 start nearest each opening from the second list cycle on
    foreach (frames[id]) begin
      if (frames[id].cls == 7 && first_r.exists(id)) starts.push_back(first_r[id]);
    end
    starts.sort();
    late = 0;
    missed = 0;
    worst = 0;
    foreach (opens[w]) begin
      longint best;
      best = -1;
      foreach (starts[i]) begin
        longint error;
        error = (starts[i] > opens[w]) ? starts[i] - opens[w] : opens[w] - starts[i];
        if (best < 0 || error < best) best = error;
      end
      if (best < 0 || best > 64) begin
        missed++;
        errors++;
        $error("fetch_window: no class 7 frame started in the window opening at %0d ns", opens[w]);
      end else if (best > 6) begin
        late++;
        errors++;
        $error("fetch_window: class 7 opening at %0d ns, nearest first beat %0d ns away", opens[w], best);
      end
      if (best >= 0 && best <= 64 && int'(best) > worst) worst = int'(best);
    end
    $display("fetch_window (%s): %0d class 7 openings, %0d late, %0d without a start, worst start error %0d ns (limit 6.4 ns), %0d flushes",
             preempt ? "preemption" : "express only", opens.size(), late, missed, worst,
             flushes_seen - flushes_before);
    if (flushes_seen != flushes_before) begin
      errors++;
      $error("%0d fetched frames were returned with nothing holding the line", flushes_seen - flushes_before);
    end
  endtask
