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
