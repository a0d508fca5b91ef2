class alk_mac_rx;
  virtual alk_mac_if vif;
  int port;
  alk_fwd_model model;
  alk_ptp_model ptp;

  alk_frame pending[$];
  alk_frame record[$];
  int send_seq;
  int errors;
  bit unknown_seen;

  // link partner of the port, fed by the control frames of the port's own MAC
  alk_mac_tx link;
  int controls_taken;
  bit [7:0] partner_value[$];
  longint partner_due[$];
  bit [7:0] partner_last;
  bit partner_reset;
  longint cycle_count;
  bit [7:0] paused;
  bit [7:0] pause_seen;
  int pause_left[8];
  int pauses_expired;
  int worst_answer;

  // The partner stops within 774 MAC cycles of a control frame's first beat: the frame itself (67.2 ns),
  // MAC, PHY and 100 m of cable each way (909.6 ns) and 60 pause quanta (3,072 ns). One cycle less is
  // taken because the two MAC threads of a port see the same edge in either order.
  int answer_worst = 773;
  int answer_least = 11;
  bit answer_at_worst;

  // 65,535 pause quanta of 512 bit times
  int pause_time = 524280;

  // With fit_by set, a frame starts only if its beats and the gap after them end by then, so that a
  // frame due at fit_by finds the line free.
  realtime fit_by;
  real period;

  // extra idle MAC cycles after each frame, drawn between these bounds
  int idle_min = 0;
  int idle_max = 0;

  // MAC cycles in which tready may stay low after a core reset (init sweep) and after a MAC reset
  int core_grace = 0;
  int reset_grace = 16;
  int core_left = 0;
  int ready_wait = -1;
  int worst_ready_wait = 0;

  // The driver owns the MAC domain reset, so that it can offer a beat in the very cycle after
  // the reset ends.
  int reset_request;
  bit in_reset;
  realtime reset_start;
  realtime reset_end;
  bit mid_frame;
  bit on_line;
  int cut_frames;

  // A reset the driver starts itself, right after the edge that accepts the given beat of the next
  // receive frame or of the next frame the port's MAC takes on transmit, held for cut_cycles edges.
  int cut_rx_beat;
  int cut_tx_beat;
  int cut_cycles = 3;
  int cuts;
  bit cut_first;
  int tx_beat;
  real tx_first_ptp;

  // Cuts before a first beat: cut_rx_first resets in the cycle that first offers the first beat of the
  // next receive frame, and cut_tx_first in the first cycle in which the port offers the first beat of a
  // transmit frame with its MAC ready for it. The transmit cut is raised in the middle of that cycle,
  // once the offer is seen.
  bit cut_rx_first;
  bit cut_tx_first;

  // channel of the transmit beat a cut was aimed at (1 preemptable), and whether the partner offered a
  // beat at the first edge of a cut
  bit cut_channel;
  bit cut_offered;

  // A partner that keeps offering: the beat on the channel stays valid in the first cycle of a reset,
  // and a first beat not yet accepted is held through the reset until it is.
  bit keep_offering;

  // resets of either domain after which a beat was offered in the very first cycle
  int first_offers;
  int reset_ends;
  bit reset_sampled;

  // A beat accepted at an edge belongs to the cycle that began at the edge before, and its
  // time stamp is the time of that earlier edge.
  realtime last_edge;
  realtime cycle_start;

  function new(virtual alk_mac_if vif, int port, alk_fwd_model model, alk_ptp_model ptp);
    this.vif   = vif;
    this.port  = port;
    this.model = model;
    this.ptp   = ptp;
  endfunction

  function void send(alk_frame f);
    f.src = port;
    pending.push_back(f);
  endfunction

  function bit busy();
    return pending.size() > 0;
  endfunction

  function void disarm_cuts();
    cut_rx_beat = 0;
    cut_tx_beat = 0;
    cut_rx_first = 0;
    cut_tx_first = 0;
  endfunction

  // a reset of cut_cycles edges from the edge after this call
  function void start_cut();
    disarm_cuts();
    cuts++;
    in_reset = 1;
    reset_start = $realtime;
    reset_request = cut_cycles - 1;
    vif.rst <= 1;
    cut_first = 1;
  endfunction

  function int pick();
    foreach (pending[i]) begin
      int c = model.frame_class(pending[i]);
      if (!paused[c] && fits(pending[i])) return i;
    end
    return -1;
  endfunction

  function bit fits(alk_frame f);
    return fit_by == 0 || $realtime + ((f.len() + 7) / 8 + 2) * period <= fit_by;
  endfunction

  // Each control frame takes effect at the partner after a response drawn up to the worst, never ahead of an
  // earlier one. The MAC sends nothing in reset, and the value of pfc_req in the first cycle after a reset
  // reaches the partner even when the MAC records no change.
  function void partner_push(bit [7:0] value);
    int answer = answer_at_worst ? answer_worst : $urandom_range(answer_worst, answer_least);
    longint due = cycle_count + answer;
    if (partner_due.size() > 0 && due < partner_due[$]) due = partner_due[$];
    partner_value.push_back(value);
    partner_due.push_back(due);
    partner_last = value;
    if (answer > worst_answer) worst_answer = answer;
  endfunction

  function void partner_take(bit port_reset);
    if (!port_reset && partner_reset && !$isunknown(vif.pfc_req) && vif.pfc_req != partner_last)
      partner_push(vif.pfc_req);
    partner_reset = port_reset;
    if (link == null) return;
    if (link.controls.size() < controls_taken) controls_taken = link.controls.size();
    while (controls_taken < link.controls.size()) begin
      partner_push(link.controls[controls_taken].value);
      controls_taken++;
    end
  endfunction

  // A pause of a class lasts its pause time unless a later control frame refreshes or ends it.
  function void partner_step();
    while (partner_due.size() > 0 && partner_due[0] <= cycle_count) begin
      bit [7:0] value = partner_value.pop_front();
      void'(partner_due.pop_front());
      for (int c = 0; c < 8; c++) begin
        paused[c] = value[c];
        pause_left[c] = value[c] ? pause_time : 0;
      end
    end
    for (int c = 0; c < 8; c++)
      if (paused[c]) begin
        pause_left[c]--;
        if (pause_left[c] <= 0) begin
          paused[c] = 0;
          pauses_expired++;
        end
      end
  endfunction

  task run();
    alk_frame f;
    int beat;
    int beats;
    int owed;
    int idle;
    bit rst_prev;
    int grace;
    bit cut_now;
    bit take;

    vif.rst <= 0;
    vif.rx_tvalid <= 0;
    vif.rx_tlast <= 0;
    vif.rx_tdata <= 0;
    vif.rx_tkeep <= 0;
    vif.rx_tuser <= 0;
    f = null;
    owed = 0;
    idle = 0;
    grace = 0;
    forever begin
      cycle_start = last_edge;
      @(posedge vif.clk);
      last_edge = $realtime;

      // first edge at which neither reset is sampled
      if (reset_sampled && !vif.rst && !vif.core_rst) begin
        reset_ends++;
        if (vif.rx_tvalid === 1'b1) first_offers++;
      end
      reset_sampled = vif.rst || vif.core_rst;

      // own reset
      if (reset_request > 0) begin
        if (!in_reset) reset_start = $realtime;
        in_reset = 1;
        vif.rst <= 1;
        reset_request--;
      end else if (in_reset) begin
        in_reset = 0;
        vif.rst <= 0;
        reset_end = $realtime;
      end

      // a reset leaves nothing owed, so a waiting frame is offered in the first cycle after it
      if (in_reset) owed = 0;
      if (in_reset || vif.core_rst) idle = 0;

      // partner pause state
      cycle_count++;
      partner_take(vif.rst || vif.core_rst);
      partner_step();
      pause_seen |= vif.pfc_req;

      // tready is only ever low in reset or the init sweep after a core reset
      if (vif.core_rst) grace = core_grace;
      else if (vif.rst) grace = reset_grace;
      else if (grace > 0) grace--;

      // cycles from the end of a MAC reset until tready rises
      if (vif.core_rst) core_left = core_grace;
      else if (core_left > 0) core_left--;
      if (vif.core_rst || core_left > 0) ready_wait = -1;
      else if (in_reset) ready_wait = 0;
      else if (ready_wait >= 0 && !vif.rx_tready) ready_wait++;
      else if (ready_wait >= 0) begin
        if (ready_wait > worst_ready_wait) worst_ready_wait = ready_wait;
        ready_wait = -1;
      end
      if (!vif.core_rst && !in_reset && grace == 0 && $isunknown(vif.rx_tready) && !unknown_seen) begin
        $error("rx port %0d: tready unknown outside reset", port);
        unknown_seen = 1;
        errors++;
      end
      if ((vif.rst === 1'b1 || rst_prev) && vif.rx_tready === 1'b1) begin
        if (errors < 5 && !rst_prev)
          $error("rx port %0d: tready high in the first cycle of its reset, tvalid %b", port, vif.rx_tvalid);
        else if (errors < 5) $error("rx port %0d: tready high in reset, tvalid %b", port, vif.rx_tvalid);
        errors++;
      end
      if (vif.rx_tready === 1'b0 && !vif.rst && !vif.core_rst && grace == 0) begin
        if (errors < 5) $error("rx port %0d: tready low outside reset", port);
        errors++;
      end
      rst_prev = vif.rst;

      if (cut_first) cut_offered = vif.rx_tvalid === 1'b1;
      cut_first = 0;

      // beats taken by the transmit MAC of the port
      if (vif.rst || vif.core_rst) tx_beat = 0;
      else if (vif.txe_tvalid === 1'b1 && vif.txe_tready === 1'b1 ||
               vif.txp_tvalid === 1'b1 && vif.txp_tready === 1'b1) begin
        if (tx_beat == 0) tx_first_ptp = ptp.at(cycle_start);
        tx_beat++;
        if (cut_tx_beat > 0 && tx_beat == cut_tx_beat) begin
          cut_now = 1;
          cut_channel = !(vif.txe_tvalid === 1'b1 && vif.txe_tready === 1'b1);
        end
        if (vif.txe_tvalid && vif.txe_tready && vif.txe_tlast || vif.txp_tvalid && vif.txp_tready && vif.txp_tlast)
          tx_beat = 0;
      end

      // a beat is handed on only at an edge with tvalid and tready both high
      take = vif.rx_tvalid === 1'b1 && vif.rx_tready === 1'b1;
      if (f != null) begin
        if (take) begin
          if (beat == 0) begin
            f.start_time = $realtime;
            f.start_ptp  = ptp.at(cycle_start);
            f.send_seq   = send_seq++;
          end
          beat++;
          if (cut_rx_beat > 0 && beat == cut_rx_beat) cut_now = 1;
          if (beat == beats) begin
            owed += (f.len() - 8 * (beats - 1)) + 20;
            f.end_time = $realtime;
            f.delivered = f.len();
            f.sent = 1;
            f = null;
            idle = (idle_max > idle_min) ? $urandom_range(idle_max, idle_min) : idle_min;
          end else begin
            owed += 8;
          end
        end else if (in_reset && !(keep_offering && beat == 0) || beat > 0 && !vif.rx_tready) begin
          // the MAC loses a frame it cannot deliver
          if (beat > 0) cut_frames++;
          f.aborted = 1;
          f.delivered = 8 * beat;
          f.sent = 1;
          f.end_time = $realtime;
          if (beat == 0) f.start_time = $realtime;
          f = null;
        end
      end
      owed = (owed > 8) ? owed - 8 : 0;

      if (cut_now) begin
        cut_now = 0;
        start_cut();
        owed = 0;
      end

      if (f == null && !in_reset && owed <= 4) begin
        if (idle > 0) idle--;
        else begin
          int k = pick();
          if (k >= 0) begin
            f = pending[k];
            pending.delete(k);
            record.push_back(f);
            beat  = 0;
            beats = (f.len() + 7) / 8;
            if (cut_rx_first) start_cut();
          end
        end
      end

      mid_frame = (f != null && beat > 0);
      on_line = (f != null);
      if (f != null && (!in_reset || keep_offering)) begin
        bit [63:0] word;
        bit [ 7:0] keep;
        word = 0;
        keep = 0;
        for (int b = 0; b < 8; b++) begin
          if (8 * beat + b < f.len()) begin
            word[8*b+:8] = f.data[8*beat+b];
            keep[b] = 1;
          end
        end
        vif.rx_tvalid <= 1;
        vif.rx_tdata  <= word;
        vif.rx_tkeep  <= keep;
        vif.rx_tlast  <= (beat == beats - 1);
        vif.rx_tuser  <= {f.express, (beat == beats - 1) ? f.mac_error : 1'b0};
      end else begin
        vif.rx_tvalid <= 0;
        vif.rx_tlast  <= 0;
        vif.rx_tuser  <= 0;
      end

      if (cut_tx_first && !in_reset) begin
        @(negedge vif.clk);
        if (tx_beat == 0 && !vif.core_rst) begin
          if (vif.txe_tvalid === 1'b1 && vif.txe_tready === 1'b1) begin
            cut_channel = 0;
            start_cut();
          end else if (vif.txp_tvalid === 1'b1 && vif.txp_tready === 1'b1) begin
            cut_channel = 1;
            start_cut();
          end
        end
      end
    end
  endtask
endclass
