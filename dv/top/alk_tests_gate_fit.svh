// Port 0 alternates 128 ns entries of class 7 alone and of classes 0 to 6, so a best-effort frame can be
// fetched ahead into a window it cannot fit while a class 7 frame waits for the next opening.
class alk_gate_fit_tests extends alk_sched_tests;
  localparam longint Entry = 128;
  localparam int Entries = 16;
  localparam longint Cycle = Entry * Entries;
  localparam real StartBound = 6.4;

  // The interface gives no latency into the output buffer. A class 7 frame is taken to wait there once
  // its last beat was received 1 us before an opening, because the receive path and one crossing take a
  // few hundred ns and the class's 32 guaranteed cells hold every class 7 frame in flight.
  localparam real WaitLead = 1000.0;

  // frames kept in flight to port 0 from each input, drawn again after every frame sent
  int flight_low[16];
  int flight_high[16];
  int flight[16];
  bit flowing;
  int departures_seen;
  int source_of[int unsigned];
  alk_frame sent_frames[int unsigned];
  alk_frame class7[$];

  // results
  int openings;
  int without_frame;
  int late;
  int missed;
  real worst;
  int fit_checked;
  int fit_failed;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "gate_fit" || name == "gate_fit_preempt";
  endfunction

  task run(string name, int frames);
    case (name)
      "gate_fit": gate_fit(0, frames > 0 ? frames : 600);
      "gate_fit_preempt": gate_fit(1, frames > 0 ? frames : 600);
      default: fail($sformatf("unknown gate fit test %s", name));
    endcase
    env.errors += errors;
  endtask

  // class 7 frames of 64 bytes from input 1, best-effort frames of 64 to 80 bytes and classes 0 to 6 from
  // the others
  task keep_in_flight(int src);
    int target = $urandom_range(flight_high[src], flight_low[src]);
    while (flowing) begin
      if (flight[src] < target) begin
        alk_frame f;
        if (src == 1) begin
          f = frame_to(src, 0, 64, 7);
          class7.push_back(f);
        end else f = frame_to(src, 0, $urandom_range(80, 64), $urandom_range(6, 0));
        source_of[f.id] = src;
        sent_frames[f.id] = f;
        env.rx[src].send(f);
        flight[src]++;
        target = $urandom_range(flight_high[src], flight_low[src]);
      end
      env.mac_cycles(src, 1);
    end
  endtask

  task count_departures();
    while (flowing) begin
      while (departures_seen < env.tx[0].frames.size()) begin
        int unsigned id = alk_frame::tag_of(env.tx[0].frames[departures_seen].data);
        if (source_of.exists(id)) flight[source_of[id]]--;
        departures_seen++;
      end
      env.core_cycles(16);
    end
  endtask

  // Gate list of port 0 with 16 entries of 128 ns, class 7 alone and classes 0 to 6 in turn, base time in
  // the past. Input 1 keeps 16 to 20 class 7 frames in flight to port 0, so one waits for every opening,
  // and inputs 2 and 3 keep 8 to 12 best-effort frames each. Every class 7 opening with a frame waiting
  // must see a class 7 start within 6.4 ns of it. No frame may start with its gate closed or be decided
  // when it cannot end 11 ns before its close, and none may be lost, duplicated or reordered. With
  // preempt set, classes 0 to 6 are preemptable.
  task gate_fit(bit preempt, int count);
    alk_list_config cfgs[int];
    alk_tsel_options opt = new();
    bit refused;
    longint now;
    real check_start;
    real check_end;

    env.teach(1);
    write_tsel(0, opt);
    if (preempt) set_preemption(0, 1, 8'h7F);
    cfgs[2] = new();
    cfgs[2].base = longint'(ptp_now()) - 5 * Cycle - 333;
    cfgs[2].cycle = Cycle;
    cfgs[2].admin_states = 8'hFF;
    for (int k = 0; k < Entries; k++) void'(cfgs[2].add(Entry, (k % 2 == 0) ? 8'h80 : 8'h7F));
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    wait_change(cfgs);

    flight_low[1] = 16;
    flight_high[1] = 20;
    for (int p = 2; p < num_ports; p++) begin
      flight_low[p] = 8;
      flight_high[p] = 12;
    end
    flowing = 1;
    fork
      count_departures();
    join_none
    for (int p = 1; p < num_ports; p++) begin
      automatic int q = p;
      fork
        keep_in_flight(q);
      join_none
    end

    // every queue filled before the first opening counted
    env.wait_ptp(ptp_now() + 5000.0);
    check_start = ptp_now();
    env.wait_ptp(check_start + count * 2 * Entry);
    check_end = ptp_now();
    flowing = 0;
    env.drain();

    finish_gate_checks(check_start);
    check_fit(check_start, ptp_now());
    check_openings(check_start, check_end);
    $display("gate fit (%s): %0d class 7 openings with a frame waiting, %0d without, %0d late, %s",
             preempt ? "preemption" : "guard band", openings, without_frame, late,
             $sformatf("%0d without a start in the window, worst start error %.2f ns", missed, worst));
    $display("gate fit: %0d frames checked against their close from the decision, %0d could not end in time",
             fit_checked, fit_failed);
    if (openings < count / 2) fail($sformatf("only %0d of %0d openings had a class 7 frame waiting", openings, count));
    if (late != 0) fail("class 7 frames started late at their opening");
    if (fit_failed != 0) fail("frames decided that could not end before their close");
  endtask

  // Frames of port 0 against the guard band from their decision, two MAC cycles before the first beat
  // was offered: R + 6.4 D + 11 must lie before the close of the class, with R taken the replica's error
  // early. The MAC is never held here, so preemptable frames are held to it too.
  function void check_fit(real from_ptp, real to_ptp);
    foreach (env.tx[0].frames[i]) begin
      alk_capture c = env.tx[0].frames[i];
      int unsigned id = alk_frame::tag_of(c.data);
      int cls;
      real decided;
      real finish;
      longint close_at;
      if (!sent_frames.exists(id) || c.first_ptp < from_ptp || c.first_ptp > to_ptp) continue;
      cls = env.model.frame_class(sent_frames[id]);
      if (model.gate_in_cycle(0, cls, c.first_ptp) == 0) continue;
      decided = c.offered_ptp - alk_sched_model::DecisionCycles * env.mac_period[0];
      close_at = model.gcl[0].close_after(cls, longint'($floor(c.first_ptp + model.launch_lead)));
      finish = decided - model.replica_error + 6.4 * alk_sched_model::frame_cycles(c.data.size()) +
               alk_sched_model::FitMargin;
      fit_checked++;
      if (finish >= real'(close_at)) begin
        fit_failed++;
        if (fit_failed <= 20)
          fail($sformatf("port 0: class %0d frame %0d of %0d B offered at %.1f (decided %.1f) cannot end %s",
                         cls, id, c.data.size(), c.offered_ptp, decided,
                         $sformatf("11 ns before its close at %0d, first beat at %.1f", close_at, c.first_ptp)));
      end
    end
  endfunction

  // Every class 7 opening of port 0 from from_ptp until one entry before to_ptp. An opening counts when a
  // class 7 frame received WaitLead before it had not started before it, and the first class 7 start
  // from half an entry before the opening on must then lie within 6.4 ns of it.
  function void check_openings(real from_ptp, real to_ptp);
    real started[int unsigned];
    real starts[$];
    longint t = longint'($ceil(from_ptp));
    foreach (env.tx[0].frames[i]) begin
      int unsigned id = alk_frame::tag_of(env.tx[0].frames[i].data);
      if (!source_of.exists(id) || source_of[id] != 1) continue;
      started[id] = env.tx[0].frames[i].first_ptp;
      starts.push_back(env.tx[0].frames[i].first_ptp);
    end
    starts.sort();
    worst = 0.0;

    forever begin
      longint open_at;
      longint close_at;
      real opening;
      bit waiting = 0;
      real start = -1.0;
      model.gcl[0].open_interval(7, t, open_at, close_at);
      if (real'(open_at) > to_ptp - Entry) break;
      t = close_at + 1;
      if (model.gcl[0].opened_at(7, open_at) < open_at) continue;
      opening = real'(open_at);

      foreach (class7[k]) begin
        alk_frame f = class7[k];
        if (!f.sent || env.ptp.at(f.end_time) > opening - WaitLead) continue;
        if (!started.exists(f.id) || started[f.id] >= opening - Entry / 2) begin
          waiting = 1;
          break;
        end
      end
      if (!waiting) begin
        without_frame++;
        continue;
      end
      openings++;

      foreach (starts[k])
        if (starts[k] >= opening - Entry / 2) begin
          start = starts[k];
          break;
        end
      if (start < 0.0 || start >= real'(close_at)) begin
        missed++;
        late++;
        if (late <= 20) begin
          $error("port 0: no class 7 frame starts in the window [%0d, %0d) with one waiting", open_at, close_at);
          line_up(opening, start < 0.0 ? real'(close_at) : start);
        end
        continue;
      end
      if ((start - opening < 0 ? opening - start : start - opening) > (worst < 0 ? -worst : worst))
        worst = start - opening;
      if (start - opening > StartBound || start - opening < -StartBound) begin
        late++;
        if (late <= 20) begin
          $error("port 0: class 7 frame starts at %.2f, %.2f ns from its opening at %0d", start,
                 start - opening, open_at);
          line_up(opening, start);
        end
      end
    end
  endfunction

  // the frames on port 0 around a late opening
  function void line_up(real opening, real start);
    foreach (env.tx[0].frames[i]) begin
      alk_capture c = env.tx[0].frames[i];
      if (c.last_ptp < opening - 300.0 || c.first_ptp > start) continue;
      $display("  class %0d frame %0d, %0d B on channel %0d, offered %.1f, on the line %.1f to %.1f",
               pcp_of(c.data), alk_frame::tag_of(c.data), c.data.size(), c.channel, c.offered_ptp,
               c.first_ptp, c.last_ptp);
    end
  endfunction
endclass
