class alk_capture;
  int port;
  int channel;
  byte unsigned data[];
  realtime first_time;
  real first_ptp;
  int fragments;

  // ideal time at the end of the cycle of the last beat, and of each fragment on the line
  real last_ptp;
  real frag_start[$];
  real frag_end[$];

  // ideal time at the start of the cycle in which the first beat was first offered
  real offered_ptp;
endclass

// a MAC control frame sent for a change of pfc_req
class alk_control_frame;
  real change_ptp;
  real start_ptp;
  bit [7:0] value;
endclass

class alk_hold_change;
  real ptp;
  bit value;
endclass

class alk_mac_tx;
  virtual alk_mac_if vif;
  int port;
  alk_ptp_model ptp;

  alk_capture frames[$];
  int errors;
  bit unknown_seen;
  int partial_dropped;

  // tx_hold as the MAC saw it
  alk_hold_change hold_log[$];
  bit hold_seen;

  // time stamps refer to the edge that began the cycle of the first beat
  realtime last_edge;
  realtime cycle_start;

  // link control from the test
  bit stopped;
  bit mid_frame;
  bit preempt_enable;

  // control frames: waiting in the order of their changes, and sent
  bit [7:0] pfc_seen;
  bit pfc_known;
  alk_control_frame control_wait[$];
  alk_control_frame controls[$];
  int control_cycle;

  // idle cycles between frames: gaps of three with a first beat waiting (the rule's worst case)
  int idle_run;
  int worst_gaps;

  // line occupancy in bytes of line time, counted from window_start
  realtime window_start;
  realtime window_end;
  longint line_bytes;

  typedef enum int {
    LINE_IDLE,
    LINE_EXPRESS,
    LINE_PREEMPT
  } line_state_e;

  function new(virtual alk_mac_if vif, int port, alk_ptp_model ptp);
    this.vif = vif;
    this.port = port;
    this.ptp = ptp;
    window_start = 0;
    window_end = 0;
  endfunction

  function void count_line(int bytes);
    if ($realtime >= window_start && (window_end == 0 || $realtime < window_end)) line_bytes += bytes;
  endfunction

  task run();
    byte unsigned express_bytes[$];
    byte unsigned preempt_bytes[$];
    alk_capture express_frame;
    alk_capture preempt_frame;
    line_state_e line;
    bit preempt_open;
    int fragment_bytes;
    int owed;
    bit rst_prev;
    bit express_offered;
    bit preempt_offered;
    real express_offer_ptp;
    real preempt_offer_ptp;

    vif.txe_tready <= 0;
    vif.txp_tready <= 0;
    line = LINE_IDLE;
    preempt_open = 0;
    owed = 0;
    forever begin
      cycle_start = last_edge;
      @(posedge vif.clk);
      last_edge = $realtime;

      // reset drops whatever was in progress
      if (vif.rst || vif.core_rst) begin
        if (express_frame != null || preempt_frame != null) partial_dropped++;
        express_frame = null;
        preempt_frame = null;
        express_bytes.delete();
        preempt_bytes.delete();
        line = LINE_IDLE;
        preempt_open = 0;
        owed = 0;
        control_wait.delete();
        control_cycle = 0;
        pfc_known = 0;
        express_offered = 0;
        preempt_offered = 0;
        idle_run = 0;
        if ((vif.rst === 1'b1 || rst_prev) && (vif.txe_tvalid === 1'b1 || vif.txp_tvalid === 1'b1)) begin
          if (!rst_prev)
            $error("tx port %0d: valid in the first cycle of its reset (express %b, preemptable %b)", port,
                   vif.txe_tvalid, vif.txp_tvalid);
          else $error("tx port %0d: valid in reset (express %b, preemptable %b)", port, vif.txe_tvalid, vif.txp_tvalid);
          errors++;
        end
        rst_prev = vif.rst;
        vif.txe_tready <= 0;
        vif.txp_tready <= 0;
        continue;
      end
      rst_prev = 0;
      if (vif.tx_hold !== hold_seen && !$isunknown(vif.tx_hold)) begin
        alk_hold_change h = new();
        h.ptp = ptp.at(cycle_start);
        h.value = vif.tx_hold;
        hold_log.push_back(h);
        hold_seen = vif.tx_hold;
      end
      if ($isunknown({vif.txe_tvalid, vif.txp_tvalid, vif.tx_hold, vif.pfc_req}) && !unknown_seen) begin
        $error("tx port %0d: unknown valid, hold or pause request outside reset", port);
        unknown_seen = 1;
        errors++;
      end

      // no underrun once a frame has started
      if (express_frame != null && !vif.txe_tvalid) begin
        $error("tx port %0d: express valid dropped inside a frame", port);
        errors++;
      end
      if (preempt_frame != null && !vif.txp_tvalid) begin
        $error("tx port %0d: preemptable valid dropped inside a frame", port);
        errors++;
      end

      // first cycle in which each channel offered its next frame
      if (vif.txe_tvalid === 1'b1 && express_frame == null && !express_offered) begin
        express_offered = 1;
        express_offer_ptp = ptp.at(cycle_start);
      end
      if (vif.txp_tvalid === 1'b1 && preempt_frame == null && !preempt_offered) begin
        preempt_offered = 1;
        preempt_offer_ptp = ptp.at(cycle_start);
      end

      // idle cycles of the line, and whether the three-cycle gap delayed a waiting frame
      if (line == LINE_IDLE && control_cycle == 0 && !(vif.txe_tvalid && vif.txe_tready) &&
          !(vif.txp_tvalid && vif.txp_tready))
        idle_run++;
      else begin
        if (idle_run == 3 && (express_offered && express_offer_ptp < ptp.at(cycle_start) - 1.0 ||
                              preempt_offered && preempt_offer_ptp < ptp.at(cycle_start) - 1.0))
          worst_gaps++;
        idle_run = 0;
      end

      // control frame on the line: a 64-byte frame, eight cycles of data and then the gap
      if (control_cycle > 0) begin
        int bytes = (control_cycle == 1 ? 8 : 0) + (control_cycle == 8 ? 8 + 12 : 8);
        owed += bytes;
        count_line(bytes);
        control_cycle = (control_cycle == 8) ? 0 : control_cycle + 1;
      end

      // express beat
      if (vif.txe_tvalid && vif.txe_tready) begin
        if (express_frame == null) begin
          express_frame = new();
          express_frame.offered_ptp = express_offer_ptp;
          express_offered = 0;
          express_frame.port = port;
          express_frame.channel = 0;
          express_frame.first_time = $realtime;
          express_frame.first_ptp = ptp.at(cycle_start);
          express_frame.fragments = 1;
          express_frame.frag_start.push_back(express_frame.first_ptp);
          owed += 8;
          count_line(8);
        end
        for (int b = 0; b < 8; b++) if (vif.txe_tkeep[b]) express_bytes.push_back(vif.txe_tdata[8*b+:8]);
        owed += vif.txe_tlast ? $countones(vif.txe_tkeep) + 12 : 8;
        count_line(vif.txe_tlast ? $countones(vif.txe_tkeep) + 12 : 8);
        line = LINE_EXPRESS;
        if (vif.txe_tlast) begin
          express_frame.last_ptp = ptp.at(last_edge);
          express_frame.frag_end.push_back(express_frame.last_ptp);
          express_frame.data = new[express_bytes.size()];
          foreach (express_bytes[i]) express_frame.data[i] = express_bytes[i];
          frames.push_back(express_frame);
          express_frame = null;
          express_bytes.delete();
          line = LINE_IDLE;
        end
      end

      // preemptable beat
      if (vif.txp_tvalid && vif.txp_tready) begin
        if (preempt_frame == null) begin
          preempt_frame = new();
          preempt_frame.offered_ptp = preempt_offer_ptp;
          preempt_offered = 0;
          preempt_frame.port = port;
          preempt_frame.channel = 1;
          preempt_frame.first_time = $realtime;
          preempt_frame.first_ptp = ptp.at(cycle_start);
          preempt_frame.fragments = 1;
          preempt_frame.frag_start.push_back(preempt_frame.first_ptp);
          owed += 8;
          count_line(8);
          fragment_bytes = 0;
        end else if (!preempt_open) begin
          // continuation fragment: preamble with SMD-C
          preempt_frame.fragments++;
          preempt_frame.frag_start.push_back(ptp.at(cycle_start));
          owed += 8;
          count_line(8);
          fragment_bytes = 0;
        end
        preempt_open = 1;
        for (int b = 0; b < 8; b++) if (vif.txp_tkeep[b]) preempt_bytes.push_back(vif.txp_tdata[8*b+:8]);
        fragment_bytes += 8;
        owed += vif.txp_tlast ? $countones(vif.txp_tkeep) + 12 : 8;
        count_line(vif.txp_tlast ? $countones(vif.txp_tkeep) + 12 : 8);
        line = LINE_PREEMPT;
        if (vif.txp_tlast) begin
          preempt_frame.last_ptp = ptp.at(last_edge);
          preempt_frame.frag_end.push_back(preempt_frame.last_ptp);
          preempt_frame.data = new[preempt_bytes.size()];
          foreach (preempt_bytes[i]) preempt_frame.data[i] = preempt_bytes[i];
          frames.push_back(preempt_frame);
          preempt_frame = null;
          preempt_bytes.delete();
          preempt_open = 0;
          line = LINE_IDLE;
        end
      end
      if (vif.txe_tvalid && vif.txe_tready && vif.txp_tvalid && vif.txp_tready) begin
        $error("tx port %0d: both channels moved in one cycle", port);
        errors++;
      end

      // preempt at an 8 byte boundary once the fragment holds 64 bytes, paying mCRC and IFG
      if (line == LINE_PREEMPT && preempt_enable && fragment_bytes >= 64 &&
          (vif.txe_tvalid || vif.tx_hold)) begin
        owed += 4 + 12;
        count_line(4 + 12);
        preempt_frame.frag_end.push_back(ptp.at(last_edge));
        preempt_open = 0;
        line = LINE_IDLE;
      end

      owed = (owed > 8) ? owed - 8 : 0;

      // each change of pfc_req queues one control frame with the new value
      if (!$isunknown(vif.pfc_req)) begin
        if (pfc_known && vif.pfc_req != pfc_seen) begin
          alk_control_frame c = new();
          c.change_ptp = ptp.at(cycle_start);
          c.value = vif.pfc_req;
          control_wait.push_back(c);
        end
        pfc_seen  = vif.pfc_req;
        pfc_known = 1;
      end

      mid_frame = (express_frame != null || preempt_frame != null);

      // A waiting control frame starts once no fragment is on the line, also between the fragments of a
      // preempted frame. It goes ahead of every frame not yet accepted and of the rest of a preempted
      // one, and never preempts.
      if (line == LINE_IDLE && control_cycle == 0 && owed <= 4 && control_wait.size() > 0) begin
        alk_control_frame c = control_wait.pop_front();
        c.start_ptp = ptp.at(last_edge);
        controls.push_back(c);
        control_cycle = 1;
      end

      // grant the line for the next cycle
      if (line == LINE_EXPRESS) begin
        vif.txe_tready <= 1;
        vif.txp_tready <= 0;
      end else if (line == LINE_PREEMPT) begin
        vif.txe_tready <= 0;
        vif.txp_tready <= 1;
      end else if (control_cycle > 0 || owed > 4 || stopped) begin
        vif.txe_tready <= 0;
        vif.txp_tready <= 0;
      end else if (vif.txe_tvalid || preempt_frame == null && !vif.txp_tvalid) begin
        vif.txe_tready <= 1;
        vif.txp_tready <= 0;
      end else if (!vif.tx_hold || !preempt_enable) begin
        vif.txe_tready <= 0;
        vif.txp_tready <= 1;
      end else begin
        // a held merge sublayer keeps the idle line open to express frames
        vif.txe_tready <= 1;
        vif.txp_tready <= 0;
      end
    end
  endtask
endclass
