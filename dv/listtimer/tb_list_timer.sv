`timescale 1ns / 1ps
`include "alk_defs.vh"

module tb_list_timer;

  `include "list_timer_model.svh"

  localparam longint unsigned LEAD = `ALK_STEP_LEAD_NS;
  localparam longint unsigned LOOKAHEAD = 2000;
  localparam longint MIN_LEAD = 1600;
  localparam longint MIN_CUT_LEAD = 12000;
  localparam int LEN_W = 11;
  // every calculator client at once and the stream gates asking for all 256 gates, in core cycles
  localparam int WORST_QUEUE = (256 + 16 + 1) * 40;

  int errors = 0;
  int seed;

  logic clk = 1'b0;
  logic rst = 1'b1;
  always #0.9375 clk = ~clk;

  // schedule time in eighths of a ns, 15 per core cycle
  longint unsigned time8 = 64'd0;
  logic [63:0] sched_now = '0;
  logic [3:0] sched_epoch = '0;
  logic step_pending = 1'b0;
  logic [63:0] step_at = '0;
  logic [63:0] step_offset = '0;
  logic [3:0] step_epoch = '0;
  logic step_apply = 1'b0;
  logic apply_next = 1'b0;

  logic commit_valid = 1'b0;
  logic [63:0] commit_time = '0;
  logic [63:0] adm_base = '0;
  logic [31:0] adm_cycle = '0;
  logic [31:0] adm_ext = '0;
  logic [LEN_W-1:0] adm_len = '0;
  logic adm_enable = 1'b0;

  wire calc_req_valid;
  logic calc_req_ready = 1'b0;
  wire [63:0] calc_req_base;
  wire [31:0] calc_req_cycle;
  wire [63:0] calc_req_now;
  logic calc_resp_valid = 1'b0;
  logic calc_resp_future = 1'b0;
  logic [63:0] calc_resp_start = '0;

  wire cycle_valid;
  logic cycle_ready = 1'b0;
  wire [63:0] cycle_start;
  wire [63:0] cycle_end;
  wire [63:0] cycle_from;
  wire cycle_bank;
  wire [LEN_W-1:0] cycle_len;
  wire cycle_idle;
  wire [3:0] cycle_epoch;
  wire cut_valid;
  wire [63:0] cut_end;
  wire [3:0] cut_epoch;
  wire land_valid;
  wire [63:0] land_start;
  wire [63:0] land_end;
  wire [63:0] land_from;
  wire land_bank;
  wire [LEN_W-1:0] land_len;
  wire land_idle;
  wire [3:0] land_epoch;
  wire restart;
  wire [63:0] view_time;
  wire [3:0] view_epoch;
  wire pending;
  wire [63:0] change_time;
  wire [63:0] oper_base;
  wire [31:0] oper_cycle;
  wire [31:0] oper_ext;
  wire [LEN_W-1:0] oper_len;
  wire oper_valid;
  wire evt_change_error;
  wire bank_swap;

  alk_list_timer #(
      .LEN_W(LEN_W)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .lookahead       (LOOKAHEAD[31:0]),
      .view_time       (view_time),
      .view_epoch      (view_epoch),
      .commit_valid    (commit_valid),
      .commit_time     (commit_time),
      .adm_base        (adm_base),
      .adm_cycle       (adm_cycle),
      .adm_ext         (adm_ext),
      .adm_len         (adm_len),
      .adm_enable      (adm_enable),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .cycle_valid     (cycle_valid),
      .cycle_ready     (cycle_ready),
      .cycle_start     (cycle_start),
      .cycle_end       (cycle_end),
      .cycle_from      (cycle_from),
      .cycle_bank      (cycle_bank),
      .cycle_len       (cycle_len),
      .cycle_idle      (cycle_idle),
      .cycle_epoch     (cycle_epoch),
      .cut_valid       (cut_valid),
      .cut_end         (cut_end),
      .cut_epoch       (cut_epoch),
      .restart         (restart),
      .land_valid      (land_valid),
      .land_ready      (1'b0),
      .land_start      (land_start),
      .land_end        (land_end),
      .land_from       (land_from),
      .land_bank       (land_bank),
      .land_len        (land_len),
      .land_idle       (land_idle),
      .land_epoch      (land_epoch),
      .pending         (pending),
      .change_time     (change_time),
      .oper_base       (oper_base),
      .oper_cycle      (oper_cycle),
      .oper_ext        (oper_ext),
      .oper_len        (oper_len),
      .oper_valid      (oper_valid),
      .evt_change_error(evt_change_error),
      .bank_swap       (bank_swap)
  );

  list_timer_model model = new();

  // master time with timed steps, as alk_time drives it
  logic step_req = 1'b0;
  longint unsigned step_req_offset;
  logic set_req = 1'b0;
  longint unsigned set_offset;
  int set_epochs[$];
  longint unsigned set_times[$];

  always @(posedge clk) begin
    longint unsigned next8;
    next8 = time8 + 15;
    step_apply <= 1'b0;
    if (apply_next) begin
      next8 = next8 + (step_offset << 3);
      sched_epoch  <= step_epoch;
      step_pending <= 1'b0;
      apply_next   <= 1'b0;
    end else if (step_pending && (next8 >> 3) >= step_at) begin
      step_apply <= 1'b1;
      apply_next <= 1'b1;
    end
    if (step_req && !step_pending) begin
      step_t rec;
      step_pending <= 1'b1;
      step_at      <= sched_now + LEAD;
      step_offset  <= step_req_offset;
      step_epoch   <= sched_epoch + 4'd1;
      rec.at        = sched_now + LEAD;
      rec.offset    = step_req_offset;
      rec.old_epoch = sched_epoch;
      rec.new_epoch = sched_epoch + 4'd1;
      model.steps.push_back(rec);
    end
    // an untimed set: a new epoch at once, with no step announced
    if (set_req && !step_pending && !apply_next) begin
      next8 = next8 + (set_offset << 3);
      sched_epoch <= sched_epoch + 4'd1;
      set_epochs.push_back(sched_epoch + 4'd1);
      set_times.push_back(next8 >> 3);
    end
    time8     <= next8;
    sched_now <= next8 >> 3;
  end

  // commits as the csr sends them, recorded with the step state the unit sees
  int bad_commits = 0;
  int late_commits = 0;
  int errors_seen = 0;

  always @(posedge clk) begin
    if (!rst && commit_valid && !pending) begin
      commit_t rec;
      if (adm_cycle == 0 || (adm_enable && adm_len == 0)) begin
        bad_commits++;
      end else if (commit_time < sched_now + LOOKAHEAD + 64) begin
        late_commits++;
      end else begin
        rec.base   = adm_base;
        rec.cycle  = adm_cycle;
        rec.ext    = adm_ext;
        rec.len    = adm_len;
        rec.enable = adm_enable;
        if (step_pending && sched_epoch != step_epoch) begin
          rec.ct    = commit_time + step_offset;
          rec.epoch = step_epoch;
        end else begin
          rec.ct    = commit_time;
          rec.epoch = sched_epoch;
        end
        model.commits.push_back(rec);
      end
    end
    if (evt_change_error) errors_seen++;
  end

  task automatic commit(longint unsigned base, longint unsigned cycle, longint unsigned ext, int len, bit enable,
                        longint unsigned lead = LEAD);
    @(posedge clk);
    commit_valid <= 1'b1;
    commit_time  <= sched_now + lead;
    adm_base     <= base;
    adm_cycle    <= cycle;
    adm_ext      <= ext;
    adm_len      <= len;
    adm_enable   <= enable;
    @(posedge clk);
    commit_valid <= 1'b0;
  endtask

  task automatic step(longint unsigned offset);
    @(posedge clk);
    step_req        <= 1'b1;
    step_req_offset = offset;
    @(posedge clk);
    step_req <= 1'b0;
  endtask

  task automatic time_set(longint unsigned offset);
    @(posedge clk);
    set_req    <= 1'b1;
    set_offset = offset;
    @(posedge clk);
    set_req <= 1'b0;
  endtask

  task automatic wait_ns(longint unsigned ns);
    repeat ((ns * 8 + 14) / 15) @(posedge clk);
  endtask

  task automatic wait_idle();
    repeat (3) @(posedge clk);
    while (pending || step_pending) @(posedge clk);
  endtask

  // cycle-start calculator with a random queue delay
  logic calc_busy = 1'b0;
  int calc_delay;
  longint unsigned calc_base, calc_cycle, calc_now;
  int min_calc_delay = 2;
  int max_calc_delay = 120;

  always @(posedge clk) begin
    calc_req_ready  <= 1'b0;
    calc_resp_valid <= 1'b0;
    if (calc_req_valid && calc_req_ready) begin
      calc_busy  <= 1'b1;
      calc_base  = calc_req_base;
      calc_cycle = calc_req_cycle;
      calc_now   = calc_req_now;
      calc_delay = $urandom_range(min_calc_delay, max_calc_delay);
      if (calc_cycle == 0) begin
        $error("calculator asked with cycle 0");
        errors++;
      end
    end else if (calc_req_valid && !calc_busy && $urandom_range(0, 3) == 0) begin
      calc_req_ready <= 1'b1;
    end
    if (calc_busy) begin
      calc_delay--;
      if (calc_delay == 0) begin
        calc_busy       <= 1'b0;
        calc_resp_valid <= 1'b1;
        calc_resp_future <= calc_now < calc_base;
        calc_resp_start <= calc_now < calc_base ? calc_base :
            calc_base + ((calc_now - calc_base) / calc_cycle) * calc_cycle;
      end
    end
  end

  // walker: takes cycles, applies cuts, checks how far ahead of the schedule time each arrives
  cycle_t taken[$];
  longint min_lead = 64'h7FFF_FFFF_FFFF_FFFF;
  longint min_cut_lead = 64'h7FFF_FFFF_FFFF_FFFF;
  int cuts = 0;
  int restarts = 0;

  function automatic longint unsigned now_in(int ep);
    if (ep == sched_epoch) return sched_now;
    if (step_pending && ep == step_epoch) return sched_now + step_offset;
    return 64'd0;
  endfunction

  always @(posedge clk) begin
    cycle_ready <= $urandom_range(0, 4) != 0;
    if (!rst && cycle_valid && cycle_ready) begin
      cycle_t rec;
      longint lead;
      rec.epoch = cycle_epoch;
      rec.start = cycle_start;
      rec.from  = cycle_from;
      rec.fin   = cycle_end;
      rec.idle  = cycle_idle;
      rec.len   = cycle_len;
      rec.bank  = cycle_bank;
      if (!(cycle_epoch == sched_epoch || (step_pending && cycle_epoch == step_epoch))) begin
        $error("cycle handed out in epoch %0d, time is in epoch %0d", cycle_epoch, sched_epoch);
        errors++;
      end
      lead = longint'(cycle_from - now_in(cycle_epoch));
      if (taken.size() > 0 && lead < min_lead) min_lead = lead;
      if (lead > longint'(LOOKAHEAD)) begin
        $error("cycle from %0d handed out %0d ns ahead, beyond the lookahead", cycle_from, lead);
        errors++;
      end
      if (taken.size() > 0 && taken[$].epoch == cycle_epoch && taken[$].fin != cycle_start && !cycle_idle
          && cycle_from == cycle_start) begin
        $error("cycle at %0d does not follow the previous end %0d", cycle_start, taken[$].fin);
        errors++;
      end
      taken.push_back(rec);
    end
    if (!rst && cut_valid) begin
      longint lead;
      cuts++;
      if (taken.size() == 0 || cut_end >= taken[$].fin || cut_end <= taken[$].from) begin
        $error("cut to %0d does not shorten the cycle in progress", cut_end);
        errors++;
      end else begin
        taken[$].fin = cut_end;
      end
      lead = longint'(cut_end - now_in(taken[$].epoch));
      if (lead < min_cut_lead) min_cut_lead = lead;
      if (lead < MIN_CUT_LEAD) begin
        $error("cut to %0d arrives only %0d ns ahead", cut_end, lead);
        errors++;
      end
    end
    if (!rst && restart) restarts++;
  end

  // pending falls when the schedule time reaches the change
  swap_t falls[$];
  logic pending_last = 1'b0;
  logic [2:0] error_recent = '0;
  always @(posedge clk) begin
    pending_last <= pending;
    error_recent <= {error_recent[1:0], evt_change_error};
    if (!rst && pending_last && !pending && error_recent == 0) begin
      swap_t rec;
      rec.epoch = sched_epoch;
      rec.at    = sched_now;
      falls.push_back(rec);
    end
  end

  a_bank_swap_with_fall :
  assert property (@(posedge clk) disable iff (rst) bank_swap |=> !pending)
  else begin
    $error("bank swap while still pending");
    errors++;
  end

  // scenario
  longint unsigned t0;

  task automatic run_scenario();
    longint unsigned ct, boundary, change;

    // no old schedule, base time in the past, one entry
    commit(64'd1000, 64'd10000, 64'd3000, 1, 1'b1);
    wait_idle();
    wait_ns(25000);

    // extension: the change lands 1,500 ns after an old boundary, within the 3,000 ns extension
    ct = sched_now + 40 + LEAD;
    boundary = model_first_boundary(64'd1000, 64'd10000, ct + 1000);
    change = boundary + 1500;
    commit(change - 40 * 64'd7000, 64'd7000, 64'd1000, 4, 1'b1);
    wait_idle();
    wait_ns(30000);

    // truncation: 3,000 ns past a boundary with a 1,000 ns extension
    ct = sched_now + 40 + LEAD;
    boundary = model_first_boundary(change, 64'd7000, ct + 500);
    change = boundary + 3000;
    commit(change - 9 * 64'd5000, 64'd5000, 64'd500, 2, 1'b1);
    wait_idle();
    wait_ns(20000);

    // steps forward and backward landing inside cycles
    step(64'd1234567);
    wait_idle();
    wait_ns(15000);
    step(-64'd3456789);
    wait_idle();
    wait_ns(15000);
    step(64'd1);
    wait_idle();
    step(-64'd1);
    wait_idle();
    wait_ns(8000);

    // a change whose time the step jumps past is made at the step
    commit(sched_now + LEAD + 200000, 64'd9000, 64'd0, 3, 1'b1);
    wait_ns(3000);
    step(64'd1000000000);
    wait_idle();
    wait_ns(20000);

    // a commit while a step is pending counts in the epoch after the step
    step(-64'd2000000);
    wait_ns(5000);
    commit(64'd0, 64'd6000, 64'd6000, 5, 1'b1);
    wait_idle();
    wait_ns(20000);

    // a step back to before the base time, idle until the base
    commit(sched_now + LEAD + 30000, 64'd4000, 64'd0, 1, 1'b1);
    wait_idle();
    wait_ns(5000);
    step(-64'd60000);
    wait_idle();
    wait_ns(10000);

    // short cycles at the reservation table's minimum
    commit(64'd0, 64'd32, 64'd0, 1, 1'b1);
    wait_idle();
    wait_ns(6000);
    step(64'd777);
    wait_idle();
    wait_ns(4000);

    // refused commits: cycle 0, length 0, change time already passed
    commit(64'd0, 64'd0, 64'd0, 1, 1'b1);
    commit(64'd0, 64'd100, 64'd0, 0, 1'b1);
    commit(sched_now + 10, 64'd100, 64'd0, 1, 1'b1, 0);
    wait_ns(2000);

    // disabled, then a step while idle
    commit(64'd0, 64'd5000, 64'd0, 1, 1'b0);
    wait_idle();
    wait_ns(5000);
    step(64'd5000);
    wait_idle();
    wait_ns(5000);

    // a change from idle with the base in the future
    commit(sched_now + LEAD + 10000, 64'd12000, 64'd2000, 8, 1'b1);
    wait_idle();
    wait_ns(40000);

    // time sets forward and backward while a schedule runs
    time_set(64'd2_500_000_017);
    wait_ns(15000);
    time_set(-64'd700_000_003);
    wait_ns(15000);

    // a change shortly before a step is made at its own time, and the step keeps the new schedule
    commit(sched_now + LEAD + 1000, 64'd7000, 64'd0, 2, 1'b1);
    wait_ns(3000);
    step(64'd500000);
    wait_idle();
    wait_ns(10000);

    running_changes();

    // the calculator queue at its worst, 20.5 us, while a schedule runs
    min_calc_delay = WORST_QUEUE;
    max_calc_delay = WORST_QUEUE;
    running_changes();
    commit(sched_now - 3_000_000, 64'd9000, 64'd2500, 3, 1'b1);
    wait_idle();
    wait_ns(20000);
    step(64'd54321);
    wait_idle();
    wait_ns(10000);
    step(-64'd98765);
    wait_idle();
    wait_ns(10000);
    min_calc_delay = 2;
    max_calc_delay = 120;
  endtask

  // changes of a running schedule whose base time is in the past and whose change time falls in the
  // old cycle in progress at CurrentTime
  task automatic running_changes();
    longint unsigned base, start, change;

    // 100 us cycles: the cycle in progress at CurrentTime was handed out long before and is cut
    base = sched_now - 7_000_000;
    commit(base, 64'd100000, 64'd0, 2, 1'b1);
    wait_idle();
    wait_phase(base, 64'd100000, 64'd36000, 64'd50000);
    start = list_timer_model::last_at_or_before(base, 64'd100000, sched_now + LEAD);
    change = start + 64'd60000;
    base = change - 10 * 64'd80000;
    commit(base, 64'd80000, 64'd0, 3, 1'b1);
    wait_idle();

    // the same grid: the cycle handed out ends exactly at the change
    wait_phase(base, 64'd80000, 64'd36000, 64'd60000);
    commit(base - 5 * 64'd80000, 64'd80000, 64'd5000, 4, 1'b1);
    wait_idle();
    wait_ns(20000);

    // 10 us cycles: the change falls in a cycle that starts before CurrentTime and is not handed out yet
    base = sched_now - 5_000_000;
    commit(base, 64'd10000, 64'd0, 1, 1'b1);
    wait_idle();
    wait_phase(base, 64'd10000, 64'd1600, 64'd3000);
    start = list_timer_model::last_at_or_before(base, 64'd10000, sched_now + LEAD);
    change = start + 64'd7500;
    commit(change - 100 * 64'd6000, 64'd6000, 64'd0, 2, 1'b1);
    wait_idle();
    wait_ns(20000);
  endtask

  // wait until CurrentTime of a commit made now lies between lo and hi after a cycle start
  task automatic wait_phase(longint unsigned base, longint unsigned cycle, longint unsigned lo, longint unsigned hi);
    longint unsigned phase;
    do begin
      @(posedge clk);
      phase = (sched_now + LEAD + 2 - base) % cycle;
    end while (phase < lo || phase > hi);
  endtask

  function automatic longint unsigned model_first_boundary(longint unsigned base, longint unsigned cycle,
                                                           longint unsigned t);
    return list_timer_model::first_at_or_after(base, cycle, t);
  endfunction

  task automatic compare();
    int count = taken.size();
    int next_set = 0;
    for (int i = 1; i < count && next_set < set_epochs.size(); i++) begin
      if (taken[i].epoch == set_epochs[next_set] && taken[i-1].epoch != taken[i].epoch) begin
        set_t rec;
        rec.cycles_before = i;
        rec.new_epoch = taken[i].epoch;
        rec.from = taken[i].from;
        model.sets.push_back(rec);
        // the walker resumes at the view time in which the set is first seen
        if (taken[i].from < set_times[next_set] + LOOKAHEAD ||
            taken[i].from > set_times[next_set] + LOOKAHEAD + 500) begin
          $error("after the set at %0d the walker resumes at %0d", set_times[next_set], taken[i].from);
          errors++;
        end
        next_set++;
      end
    end
    if (next_set != set_epochs.size()) begin
      $error("%0d time sets made, %0d seen in the cycles", set_epochs.size(), next_set);
      errors++;
    end
    model.run(taken[0].epoch, taken[0].from, count);
    if (model.cycles.size() != count) begin
      $error("model produced %0d cycles, the unit %0d", model.cycles.size(), count);
      errors++;
    end
    for (int i = 0; i < count && i < model.cycles.size(); i++) begin
      cycle_t got = taken[i];
      cycle_t want = model.cycles[i];
      bit same = got.epoch == want.epoch && got.from == want.from && got.fin == want.fin && got.idle == want.idle;
      if (!want.idle) same = same && got.start == want.start && got.len == want.len && got.bank == want.bank;
      if (!same) begin
        $error("cycle %0d: unit ep %0d start %0d from %0d end %0d idle %0d len %0d bank %0d, model ep %0d start %0d from %0d end %0d idle %0d len %0d bank %0d",
               i, got.epoch, got.start, got.from, got.fin, got.idle, got.len, got.bank, want.epoch, want.start,
               want.from, want.fin, want.idle, want.len, want.bank);
        errors++;
        if (errors > 10) break;
      end
    end
    if (falls.size() != model.swaps.size()) begin
      $error("pending fell %0d times, model made %0d changes", falls.size(), model.swaps.size());
      errors++;
    end
    for (int i = 0; i < falls.size() && i < model.swaps.size(); i++) begin
      if (falls[i].epoch != model.swaps[i].epoch || falls[i].at < model.swaps[i].at ||
          falls[i].at > model.swaps[i].at + 8) begin
        $error("pending fell at %0d epoch %0d, change at %0d epoch %0d", falls[i].at, falls[i].epoch,
               model.swaps[i].at, model.swaps[i].epoch);
        errors++;
      end
    end
  endtask

  initial begin
    #10ms;
    $error("time-out");
    $finish;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    time8 = 64'd5_000_000_000 * 8;
    repeat (10) @(posedge clk);
    rst <= 1'b0;
    wait_ns(3000);
    run_scenario();
    compare();

    if (bad_commits != 2 || late_commits != 1 || errors_seen != 3) begin
      $error("refused commits: %0d bad, %0d late, %0d change errors", bad_commits, late_commits, errors_seen);
      errors++;
    end
    if (model.extended == 0 || model.truncated == 0 || model.swapped_at_step == 0 || cuts == 0) begin
      $error("scenario missed a case: %0d extended, %0d truncated, %0d at a step, %0d cuts", model.extended,
             model.truncated, model.swapped_at_step, cuts);
      errors++;
    end
    if (model.cut_in_progress < 4 || model.on_boundary < 2) begin
      $error("scenario missed a change in the cycle in progress: %0d inside, %0d at its end", model.cut_in_progress,
             model.on_boundary);
      errors++;
    end
    if (min_lead < MIN_LEAD) begin
      $error("a cycle was handed out only %0d ns ahead", min_lead);
      errors++;
    end
    $display("cycles %0d, changes %0d (extended %0d, truncated %0d, cut %0d, at a step %0d), cuts %0d, restarts %0d",
             taken.size(), model.swaps.size(), model.extended, model.truncated, model.cut_by_change,
             model.swapped_at_step, cuts, restarts);
    $display("changes in the cycle in progress at CurrentTime: %0d inside, %0d at its end", model.cut_in_progress,
             model.on_boundary);
    $display("least lead of a cycle %0d ns, of a cut %0d ns", min_lead, min_cut_lead);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
