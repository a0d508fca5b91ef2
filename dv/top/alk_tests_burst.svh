// The reservation checks, and for every slot in which the window of one pair opens, the cells that each
// input certainly holds for that pair's output. Cells are counted from frames whose last beat left the
// MAC at least elig_max before the slot, less the cells of that input the output has taken.
class alk_burst_observer extends alk_resv_checker;
  int output_port;
  int reserved_input;
  bit open_last;

  // frames sent to the output, by input, and the cells taken from each input
  alk_frame sent_to_output[16][$];
  int taken[16];

  // per window opening: its time and the cells taken from each input by then, 16 to an opening
  realtime open_time[$];
  int taken_at_open[$];

  function new(alk_env env, alk_sched_model model);
    super.new(env, model);
  endfunction

  virtual function void on_slot(realtime t, bit [15:0] valid, bit [63:0] sel);
    alk_list_piece wins[$];
    bit open_now;
    super.on_slot(t, valid, sel);
    if (t < check_from) return;
    model.slot_windows(env.ptp.at(t - 2.0), env.ptp.at(t), env.ptp.at(t + 2.0), wins);
    open_now = 1;
    foreach (wins[k]) if (wins[k].pair[output_port] != reserved_input) open_now = 0;
    if (open_now && !open_last) begin
      open_time.push_back(t);
      foreach (taken[i]) taken_at_open.push_back(taken[i]);
    end
    open_last = open_now;
    if (valid[output_port]) taken[int'(sel[4*output_port+:4])]++;
  endfunction

  // inputs holding cells for the output at window opening k, counting only frames that left the
  // output, so that a frame the input buffer dropped is not taken for a waiting one
  function int inputs_waiting(int k, bit left[int unsigned]);
    int count = 0;
    for (int i = 0; i < num_ports; i++) begin
      int cells = 0;
      for (int j = 0; j < sent_to_output[i].size(); j++) begin
        alk_frame f = sent_to_output[i][j];
        if (f.sent && left.exists(f.id) && f.end_time + elig_max <= open_time[k]) cells += (f.len() + 63) / 64;
      end
      if (cells > taken_at_open[16*k+i]) count++;
    end
    return count;
  endfunction
endclass

// All inputs burst into one output as its reserved window opens.
class alk_burst_tests extends alk_sched_tests;
  alk_burst_observer burst;

  localparam longint Cycle = 4000;
  localparam longint WindowStart = 1000;
  localparam longint WindowLength = 400;
  localparam longint GateOffset = 1900;
  localparam longint GateOpen = 1400;

  function new(alk_env env);
    super.new(env);
    burst = new(env, model);
    resv_check = burst;
  endfunction

  static function bit known(string name);
    return name == "burst_open";
  endfunction

  task run(string name, int frames);
    case (name)
      "burst_open": burst_open(frames > 0 ? frames : 4);
      default: fail($sformatf("unknown burst test %s", name));
    endcase
    env.slot_obs = null;
    resv_check.report();
    env.errors += errors;
  endtask

  // Output 0 has a reserved window for input 5 and class 7 in every 4 us cycle, and its class 7 gate
  // opens 900 ns after the window. In each round every other input sends output 0 a frame of 1024 to
  // 1518 B that ends 250 to 370 ns before the window opens and a short one behind it, in best-effort
  // classes 0 to 6, and input 5 sends a class 7 frame of 1024 to 1518 B that ends 210 ns before it. The
  // reserved pair must be connected in every slot of the window while input 5 has cells, the class 7
  // frame must start within 6.4 ns of its gate opening, and the best-effort frames may be dropped only
  // whole and counted. Some window opening must find cells of every input but output 0's own waiting
  // for output 0.
  task burst_open(int rounds);
    alk_list_config cfgs[int];
    bit refused;
    longint now;
    longint change;
    longint first_cycle;
    int target = 0;
    int reserved = (num_ports > 5) ? 5 : 1;
    int lost;
    int best;
    int full_openings;
    real check_start;
    realtime traffic_start;
    bit left[int unsigned];

    env.teach(1);
    burst.output_port = target;
    burst.reserved_input = reserved;

    reserve_class_space(7, 64);
    cfgs[0] = resv_config(future_base(60000), Cycle);
    void'(add_window(cfgs[0], WindowStart));
    void'(add_window(cfgs[0], WindowLength, 8'h80, reserved, target));
    void'(add_window(cfgs[0], Cycle - WindowStart - WindowLength));
    cfgs[2+target] = gate_pattern(cfgs[0].base, Cycle, GateOffset, GateOpen);
    commit(cfgs, refused, now);
    if (refused) fail("burst commit refused");
    change = model.resv.configs[model.resv.configs.size()-1].change_time;
    wait_change(cfgs);

    start_slot_checks();
    check_start = ptp_now();
    traffic_start = $realtime;
    first_cycle = (longint'(ptp_now()) + 3000 - change) / Cycle + 1;
    for (int k = 0; k < rounds; k++) begin
      real window = real'(change + (first_cycle + k) * Cycle + WindowStart);
      longint open_at;
      longint close_at;
      alk_frame f = frame_to(reserved, target, $urandom_range(1518, 1024), 7);
      model.gcl[target].open_interval(7, longint'(window), open_at, close_at);
      expect_start(f, target, real'(open_at));
      resv_check.track(f, target, 7);
      burst.sent_to_output[reserved].push_back(f);
      fork
        send_ending_at(reserved, f, window - 210.0);
      join_none
      for (int p = 0; p < num_ports; p++) begin
        automatic int q = p;
        automatic alk_frame a;
        automatic alk_frame b;
        if (q == target || q == reserved) continue;
        a = frame_to(q, target, $urandom_range(1518, 1024), q % 7);
        b = frame_to(q, target, $urandom_range(256, 64), q % 7);
        env.model.whole_drop_allowed[a.id] = 1;
        env.model.whole_drop_allowed[b.id] = 1;
        burst.sent_to_output[q].push_back(a);
        burst.sent_to_output[q].push_back(b);
        fork
          begin
            send_ending_at(q, a, window - 250.0 - 15.0 * $urandom_range(8, 0));
            env.rx[q].send(b);
          end
        join_none
      end
      env.wait_ptp(window + 1000.0);
    end
    env.wait_ptp(real'(change + (first_cycle + rounds + 1) * Cycle));
    env.drain(10000.0);
    $display("burst: traffic took %.1f us", ($realtime - traffic_start) / 1000.0);
    finish_slot_checks();
    finish_gate_checks(check_start);
    check_starts(lost);
    $display("burst: %0d class 7 frames, worst start error %.2f ns, %0d late, %0d lost", sched_open.size(),
             worst_start, sched_late, lost);
    if (sched_late != 0 || lost != 0) fail("class 7 frames late or lost");

    foreach (env.tx[target].frames[i]) left[alk_frame::tag_of(env.tx[target].frames[i].data)] = 1;
    best = 0;
    full_openings = 0;
    foreach (burst.open_time[k]) begin
      int waiting = burst.inputs_waiting(k, left);
      $display("burst: window opening at %.1f ns finds %0d inputs with cells for output %0d", burst.open_time[k],
               waiting, target);
      if (waiting > best) best = waiting;
      if (waiting == num_ports - 1) full_openings++;
    end
    $display("burst: %0d of %0d window openings find all %0d other inputs waiting", full_openings,
             burst.open_time.size(), num_ports - 1);
    if (burst.open_time.size() < rounds) fail($sformatf("%0d window openings seen", burst.open_time.size()));
    if (full_openings == 0) fail($sformatf("no window opening found every input waiting, at best %0d", best));
  endtask
endclass
