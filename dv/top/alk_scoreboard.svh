class alk_scoreboard;
  int num_ports;
  alk_fwd_model model;
  alk_mac_rx rx[];
  alk_mac_tx tx[];

  int errors;
  int frames_in;
  int frames_admitted;
  int frames_dropped;
  int copies_out;
  int drops_by_reason[ALK_REASON_IBUF+1];
  int drops_by_port[16][ALK_REASON_IBUF+1];
  int frames_by_port[16];
  int tx_by_port[16];
  int uncertain_drops;
  int max_report = 20;

  function new(int ports, alk_fwd_model model);
    num_ports  = ports;
    this.model = model;
  endfunction

  function void fail(string text);
    errors++;
    if (errors <= max_report) $error("%s", text);
  endfunction

  function string masks_text(alk_expect x);
    string s = "";
    foreach (x.cand[i]) s = {s, $sformatf(" %04h", x.cand[i])};
    return s;
  endfunction

  // Runs the model over every frame sent, then accounts for every frame captured.
  function void check();
    alk_frame all[$];
    alk_expect expect_by_id[int unsigned];
    int last_seq[int];

    foreach (rx[p]) foreach (rx[p].record[i]) if (rx[p].record[i].sent) all.push_back(rx[p].record[i]);
    foreach (rx[p]) foreach (rx[p].pending[i]) all.push_back(rx[p].pending[i]);
    all.sort() with (item.start_time);
    model.learn(all);
    foreach (all[i]) begin
      alk_expect x;
      if (!all[i].sent) continue;
      x = model.predict(all[i]);
      expect_by_id[all[i].id] = x;
      frames_in++;
    end

    for (int p = 0; p < num_ports; p++) begin
      alk_capture caps[$];
      caps = tx[p].frames;
      caps.sort() with (item.first_time);
      foreach (caps[i]) begin
        alk_capture c = caps[i];
        int unsigned id;
        alk_expect x;
        int order_key;
        id = alk_frame::tag_of(c.data);
        if (id == 0 || !expect_by_id.exists(id)) begin
          fail($sformatf("port %0d: unknown frame of %0d bytes at %0t", p, c.data.size(), c.first_time));
          continue;
        end
        x = expect_by_id[id];
        if (c.data != x.f.data) begin
          fail($sformatf("port %0d: %s leaves modified (%0d bytes)", p, x.f.describe(), c.data.size()));
          continue;
        end
        x.copies[p]++;
        if (x.copies[p] > 1) fail($sformatf("port %0d: %s leaves twice", p, x.f.describe()));
        x.seen[p] = 1;
        copies_out++;
        tx_by_port[p]++;

        // order within input, output and class
        order_key = (x.f.src * 16 + p) * 8 + x.cls;
        if (last_seq.exists(order_key) && last_seq[order_key] > x.f.send_seq)
          fail($sformatf("port %0d: %s overtakes an earlier frame of its class", p, x.f.describe()));
        last_seq[order_key] = x.f.send_seq;
      end
    end

    foreach (expect_by_id[id]) begin
      alk_expect x = expect_by_id[id];
      bit matched = 0;
      int reason = -1;
      foreach (x.cand[i]) begin
        bit [15:0] extra = x.seen & ~x.cand[i];
        bit [15:0] missing = x.cand[i] & ~x.seen & ~x.optional;
        if (extra == 0 && missing == 0) begin
          matched = 1;
          if (x.cand[i] == 0) reason = x.reason[i];
        end
      end
      if (!matched) begin
        fail($sformatf(
             "%s: left on %04h, model allows%s (optional %04h), offered %.1f to %.1f ns",
             x.f.describe(),
             x.seen,
             masks_text(
                 x
             ),
             x.optional,
             x.f.start_time,
             x.f.end_time
             ));
        if (errors <= max_report) model.explain(x.f);
      end
      frames_by_port[x.f.src]++;
      if (x.seen == 0) begin
        frames_dropped++;
        if (reason >= 0) begin
          drops_by_reason[reason]++;
          drops_by_port[x.f.src][reason]++;
        end else uncertain_drops++;
      end else frames_admitted++;
    end
  endfunction

  function void report();
    $display("scoreboard: %0d frames in, %0d forwarded, %0d dropped, %0d copies out, %0d errors", frames_in,
             frames_admitted, frames_dropped, copies_out, errors);
    if (uncertain_drops != 0) $display("  lost where a reset allows it: %0d", uncertain_drops);
    for (int r = 1; r < 16; r++) begin
      if (drops_by_reason[r] != 0) $display("  dropped with reason %0d: %0d", r, drops_by_reason[r]);
    end
    if (drops_by_reason[ALK_REASON_IBUF] != 0)
      $display("  dropped by input buffer admission: %0d", drops_by_reason[ALK_REASON_IBUF]);
  endfunction
endclass
