// Transmit side: MAC control frames against preempted and held frames.
class alk_tx_tests extends alk_sched_tests;
  // a control frame starts within D of a 1518-byte frame after its change, plus D of a 64-byte frame
  // for each control frame ahead of it, and one MAC cycle of measurement
  localparam real ControlWait = 194 * 6.4;
  localparam real ControlAhead = 12 * 6.4;
  localparam real Measure = 6.4;

  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "control_held";
  endfunction

  task run(string name, int frames);
    case (name)
      "control_held": control_held(frames > 0 ? frames : 4);
      default: fail($sformatf("unknown transmit test %s", name));
    endcase
    env.slot_obs = null;
    env.errors += errors;
  endtask

  // Port 1 with preemption on for class 0 runs a gate list that holds its MAC for 8 us in every 12 us.
  // Class 0 frames of 1518 bytes from input 0 keep the line busy when the hold starts, so one of them is
  // cut and stays preempted through the hold, while input 2 sends class 7 express frames into it. Lossless
  // class 3 frames into input 1 make pfc_req of port 1 change during the hold. Every control frame of
  // port 1 must start within the worst delay of the interface after its change, which it can only do
  // between the fragments of the held frame.
  task control_held(int rounds);
    alk_list_config cfgs[int];
    alk_tsel_options opt = new();
    bit refused;
    longint now;
    longint change;
    real check_start;
    int late = 0;
    int between = 0;
    real worst = 0.0;
    localparam longint Cycle = 12000;
    localparam longint HoldFrom = 4000;

    env.axil.write_ok(ALK_REG_LOSSLESS_MASK, 32'h08);
    env.model.lossless_mask = 8'h08;
    env.axil.write_ok(ALK_REG_CLASS_CELL_PFC + 3 * ALK_REG_CLASS_STRIDE, {5'd0, 11'd0, 5'd0, 11'd1});
    env.teach(1);
    write_tsel(1, opt);
    set_preemption(1, 1, 8'h01);
    cfgs[3] = new();
    cfgs[3].base = future_base(40000);
    cfgs[3].cycle = Cycle;
    cfgs[3].admin_states = 8'hFF;
    void'(cfgs[3].add(HoldFrom, 8'hFF, 2));
    void'(cfgs[3].add(Cycle - HoldFrom, 8'hFF, 1));
    commit(cfgs, refused, now);
    if (refused) fail("gate list commit refused");
    change = cfgs[3].base;
    wait_change(cfgs);
    check_start = ptp_now();

    for (int k = 0; k < rounds; k++) begin
      real hold_at = real'(change) + (k + 1) * Cycle + HoldFrom;
      fork
        begin
          send_ending_at(0, frame_to(0, 1, 1518, 0), hold_at - 1600.0);
          env.rx[0].send(frame_to(0, 1, 1518, 0));
        end
        begin
          for (int i = 0; i < 5; i++) begin
            env.wait_ptp(hold_at + 500.0 + i * 1400.0 + $urandom_range(300, 0));
            env.rx[2].send(frame_to(2, 1, $urandom_range(400, 64), 7));
          end
        end
        begin
          for (int i = 0; i < 3; i++)
            send_ending_at(1, frame_to(1, 2, $urandom_range(512, 64), 3), hold_at + 1000.0 + i * 2500.0);
        end
      join
    end
    env.drain();
    finish_gate_checks(check_start);

    foreach (env.tx[1].controls[i]) begin
      alk_control_frame c = env.tx[1].controls[i];
      int ahead = 0;
      real limit;
      foreach (env.tx[1].controls[j])
        if (env.tx[1].controls[j].change_ptp < c.change_ptp && env.tx[1].controls[j].start_ptp > c.change_ptp)
          ahead++;
      limit = ControlWait + ControlAhead * ahead + Measure;
      if (c.start_ptp - c.change_ptp > worst) worst = c.start_ptp - c.change_ptp;
      if (c.start_ptp - c.change_ptp > limit) begin
        late++;
        if (late <= 10)
          $error("control frame %02h changed at %.1f starts at %.1f, %.1f ns later, limit %.1f ns", c.value,
                 c.change_ptp, c.start_ptp, c.start_ptp - c.change_ptp, limit);
      end
      foreach (env.tx[1].frames[f]) begin
        alk_capture x = env.tx[1].frames[f];
        if (x.channel == 1 && x.fragments > 1 && c.start_ptp > x.frag_end[0] && c.start_ptp < x.last_ptp)
          between++;
      end
    end
    $display("control held: %0d control frames on port 1, %0d of them between the fragments of a held frame, worst delay %.1f ns, %0d late",
             env.tx[1].controls.size(), between, worst, late);
    if (env.tx[1].control_wait.size() != 0)
      fail($sformatf("%0d control frames never sent", env.tx[1].control_wait.size()));
    if (late != 0) fail("control frames later than the interface allows");
    if (between < rounds)
      fail($sformatf("only %0d control frames between fragments, the case was not reached", between));
  endtask
endclass
