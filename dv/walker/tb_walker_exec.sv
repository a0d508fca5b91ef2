`include "alk_defs.vh"

module tb_walker_exec;
  `include "walker_model.svh"

  localparam int NP = 16;
  localparam longint unsigned LOOKAHEAD = 2000;
  // the testbench restarts this much later than the walker's own view reaches a step
  localparam longint unsigned RESTART_LAG = 24;
  localparam int ENTRY_W = 42;

  logic clk = 0;
  logic rst = 1;
  always #0.9375 clk = !clk;

  string test;
  int unsigned seed;

  // schedule time
  longint unsigned cycles = 0;
  longint unsigned time_origin = 64'd1_000_000_000_000;
  longint signed   stepped = 0;
  logic [63:0] sched_now;
  logic [3:0] sched_epoch = 0;
  logic step_pending = 0;
  logic [63:0] step_at = 0;
  logic [63:0] step_offset = 0;
  logic [3:0] step_epoch = 0;
  logic step_apply = 0;
  logic restart = 0;
  longint unsigned restart_from;

  assign sched_now = time_origin + (cycles * 15) / 8 + stepped;

  walker_model model[NP];

  // per-port signals
  logic cycle_valid[NP];
  logic cycle_ready[NP];
  logic [63:0] cycle_start[NP], cycle_end[NP], cycle_from[NP];
  logic cycle_bank[NP];
  logic [7:0] cycle_last[NP];
  logic cycle_idle[NP];
  logic [3:0] cycle_epoch[NP];
  logic [7:0] idle_states[NP];
  logic list_ren[NP];
  logic [8:0] list_raddr[NP];
  logic [ENTRY_W-1:0] list_rdata[NP];
  logic load_wen[NP];
  logic [8:0] load_addr[NP];
  logic [ENTRY_W-1:0] load_data[NP];
  logic event_full[NP];
  logic event_write[NP];
  logic [`ALK_GEV_W-1:0] event_data[NP];
  logic port_rst[NP];
  logic m_gev_valid[NP];
  logic m_gev_ready[NP];
  logic [`ALK_GEV_W-1:0] m_gev_data[NP];
  int ready_percent = 100;

  for (genvar p = 0; p < NP; p++) begin : g_port
    alk_ram_1r1w #(
        .DEPTH (512),
        .WIDTH (ENTRY_W),
        .ADDR_W(9)
    ) u_list (
        .clk  (clk),
        .ren  (list_ren[p]),
        .raddr(list_raddr[p]),
        .rdata(list_rdata[p]),
        .wen  (load_wen[p]),
        .waddr(load_addr[p]),
        .wdata(load_data[p])
    );

    alk_tsel_walker_exec #(
        .LOOKAHEAD_NS(LOOKAHEAD),
        .ENTRY_W(ENTRY_W)
    ) u_exec (
        .clk         (clk),
        .rst         (rst),
        .sched_now   (sched_now),
        .sched_epoch (sched_epoch),
        .step_pending(step_pending),
        .step_at     (step_at),
        .step_offset (step_offset),
        .step_epoch  (step_epoch),
        .cycle_valid (cycle_valid[p]),
        .cycle_ready (cycle_ready[p]),
        .cycle_start (cycle_start[p]),
        .cycle_end   (cycle_end[p]),
        .cycle_from  (cycle_from[p]),
        .cycle_bank  (cycle_bank[p]),
        .cycle_last  (cycle_last[p]),
        .cycle_idle  (cycle_idle[p]),
        .cycle_epoch (cycle_epoch[p]),
        .restart     (restart),
        .cut_valid   (1'b0),
        .cut_end     (64'd0),
        .found_valid (1'b0),
        .found_start (64'd0),
        .found_from  (64'd0),
        .found_bank  (1'b0),
        .found_last  (8'd0),
        .found_epoch (4'd0),
        .found_index (8'd0),
        .found_acc   (34'd0),
        .idle_states (idle_states[p]),
        .inject_valid (1'b0),
        .inject_time  (64'd0),
        .inject_states(8'd0),
        .inject_done  (),
        .last_idle    (),
        .list_ren    (list_ren[p]),
        .list_raddr  (list_raddr[p]),
        .list_rdata  (list_rdata[p]),
        .event_full  (event_full[p]),
        .event_write (event_write[p]),
        .event_data  (event_data[p])
    );

    alk_tsel_walker_ring u_ring (
        .clk         (clk),
        .rst         (rst),
        .port_rst    (port_rst[p]),
        .sched_now   (sched_now),
        .sched_epoch (sched_epoch),
        .step_pending(step_pending),
        .step_epoch  (step_epoch),
        .event_write (event_write[p]),
        .event_data  (event_data[p]),
        .event_full  (event_full[p]),
        .m_gev_valid (m_gev_valid[p]),
        .m_gev_ready (m_gev_ready[p]),
        .m_gev_data  (m_gev_data[p])
    );
  end

  // time base and steps
  always @(posedge clk) begin
    cycles <= cycles + 1;
    step_apply <= 0;
    if (step_pending && sched_now + 1 >= step_at && !step_apply) begin
      // the master jumps after this cycle
      step_apply <= 1;
    end
    if (step_apply) begin
      stepped <= stepped + $signed(step_offset);
      sched_epoch <= step_epoch;
      step_pending <= 0;
    end
  end

  task automatic request_step(longint signed offset);
    @(posedge clk);
    step_at <= sched_now + `ALK_STEP_LEAD_NS;
    step_offset <= offset;
    step_epoch <= sched_epoch + 1;
    step_pending <= 1;
    @(posedge clk);
    wait (sched_now + LOOKAHEAD - RESTART_LAG >= step_at);
    @(posedge clk);
    restart_from = step_at + offset;
    restart <= 1;
    @(posedge clk);
    restart <= 0;
    wait (!step_pending);
    @(posedge clk);
  endtask

  // cycle hand-out from the model
  longint unsigned start_from = 0;
  logic [3:0] walk_epoch = 0;

  task automatic hand_cycle(int p, longint unsigned from);
    int seg;
    longint unsigned cs, ce;
    model[p].cycle_at(from, seg, cs, ce);
    cycle_valid[p] <= 1;
    cycle_start[p] <= cs;
    cycle_end[p] <= ce;
    cycle_from[p] <= from;
    cycle_bank[p] <= model[p].seg_bank[seg];
    cycle_last[p] <= model[p].seg_len[seg] - 1;
    cycle_idle[p] <= model[p].seg_idle[seg];
    cycle_epoch[p] <= restart ? step_epoch : walk_epoch;
    idle_states[p] <= model[p].seg_state[seg];
  endtask

  for (genvar p = 0; p < NP; p++) begin : g_hand
    always @(posedge clk) begin
      if (rst) begin
        cycle_valid[p] <= 0;
        if (start_from != 0) hand_cycle(p, start_from);
      end else if (restart) begin
        hand_cycle(p, restart_from);
      end else if (cycle_valid[p] && cycle_ready[p]) begin
        cycle_valid[p] <= 0;
        if (cycle_end[p] != model[p].NEVER) hand_cycle(p, cycle_end[p]);
      end
    end
  end

  always @(posedge clk) if (restart) walk_epoch <= step_epoch;

  // checks on every event that leaves a ring
  int errors = 0;
  longint unsigned last_time[NP];
  logic [3:0] last_epoch[NP];
  bit started[NP];
  bit expect_now[NP];
  int events[NP];
  longint signed min_lead = 64'sh7FFF_FFFF_FFFF_FFFF;
  longint signed min_now_lead = 64'sh7FFF_FFFF_FFFF_FFFF;
  bit check_now_lead = 1;

  function automatic longint unsigned view_of(logic [3:0] epoch);
    if (step_pending && epoch == step_epoch && step_epoch != sched_epoch) return sched_now + step_offset;
    return sched_now;
  endfunction

  for (genvar p = 0; p < NP; p++) begin : g_check
    always @(posedge clk) begin
      if (!rst && m_gev_valid[p] && m_gev_ready[p]) begin
        automatic logic [63:0] t = m_gev_data[p][`ALK_GEV_TIME];
        automatic logic [7:0] gate = m_gev_data[p][`ALK_GEV_STATES];
        automatic logic [1:0] operation = m_gev_data[p][`ALK_GEV_OP];
        automatic logic [3:0] epoch = m_gev_data[p][`ALK_GEV_EPOCH];
        automatic logic now_flag = m_gev_data[p][`ALK_GEV_NOW];
        automatic byte unsigned want_gate;
        automatic bit [1:0] want_op;
        automatic longint unsigned since, next, view;
        automatic longint signed lead;
        view = view_of(epoch);
        lead = longint'(t) - longint'(view);
        events[p]++;
        if (t > view + LOOKAHEAD) begin
          $error("port %0d: event at %0d sent more than the lookahead ahead of %0d", p, t, view);
          errors++;
        end
        if (!started[p] || expect_now[p] || epoch != last_epoch[p]) begin
          if (!now_flag) begin
            $error("port %0d: first event of an epoch or after a reset is not NOW (t=%0d)", p, t);
            errors++;
          end
        end
        if (expect_now[p]) begin
          // resend after a port reset: the event in force
          model[p].at(t, want_gate, want_op, since, next);
          if (t > sched_now || next + 32 < sched_now) begin
            $error("port %0d: resend starts at %0d, not with the event in force at %0d", p, t, sched_now);
            errors++;
          end
        end else if (now_flag) begin
          if (check_now_lead && lead < min_now_lead) min_now_lead = lead;
        end else begin
          if (t > start_from + 2 * LOOKAHEAD && lead < min_lead) min_lead = lead;
          model[p].at(last_time[p], want_gate, want_op, since, next);
          if (t != next) begin
            $error("port %0d: event at %0d, expected the change point %0d", p, t, next);
            errors++;
          end
        end
        model[p].at(t, want_gate, want_op, since, next);
        if (gate != want_gate || operation != want_op) begin
          $error("port %0d: at %0d states %02x op %0d, expected %02x op %0d", p, t, gate, operation, want_gate,
                 want_op);
          errors++;
        end
        if (step_pending && epoch != step_epoch && t >= step_at) begin
          $error("port %0d: event at %0d of the old epoch at or past the step", p, t);
          errors++;
        end
        started[p] <= 1;
        expect_now[p] <= 0;
        last_time[p] <= t;
        last_epoch[p] <= epoch;
      end
    end
  end

  // ready of the crossing
  for (genvar p = 0; p < NP; p++) begin : g_ready
    always @(posedge clk) m_gev_ready[p] <= !port_rst[p] && ($urandom_range(99) < ready_percent);
  end

  // everything up to the view has been sent
  task automatic check_progress();
    for (int p = 0; p < NP; p++) begin
      automatic byte unsigned gate;
      automatic bit [1:0] operation;
      automatic longint unsigned since, next;
      model[p].at(last_time[p], gate, operation, since, next);
      if (next != model[p].NEVER && next + 64 < view_of(last_epoch[p]) + LOOKAHEAD) begin
        $error("port %0d: walker behind, next change %0d not sent, view %0d", p, next, view_of(last_epoch[p]));
        errors++;
      end
      if (events[p] == 0) begin
        $error("port %0d: no event", p);
        errors++;
      end
    end
  endtask

  task automatic load(int p, int seg);
    for (int i = 0; i < model[p].seg_len[seg]; i++) begin
      load_wen[p] <= 1;
      load_addr[p] <= {model[p].seg_bank[seg], 8'(i)};
      load_data[p] <= {32'(model[p].interval[seg][i]), model[p].op[seg][i], model[p].states[seg][i]};
      @(posedge clk);
    end
    load_wen[p] <= 0;
  endtask

  function automatic longint unsigned fill_random(int p, int seg, int len, int low, int high);
    longint unsigned sum = 0;
    for (int i = 0; i < len; i++) begin
      automatic longint unsigned ns = $urandom_range(high, low);
      model[p].set_entry(seg, i, ns, 8'($urandom), 2'($urandom_range(2)));
      sum += ns;
    end
    return sum;
  endfunction

  // build the timelines of the chosen test
  task automatic setup();
    longint unsigned now0 = time_origin;
    for (int p = 0; p < NP; p++) begin
      automatic int seg;
      automatic longint unsigned sum, cycle, base;
      model[p] = new();
      case (test)
        "long": begin
          // 256 entries; even ports truncate every cycle, odd ports hold the last state
          seg = model[p].add_list(now0 - 777_000 - p * 1000, 0, 256, 0);
          sum = fill_random(p, seg, 256, 128, 400);
          cycle = (p % 2 == 0) ? sum * 3 / 4 : sum + 3000;
          model[p].seg_cycle[seg] = cycle;
        end
        "one": begin
          seg = model[p].add_list(now0 - 5000 + p * 33, 0, 1, 0);
          sum = fill_random(p, seg, 1, 128, 128);
          case (p % 3)
            0: cycle = 128;
            1: cycle = 1000;
            default: begin
              model[p].interval[seg][0] = 5000;
              cycle = 700;
            end
          endcase
          model[p].seg_cycle[seg] = cycle;
        end
        "short": begin
          // the shortest intervals on every port at once
          seg = model[p].add_list(now0 - 64 * p, 0, 16, 0);
          sum = fill_random(p, seg, 16, 128, 128);
          model[p].seg_cycle[seg] = sum;
        end
        "late": begin
          // start far into a 256-entry cycle, as after a step
          seg = model[p].add_list(now0 - 10_000_000, 0, 256, 1);
          sum = fill_random(p, seg, 256, 128, 200_000);
          model[p].seg_cycle[seg] = sum;
        end
        "change": begin
          // list A, then list B at a change time that truncates (even ports) or extends (odd ports)
          automatic int seg_b, seg_idle;
          automatic longint unsigned change, cycle_a, ext;
          seg = model[p].add_list(now0 - 3 * 1000 - 7 * p, 0, 8, 0);
          cycle_a = fill_random(p, seg, 8, 128, 600);
          model[p].seg_cycle[seg] = cycle_a;
          ext = cycle_a / 2;
          change = seg_first_after(p, seg, now0 + 20_000);
          change = (p % 2 == 0) ? change + ext + 100 + 3 * p : change + ext - 100 - 3 * p;
          model[p].end_segment(seg, change, ext, 0);
          seg_b = model[p].add_list(change, 0, 5, 1);
          sum = fill_random(p, seg_b, 5, 128, 900);
          model[p].seg_cycle[seg_b] = sum + 200;
          model[p].end_segment(seg_b, change + 12 * (sum + 200) + 11, 0, 0);
          seg_idle = model[p].add_idle(change + 12 * (sum + 200) + 11, 8'hFF);
        end
        default: begin
          // "step" and "reset": a mixed list
          seg = model[p].add_list(now0 - 100_000 + p * 10, 0, 24, 0);
          sum = fill_random(p, seg, 24, 128, 700);
          model[p].seg_cycle[seg] = sum + ((p % 2 == 0) ? 500 : -300);
        end
      endcase
    end
  endtask

  function automatic longint unsigned seg_first_after(int p, int seg, longint unsigned t);
    longint unsigned b = model[p].seg_begin[seg], c = model[p].seg_cycle[seg];
    return b + ((t - b + c - 1) / c) * c;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "long";
    for (int p = 0; p < NP; p++) begin
      port_rst[p] = 0;
      load_wen[p] = 0;
      started[p] = 0;
      expect_now[p] = 0;
      events[p] = 0;
      last_epoch[p] = 0;
    end
    setup();
    for (int p = 0; p < NP; p++) begin
      fork
        automatic int q = p;
        begin
          for (int s = 0; s < model[q].segments; s++) if (!model[q].seg_idle[s]) load(q, s);
        end
      join_none
    end
    wait fork;
    repeat (4) @(posedge clk);
    // walking starts at the current view, so the first NOW shows how fast the walker catches up
    start_from = (test == "late") ? sched_now + LOOKAHEAD : sched_now;
    check_now_lead = (test == "late");
    @(posedge clk);
    @(posedge clk);
    rst <= 0;
    case (test)
      "long": repeat (60_000) @(posedge clk);
      "one": repeat (20_000) @(posedge clk);
      "short": repeat (40_000) @(posedge clk);
      "late": repeat (4_000) @(posedge clk);
      "change": repeat (60_000) @(posedge clk);
      "step": begin
        repeat (5000) @(posedge clk);
        check_now_lead = 1;
        request_step(1_000_123);
        repeat (3000) @(posedge clk);
        request_step(-777);
        repeat (3000) @(posedge clk);
        request_step(-3_000_000_000);
        repeat (3000) @(posedge clk);
        request_step(64);
        repeat (3000) @(posedge clk);
      end
      "reset": begin
        ready_percent = 60;
        repeat (3000) @(posedge clk);
        for (int r = 0; r < 24; r++) begin
          automatic int p = $urandom_range(NP - 1);
          port_rst[p] <= 1;
          repeat ($urandom_range(3000, 2)) @(posedge clk);
          port_rst[p] <= 0;
          expect_now[p] <= 1;
          repeat ($urandom_range(2000, 10)) @(posedge clk);
        end
        ready_percent = 100;
        repeat (3000) @(posedge clk);
      end
      default: begin
        $error("unknown test %s", test);
        errors++;
      end
    endcase
    check_progress();
    if (test == "late" || test == "step") begin
      $display("smallest lead of a NOW after a late start or step: %0d ns", min_now_lead);
      if (min_now_lead < 1000) begin
        $error("NOW sent only %0d ns ahead", min_now_lead);
        errors++;
      end
    end
    $display("smallest lead of a change point: %0d ns", min_lead);
    if (test != "reset" && test != "late" && min_lead < 1900) begin
      $error("change point sent only %0d ns ahead", min_lead);
      errors++;
    end
    for (int p = 0; p < NP; p++) $display("port %0d: %0d events", p, events[p]);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
