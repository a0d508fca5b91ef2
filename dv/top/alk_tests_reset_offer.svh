// Port resets whose first cycle meets a beat that is offered and not yet transferred. The port must
// hold its side of the handshake low from that cycle on, so the beat is neither taken nor counted.
class alk_reset_offer_tests extends alk_reset_count_tests;
  function new(alk_env env);
    super.new(env);
  endfunction

  static function bit known(string name);
    return name == "reset_rx_offer" || name == "reset_tx_offer";
  endfunction

  task run(string name, int frames);
    case (name)
      "reset_rx_offer": reset_rx_offer();
      "reset_tx_offer": reset_tx_offer();
      default: fail($sformatf("unknown reset offer test %s", name));
    endcase
    env.errors += errors;
  endtask

  // receive

  // A 200-byte broadcast of port p has the port reset in the cycle that offers its beat k + 1, and the
  // partner keeps that beat valid at the first edge of the reset. For k = 0 the partner holds the first
  // beat through the reset, and the frame is received once and flooded. Otherwise the frame ends after
  // its k accepted beats and is dropped as errored, with 8k octets when they are 64 or more, and leaves
  // no port. The counters of port p move by the model's verdict alone.
  task rx_offer_trial(int p, int k);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame f;
    alk_expect x;
    longint octets;
    int beats;
    int cuts = env.rx[p].cuts;
    bit done;
    string what;

    f = env.make(p, 48'hFFFFFFFFFFFF, env.station(p, 0), 200);
    beats = (f.len() + 7) / 8;
    what = $sformatf("port %0d reset in the cycle offering beat %0d of %0d of broadcast frame %0d (%0d bytes)", p, k + 1,
                     beats, f.id, f.len());
    snapshot(p, -1, old_counts);
    if (k == 0) env.rx[p].cut_rx_first = 1;
    else env.rx[p].cut_rx_beat = k;
    env.rx[p].send(f);
    wait_cut(p, cuts, 20000.0, done);
    if (!done) begin
      fail($sformatf("%s: the frame never reached that beat", what));
      return;
    end
    if (!env.rx[p].cut_offered) fail($sformatf("%s: the partner offered no beat at the first edge of the reset", what));
    env.drain(2000.0);
    settle();
    snapshot(p, -1, new_counts);

    // what the partner saw transferred
    if (k == 0 && (f.aborted || f.start_time <= env.rx[p].reset_end))
      fail($sformatf("%s: the partner lost the frame or had its first beat taken in the reset (start %.1f ns, reset end %.1f ns)",
                     what, f.start_time, env.rx[p].reset_end));
    if (k > 0 && !f.aborted) fail($sformatf("%s: the partner finished the frame, expected a cut after %0d bytes", what, 8 * k));
    if (k > 0 && f.aborted && f.delivered != 8 * k)
      fail($sformatf("%s: the partner had %0d bytes accepted, expected %0d", what, f.delivered, 8 * k));

    x = env.model.predict(f);
    if (x.cand.size() != 1) begin
      fail($sformatf("%s: the model allows %0d outcomes", what, x.cand.size()));
      return;
    end
    octets = env.model.verdict_octets(f);
    step.add(ALK_REG_CNT_RX_FRAMES, 1);
    step.add(ALK_REG_CNT_RX_OCTETS, octets);
    if (x.cand[0] == 0) begin
      step.add(ALK_REG_CNT_DROP_FRAMES, 1);
      step.add(ALK_REG_CNT_DROP_OCTETS, octets);
      if (x.reason[0] >= 1 && x.reason[0] <= 10) step.add(ALK_REG_CNT_DROP + 4 * x.reason[0], 1);
    end
    check_steps(what, p, old_counts, new_counts, step);
    for (int q = 0; q < num_ports; q++)
      if (copies_on(f, q) != x.cand[0][q])
        fail($sformatf("%s: the frame left port %0d %0d times, expected %0d", what, q, copies_on(f, q), x.cand[0][q]));
    trials++;
  endtask

  task reset_rx_offer();
    int beats = 25;
    env.check_counters = 0;
    env.teach(1);
    idle(0, 0);
    foreach (env.rx[p]) env.rx[p].keep_offering = 1;
    for (int p = 0; p < num_ports; p++)
      for (int k = 0; k < beats; k++) rx_offer_trial(p, k);
    $display("receive resets with a beat offered: %0d trials, %.1f us", trials, $realtime / 1000.0);
    if (trials != beats * num_ports)
      fail($sformatf("only %0d of %0d receive trials ran", trials, beats * num_ports));
  endtask

  // transmit

  function string channel_name(bit preempt);
    if (preempt) return "preemptable";
    return "express";
  endfunction

  task set_channel(int o, bit preempt);
    env.axil.write_ok(env.port_reg(o, ALK_REG_PORT_MAC_CFG), preempt ? 32'h3FF : 32'h200);
    env.tx[o].preempt_enable = preempt;
    wait_port_ready(o);
  endtask

  // A 400-byte PTP event frame into port o, on the express or the preemptable channel, has the port
  // reset in the first cycle in which the port offers its beat k + 1 and the MAC is ready for it. The
  // MAC keeps tready high in that cycle. For k = 0 no beat was accepted, so the frame was still waiting:
  // it is discarded and counted in CNT_OBUF_DISCARDS and the class discards, and is not transmitted.
  // Otherwise its first beat was accepted, so it counts once as transmitted with its length and no
  // discard. Either way it never leaves whole and has no transmit record. A frame into port o and one
  // out of it after the reset must pass.
  task tx_offer_trial(int o, int k, bit preempt);
    alk_port_counts old_counts;
    alk_port_counts new_counts;
    alk_port_counts step = new();
    alk_frame f;
    alk_frame in_frame;
    alk_frame out_frame;
    int q = other_port(o);
    int cls;
    int beats;
    int cuts = env.rx[o].cuts;
    int partial = env.tx[o].partial_dropped;
    bit accepted = k > 0;
    bit done;
    string what;

    f = ptp_frame(q, o, 400);
    cls = env.model.frame_class(f);
    beats = (f.len() + 7) / 8;
    what = $sformatf({"port %0d reset in the cycle its MAC is ready for beat %0d of %0d of PTP frame %0d (%0d bytes from port %0d)",
                      " on the %s channel, one frame each way after the reset"}, o, k + 1, beats, f.id, f.len(), q,
                     channel_name(preempt));
    snapshot(o, cls, old_counts);
    if (k == 0) env.rx[o].cut_tx_first = 1;
    else env.rx[o].cut_tx_beat = k;
    env.rx[q].send(f);
    wait_cut(o, cuts, 40000.0, done);
    if (!done) begin
      fail($sformatf("%s: the port never offered that beat", what));
      return;
    end
    if (env.rx[o].cut_channel != preempt)
      fail($sformatf("%s: the beat was offered on the %s channel", what, channel_name(!preempt)));
    if (env.tx[o].partial_dropped != partial + accepted)
      fail($sformatf("%s: the reset cut %0d frames on the line, expected %0d", what,
                     env.tx[o].partial_dropped - partial, accepted));
    wait_port_ready(o);

    in_frame = env.make(q, env.station(o, 0), env.station(q, 0), $urandom_range(1518, 64));
    out_frame = env.make(o, env.station(q, 0), env.station(o, 0), $urandom_range(1518, 64));
    env.rx[q].send(in_frame);
    env.rx[o].send(out_frame);
    env.drain(3000.0);
    settle();
    env.pop_timestamps();
    snapshot(o, cls, new_counts);

    step.add(ALK_REG_CNT_TX_FRAMES, accepted + 1);
    step.add(ALK_REG_CNT_TX_OCTETS, (accepted ? f.len() : 0) + in_frame.len());
    step.add(ClassTx, accepted + (env.model.frame_class(in_frame) == cls));
    step.add(ALK_REG_CNT_OBUF_DISCARDS, !accepted);
    step.add(ClassDiscards, !accepted);
    step.add(ALK_REG_CNT_RX_FRAMES, 1);
    step.add(ALK_REG_CNT_RX_OCTETS, out_frame.len());
    check_steps(what, o, old_counts, new_counts, step);
    expect_copies(f, o, 0, what);
    expect_copies(in_frame, o, 1, what);
    expect_copies(out_frame, q, 1, what);
    expect_stamp(f, q, 0, f.start_ptp, what);
    expect_no_stamp(f, o, 1, what);
    trials++;
  endtask

  // Each port takes a cut before the first beat on both channels, and one later cut on each channel,
  // after beat 1, before the last beat or in between.
  task reset_tx_offer();
    int later[3];
    env.check_counters = 0;
    env.teach(1);
    idle(0, 0);
    env.pop_timestamps();
    env.ts_records.delete();
    later = '{1, 49, $urandom_range(48, 2)};
    for (int o = 0; o < num_ports; o++) begin
      for (int preempt = 0; preempt <= 1; preempt++) begin
        set_channel(o, preempt);
        tx_offer_trial(o, 0, preempt);
        tx_offer_trial(o, later[(o + preempt) % 3], preempt);
      end
      set_channel(o, 0);
    end
    $display("transmit resets with a beat offered: %0d trials, %.1f us", trials, $realtime / 1000.0);
    if (trials != 4 * num_ports) fail($sformatf("only %0d of %0d transmit trials ran", trials, 4 * num_ports));
  endtask
endclass
