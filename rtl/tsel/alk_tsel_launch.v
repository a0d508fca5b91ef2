`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_launch (
    input  wire                                           clk,
    input  wire                                           rst,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the fields below are defined for the MAC domain
    input  wire [                      `ALK_MACCFG_W-1:0] mac_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                           mac_time_valid,
    input  wire                                           cfg_ready,
    input  wire                                           guard_skip,
    input  wire [                 2*`ALK_TS_MC_CBS_W-1:0] shaper_cfg,
    input  wire [                   `ALK_NUM_CLASSES-1:0] pause_req,
    output wire [                   `ALK_NUM_CLASSES-1:0] pfc_req,
    input  wire [                   `ALK_NUM_CLASSES-1:0] gate_state,
    input  wire                                           gate_ready,
    input  wire                                           tx_hold,
    input  wire [                   `ALK_NUM_CLASSES-1:0] close_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] close_in,
    input  wire [                   `ALK_NUM_CLASSES-1:0] close_held,
    input  wire [                   `ALK_NUM_CLASSES-1:0] open_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] open_in,
    input  wire                                           step_valid,
    input  wire [                 `ALK_TS_TIME_SAT_W-1:0] step_in,
    input  wire [                  `ALK_TS_ELAPSED_W-1:0] elapsed,
    input  wire                                           time_jump,
    input  wire                                           status_valid,
    input  wire [  4+`ALK_NUM_CLASSES*(`ALK_LEN_W+1)-1:0] status_data,
    output wire                                           fetch_valid,
    input  wire                                           fetch_ready,
    output wire [                         `ALK_CLASS_W:0] fetch_data,
    output wire [                                    1:0] launch,
    output wire [                       2*`ALK_LEN_W-1:0] launch_len,
    output wire [                                    1:0] flush,
    output wire [                                    3:0] flush_frames,
    input  wire [                                    1:0] chan_head_ready,
    input  wire [                                    1:0] chan_frame_done,
    input  wire [                                    1:0] chan_busy,
    input  wire [                                    1:0] chan_first_waiting,
    output wire                                           hold_evt_valid,
    input  wire                                           hold_evt_ready,
    output wire [                       `ALK_CLASS_W-1:0] hold_evt_class,
    output wire [                                    7:0] flush_count,
    output wire [                                    2:0] forced_count,
    output wire [                                    1:0] credit_negative
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam SW = `ALK_TS_TIME_SAT_W;
  localparam SHW = `ALK_TS_MC_CBS_W;
  localparam DW = `ALK_TS_DURATION_W;
  localparam BW = 11;
  localparam XW = `ALK_TS_CONTROL_W;
  localparam QUEUE_MAX = 2;
  // fetches and flushes not yet reflected in the status are counted mod 16, so at most 14
  localparam [3:0] WINDOW_MAX = 4'd14;
  // obuf reads one frame per channel at a time and takes fetches in order, so a channel fetches
  // ahead only while everything it holds fits in its 32-beat queue, or a blocked fetch would
  // hold back the other channel's
  localparam [BW-1:0] AHEAD_LIMIT = 11'd32;
  localparam [BW-1:0] FETCH_LEAD = `ALK_TS_FETCH_LEAD;
  localparam [XW-1:0] CONTROL = `ALK_TS_CONTROL_CYCLES;
  localparam [DW-1:0] FRAGMENT = `ALK_TS_FRAGMENT_CYCLES;
  localparam [BW-1:0] CONTROL_SPAN = `ALK_TS_CONTROL_SPAN;

  // latest head status, with the guard term 32 * D + 55 of each head frame
  reg                         status_seen_reg;
  reg  [              NC-1:0] head_valid_reg;
  reg  [           NC*LW-1:0] head_len_reg;
  reg  [                 3:0] head_count_reg;
  reg  [NC*`ALK_TS_NEED_W-1:0] head_need_reg;

  // own fetches
  reg  [                 3:0] fetch_count_reg;
  reg  [              NC-1:0] class_pend_reg;
  reg  [            NC*4-1:0] class_last_reg;
  reg  [              NC-1:0] class_chan_reg;
  reg  [            NC*2-1:0] inflight_reg;
  reg                         turn_reg;
  reg                         flush_busy_reg;
  reg  [                 7:0] flush_count_reg;

  // MAC control frames still ahead on the line
  reg  [              XW-1:0] control_reg;
  reg  [                 3:0] hold_idle_reg;

  // hold events, one per frame that waits for its gate or the guard band
  reg  [              NC-1:0] hold_seen_reg;
  reg  [              NC-1:0] hold_pend_reg;

  wire                        enable;
  wire [                 3:0] window;
  wire [              NC-1:0] stale;
  wire [              NC-1:0] known;
  wire [              NC-1:0] waiting;
  wire [              NC-1:0] wanted_chan;
  wire [              NC-1:0] prefetch;
  wire [              NC-1:0] skip;
  wire [              NC-1:0] shaped;
  wire [              NC-1:0] credit_ok;
  wire [              NC-1:0] queued_class;
  wire [              NC-1:0] sending_class;
  wire [              CW-1:0] pick_class       [0:1];
  wire [                 1:0] want;
  wire [              NC-1:0] fetch_fit        [0:1];
  wire [                 1:0] start;
  wire [                 1:0] fail;
  wire [                 1:0] fetch_go;
  wire [                 1:0] flush_go;
  wire                        fetch_chan;
  wire [              CW-1:0] fetch_class;
  wire [              LW-1:0] fetch_len;
  wire [              BW-1:0] backlog          [0:1];
  wire [              DW-1:0] head_duration    [0:1];
  wire [              CW-1:0] head_class       [0:1];
  wire [              XW-1:0] start_delay      [0:1];

  // channel queues
  wire [                 1:0] queue_count      [0:1];
  wire [              DW-1:0] next_duration    [0:1];
  wire [              CW-1:0] next_class       [0:1];
  wire [              DW-1:0] remaining        [0:1];
  wire [              NC-1:0] queued_chan      [0:1];
  wire [              NC-1:0] sending_chan     [0:1];
  wire [              CW-1:0] current_class    [0:1];

  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_queue
      alk_tsel_queue u_queue (
          .clk          (clk),
          .rst          (rst),
          .push         (fetch_go[ch]),
          .push_class   (fetch_class),
          .push_len     (fetch_len),
          .start        (start[ch]),
          .start_delay  (start_delay[ch]),
          .flush        (flush_go[ch]),
          .count        (queue_count[ch]),
          .head_class   (head_class[ch]),
          .head_duration(head_duration[ch]),
          .next_duration(next_duration[ch]),
          .next_class   (next_class[ch]),
          .flush_frames (flush_frames[ch*2+:2]),
          .queued_class (queued_chan[ch]),
          .sending_class(sending_chan[ch]),
          .remaining    (remaining[ch]),
          .current_class(current_class[ch]),
          .launch       (launch[ch]),
          .launch_len   (launch_len[ch*LW+:LW])
      );

      assign backlog[ch] = {{(BW - DW) {1'b0}}, remaining[ch]}
          + ((ch == 0) ? {{(BW - XW) {1'b0}}, control_reg} : {BW{1'b0}})
          + ((queue_count[ch] != 2'd0) ? {{(BW - DW) {1'b0}}, head_duration[ch]} : {BW{1'b0}})
          + ((queue_count[ch] == 2'd2) ? {{(BW - DW) {1'b0}}, next_duration[ch]} : {BW{1'b0}});
    end
  endgenerate

  assign queued_class  = queued_chan[0] | queued_chan[1];
  assign sending_class = sending_chan[0] | sending_chan[1];

  // guard band: a frame of D cycles fits when 5 * (C - R) > 32 * (B + D) + 55 for the close C,
  // the replica R of this cycle and the cycles B ahead of it. close_in is C less the replica of
  // two cycles before, so the elapsed ns are taken off here.
  localparam GW = 19;
  localparam NW = `ALK_TS_NEED_W;

  wire signed [GW-1:0] margin     [0:NC-1];
  wire        [GW-2:0] elapsed_5 = {{(GW - 1 - `ALK_TS_ELAPSED_W - 2) {1'b0}}, elapsed, 2'b00}
      + {{(GW - 1 - `ALK_TS_ELAPSED_W) {1'b0}}, elapsed};

  function automatic [GW-2:0] scaled_5(input [SW-1:0] left);
    begin
      scaled_5 = {{(GW - 1 - SW - 2) {1'b0}}, left, 2'b00} + {{(GW - 1 - SW) {1'b0}}, left};
    end
  endfunction

`include "alk_tsel_duration.vh"

  function automatic [NW-1:0] need_of(input [DW-1:0] cycles);
    begin
      need_of = {{(NW - DW - 5) {1'b0}}, cycles, 5'd0} + `ALK_TS_GUARD_FIFTHS;
    end
  endfunction

  // true when the cycles ahead, scaled by 32, plus the elapsed ns leave the margin positive
  function automatic clears(input signed [GW-1:0] room, input [BW-1:0] ahead,
                            input [GW-2:0] elapsed_fifths);
    reg [GW-2:0] used;
    begin
      used   = {{(GW - 1 - BW - 5) {1'b0}}, ahead, 5'd0} + elapsed_fifths;
      clears = room > $signed({1'b0, used});
    end
  endfunction

  // A frame fetched ahead is decided in the cycle its opening O is applied, the first with
  // R + 16 >= O, so at an R between O - 16 and O - 10. It is fetched when it fits at O - 16, so that
  // no frame that fits in its deciding cycle is left out, and a frame is fetched behind it only when
  // it fits at O - 10. open_room is 5 * (C - O) - (32 * D + 55) for the close C after the opening.
  localparam signed [GW-1:0] OPEN_EARLY = 80;
  localparam signed [GW-1:0] OPEN_LATE = 50;
  localparam signed [GW-1:0] CYCLE_FIFTHS = 32;

  wire signed [GW-1:0] open_room  [0:NC-1];

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_margin
      assign margin[c] = $signed({1'b0, scaled_5(close_in[c*SW+:SW])})
          - $signed({{(GW - NW) {1'b0}}, head_need_reg[c*NW+:NW]});
      assign open_room[c] = margin[c] - $signed({1'b0, scaled_5(open_in[c*SW+:SW])});
    end
  endgenerate

  // a class whose next opening is this close is fetched ahead for it
  wire [SW:0] prefetch_limit = `ALK_TS_PREFETCH_NS + {{(SW + 1 - `ALK_TS_ELAPSED_W) {1'b0}}, elapsed};

  assign enable = mac_cfg[`ALK_MACCFG_DELIVERED] && mac_cfg[`ALK_MACCFG_TX_EN] && mac_time_valid
      && cfg_ready && gate_ready && !time_jump;
  assign window = fetch_count_reg - head_count_reg;

  // classes flushed from the preemptable channel behind the express frames
  reg [NC-1:0] express_block_reg;

  // shapers
  wire [1:0] shaper_allowed;
  wire [1:0] shaper_negative;
  wire [1:0] shaper_on;
  wire [CW-1:0] shaper_class[0:1];

  genvar s;
  generate
    for (s = 0; s < 2; s = s + 1) begin : g_shaper
      wire [SHW-1:0] shaper = shaper_cfg[s*SHW+:SHW];

      assign shaper_on[s] = shaper[`ALK_TS_SH_ENABLE];
      assign shaper_class[s] = shaper[`ALK_TS_SH_CLASS];

      alk_tsel_cbs u_cbs (
          .clk       (clk),
          .rst       (rst),
          .enable    (shaper_on[s]),
          .idle_slope(shaper[`ALK_TS_SH_IDLE]),
          .send_slope(shaper[`ALK_TS_SH_SEND]),
          .hi_credit (shaper[`ALK_TS_SH_HI]),
          .lo_credit (shaper[`ALK_TS_SH_LO]),
          .sending   (sending_class[shaper_class[s]]),
          .waiting   (waiting[shaper_class[s]] || queued_class[shaper_class[s]]),
          .gate_open (gate_state[shaper_class[s]]),
          .allowed   (shaper_allowed[s]),
          .negative  (shaper_negative[s])
      );
    end
  endgenerate

  assign credit_negative = shaper_negative;

  // per class: status, gate timing, shaping
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire [3:0] behind = class_last_reg[c*4+:4] - head_count_reg;
      wire on_0 = shaper_on[0] && (shaper_class[0] == c);
      wire on_1 = shaper_on[1] && (shaper_class[1] == c);

      assign stale[c] = class_pend_reg[c] && (behind < window);
      assign known[c] = status_seen_reg && !stale[c];
      assign waiting[c] = known[c] && head_valid_reg[c];
      assign wanted_chan[c] = mac_cfg[`ALK_MACCFG_PREEMPT_EN] && mac_cfg[1+c];

      assign prefetch[c] = !gate_state[c] && open_valid[c]
          && ({1'b0, open_in[c*SW+:SW]} <= prefetch_limit);

      // a preemptable frame may overrun its close when the MAC is held from the close on
      assign skip[c] = guard_skip && class_chan_reg[c] && mac_cfg[`ALK_MACCFG_PREEMPT_EN]
          && close_valid[c] && close_held[c];

      assign shaped[c] = on_0 || on_1;
      assign credit_ok[c] = (!on_0 || shaper_allowed[0]) && (!on_1 || shaper_allowed[1]);
    end
  endgenerate

  // Express frames fetched for an opening at or after the close of the preemptable head frame cannot
  // preempt it, so its checks leave them out. Counting them would return a frame that still fits.
  // Both checks are made and the gate state picks one at the end, because it comes late.
  wire [CW-1:0] express_class = head_class[0];
  wire [CW-1:0] preempt_class = head_class[1];
  wire express_later = (queue_count[0] != 2'd0) && !gate_state[express_class]
      && open_valid[express_class] && close_valid[preempt_class]
      && (open_in[express_class*SW+:SW] >= close_in[preempt_class*SW+:SW]);
  wire [BW-1:0] express_line = {{(BW - DW) {1'b0}}, remaining[0]}
      + {{(BW - XW) {1'b0}}, control_reg};

  // a pause request release takes its cycle, and a forced one stops every decision until it goes
  wire       launch_block;
  wire [1:0] chan_room;

  // selection and launch per channel
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_chan
      reg              found;
      reg     [CW-1:0] best;
      reg     [NC-1:0] candidate;
      reg     [NC-1:0] fit;
      reg     [NC-1:0] window_fit;
      reg     [NC-1:0] behind_fit;
      integer          k;

      // express frames preempt a preemptable frame on the wire, so they lengthen its channel's
      // backlog; a control frame goes ahead of a preemptable frame not yet on the wire
      wire    [BW-1:0] ahead = (ch == 0) ? backlog[0]
          : backlog[1] + (chan_busy[1] ? backlog[0] : {{(BW - XW) {1'b0}}, control_reg});
      // The first beats of a frame reach the channel some cycles after its fetch. Behind a longer
      // backlog the fetch keeps one cycle in hand, because R is rounded to whole ns and a frame
      // that fitted by less could fail a later check and be flushed.
      wire    [BW-1:0] fetch_after = (ahead < FETCH_LEAD) ? FETCH_LEAD : ahead + 1'b1;

      // head frame waiting for its own opening
      wire    [CW-1:0] hc = head_class[ch];
      wire signed [GW-1:0] head_margin = $signed({1'b0, scaled_5(close_in[hc*SW+:SW])})
          - $signed({{(GW - NW) {1'b0}}, need_of(head_duration[ch])});
      wire closes = close_valid[hc];
      wire head_waits = (queue_count[ch] != 2'd0) && !gate_state[hc];
      wire signed [GW-1:0] head_open_room = head_margin
          - $signed({1'b0, scaled_5(open_in[hc*SW+:SW])});

      // the frame behind it is decided D cycles after O - 10 and keeps one cycle in hand
      wire head_sure = prefetch[hc] && (!closes || skip[hc] || (head_open_room + OPEN_LATE > 0));
      wire signed [GW-1:0] head_end = $signed({1'b0, scaled_5(open_in[hc*SW+:SW])})
          + $signed({{(GW - DW - 5) {1'b0}}, head_duration[ch], 5'd0}) + CYCLE_FIFTHS - OPEN_LATE;

      // strict priority over the classes that may send: the highest one that may have a frame
      // decides, and an unknown status makes the channel wait rather than send a lower class first
      always @(*) begin
        found = 1'b0;
        best  = {CW{1'b0}};
        for (k = NC - 1; k >= 0; k = k - 1) begin
          fit[k] = !close_valid[k] || clears(margin[k], fetch_after, elapsed_5);
          // fetched ahead: fit in its own window too, and behind a head frame waiting for its opening
          window_fit[k] = !close_valid[k] || (open_room[k] + OPEN_EARLY > 0);
          behind_fit[k] = !head_waits
              || (head_sure && (!close_valid[k] || skip[k] || (margin[k] > head_end)));
          candidate[k] = (class_chan_reg[k] == ch) && (wanted_chan[k] == ch)
              && !((ch == 1) && express_block_reg[k])
              && (!shaped[k] || (credit_ok[k] && inflight_reg[k*2+:2] == 2'd0))
              && ((gate_state[k] && (fit[k] || skip[k]))
                  || (prefetch[k] && ((fit[k] && window_fit[k]) || skip[k])))
              && behind_fit[k];
          if (!found && candidate[k] && (!known[k] || head_valid_reg[k])) begin
            found = 1'b1;
            best  = k[CW-1:0];
          end
        end
      end

      assign pick_class[ch] = best;
      assign fetch_fit[ch] = fit;
      assign want[ch] = found && waiting[best] && enable && (queue_count[ch] < QUEUE_MAX)
          && (backlog[ch] <= AHEAD_LIMIT);

      // final check of the head frame, from this cycle
      wire head_fits = !closes || skip[hc] || clears(head_margin,
          (ch == 0) ? {{(BW - XW) {1'b0}}, control_reg} : {BW{1'b0}}, elapsed_5);
      wire gate_ok = gate_state[hc] && head_fits;
      wire queued = (queue_count[ch] != 2'd0) && enable && !launch[ch];
      wire free = !chan_busy[ch] || chan_frame_done[ch];
      wire ready_to_go = queued && free;

      // A frame that can no longer end before its close after everything ahead of it on the line
      // is flushed at once, even behind a frame still on the wire, so that a class queued behind it
      // can meet its window. obuf sends the beats of every flushed frame, so this waits until the
      // frame's first beats are in the channel. A frame of the same class behind it goes with it.
      wire [BW-1:0] ahead_of_head = {{(BW - DW) {1'b0}}, remaining[ch]}
          + ((ch == 0) ? {{(BW - XW) {1'b0}}, control_reg} : backlog[0]);
      wire [BW-1:0] ahead_of_line = {{(BW - DW) {1'b0}}, remaining[ch]} + express_line;
      wire clears_ahead = (ch == 1) && express_later ? clears(head_margin, ahead_of_line, elapsed_5)
          : clears(head_margin, ahead_of_head, elapsed_5);
      wire late = !gate_state[hc] || !(skip[hc] || !closes || clears_ahead);

      // fetched frames must keep their final check behind one more control frame; a frame fetched
      // ahead of its opening is left to the opening test
      wire [BW-1:0] head_after = ahead_of_head + CONTROL_SPAN;
      wire head_room = (queue_count[ch] == 2'd0) || !gate_state[hc] || !closes || skip[hc]
          || clears(head_margin, head_after, elapsed_5);
      wire [CW-1:0] second_class = next_class[ch];
      wire signed [GW-1:0] next_margin = $signed({1'b0, scaled_5(close_in[second_class*SW+:SW])})
          - $signed({{(GW - NW) {1'b0}}, need_of(next_duration[ch])});
      wire next_room = (queue_count[ch] != 2'd2) || !gate_state[second_class]
          || !close_valid[second_class] || skip[second_class]
          || clears(next_margin, head_after + {{(BW - DW) {1'b0}}, head_duration[ch]}, elapsed_5);

      assign chan_room[ch] = head_room && next_room;

      wire busy_fail = queued && !free && chan_head_ready[ch] && !prefetch[hc] && late;

      if (ch == 0) begin : g_express
        assign start[ch] = ready_to_go && chan_head_ready[ch] && gate_ok && credit_ok[hc]
            && !launch_block;
        assign fail[ch]  = (ready_to_go && !gate_ok && !prefetch[hc]) || busy_fail;
      end else begin : g_preempt
        // the MAC sends express frames first, so a preemptable frame must also fit after the
        // express frames on the wire and fetched, and it waits while the MAC is held
        wire express_known = !chan_busy[0] || (remaining[0] != {DW{1'b0}});
        wire after_express = !closes || skip[hc] || (express_later
            ? clears(head_margin, express_line, elapsed_5) : clears(head_margin, backlog[0], elapsed_5));
        wire held = tx_hold && mac_cfg[`ALK_MACCFG_PREEMPT_EN];

        assign start[ch] = ready_to_go && chan_head_ready[ch] && gate_ok && credit_ok[hc]
            && express_known && after_express && !held && !launch_block;
        // a frame that cannot end before its close after the express frames is flushed at once,
        // not when they end, so it does not hold back a frame of another class whose window opens
        // meanwhile
        assign fail[ch] = (ready_to_go && !prefetch[hc] && !(gate_state[hc] && after_express))
            || busy_fail;
      end
    end
  endgenerate

  // one fetch per cycle, the channels take turns when both want one; a failed head frame stops
  // fetching until its channel is flushed
  wire fetch_block = flush_busy_reg || (fail != 2'b00);

  assign fetch_chan = (want == 2'b11) ? turn_reg : want[1];
  assign fetch_go = (status_seen_reg && (window < WINDOW_MAX) && fetch_ready && (want != 2'b00)
      && !fetch_block && !launch_block) ? (fetch_chan ? 2'b10 : 2'b01) : 2'b00;
  assign fetch_class = pick_class[fetch_chan];
  assign fetch_len = head_len_reg[fetch_class*LW+:LW];
  assign fetch_valid = |fetch_go;
  assign fetch_data = {fetch_chan, fetch_class};

  // flush: only with every earlier fetch taken by obuf, so the flush reaches it after them
  assign flush_go[0] = fail[0] && !flush_busy_reg && (window == 4'd0);
  assign flush_go[1] = fail[1] && !fail[0] && !flush_busy_reg && (window == 4'd0);
  assign flush = flush_go;

  // status intake
  integer n;

  always @(posedge clk) begin
    if (rst) begin
      status_seen_reg <= 1'b0;
      head_valid_reg  <= {NC{1'b0}};
      head_count_reg  <= 4'd0;
    end else if (status_valid) begin
      status_seen_reg <= 1'b1;
      head_count_reg  <= status_data[4+NC*(LW+1)-1-:4];
      head_valid_reg  <= status_data[NC*LW+:NC];
    end
  end

  always @(posedge clk) begin
    if (status_valid) begin
      head_len_reg <= status_data[NC*LW-1:0];
      for (n = 0; n < NC; n = n + 1) begin
        head_need_reg[n*NW+:NW] <= need_of(frame_duration(status_data[n*LW+:LW]));
      end
    end
  end

  // pause request release
  wire held_line = tx_hold && mac_cfg[`ALK_MACCFG_PREEMPT_EN];
  wire [DW-1:0] preempt_line = (held_line && (remaining[1] > FRAGMENT)) ? FRAGMENT : remaining[1];
  wire [BW-1:0] line_ahead = {{(BW - DW) {1'b0}}, remaining[0]} + {{(BW - XW) {1'b0}}, control_reg}
      + {{(BW - DW) {1'b0}}, preempt_line};
  wire release_now;
  wire forced_wait;
  wire          port_ready = mac_cfg[`ALK_MACCFG_DELIVERED] && mac_cfg[`ALK_MACCFG_TX_EN]
      && mac_time_valid && cfg_ready && gate_ready;

  alk_tsel_control u_control (
      .clk           (clk),
      .rst           (rst),
      .ready         (port_ready),
      .pause_req     (pause_req),
      .pfc_req       (pfc_req),
      .fetch         (fetch_valid),
      .first_waiting (chan_first_waiting),
      .preempt_launch(launch[1]),
      .held          (held_line),
      .ahead         (line_ahead),
      .fetched_room  (chan_room == 2'b11),
      .gate_state    (gate_state),
      .close_valid   (close_valid),
      .close_in      (close_in),
      .open_valid    (open_valid),
      .open_in       (open_in),
      .step_valid    (step_valid),
      .step_in       (step_in),
      .elapsed       (elapsed),
      .release_now   (release_now),
      .forced_wait   (forced_wait),
      .forced_count  (forced_count)
  );

  assign launch_block = release_now || forced_wait;

  // Control frames: each release puts one ahead of every frame not yet on the line, counted on the
  // release edge, so a decision in the next cycle already sees it. A frame that starts takes the
  // control frames still counted into its own time on the line, since they go just before it. With
  // nothing started they run down once neither channel has a frame on the line, or once the MAC
  // has been held for a fragment with the express line idle, as the control frame then goes
  // between the fragments.
  wire control_idle = (hold_idle_reg == FRAGMENT[3:0]);
  wire control_sent = (control_reg != {XW{1'b0}}) && (remaining[0] == {DW{1'b0}})
      && (((remaining[1] == {DW{1'b0}}) && !chan_busy[1]) || control_idle);
  wire [XW:0] control_left = (start != 2'b00) ? {(XW + 1) {1'b0}}
      : {1'b0, control_reg} - {{XW{1'b0}}, control_sent};
  wire [XW:0] control_sum = control_left + (release_now ? {1'b0, CONTROL} : {(XW + 1) {1'b0}});

  assign start_delay[0] = control_reg;
  assign start_delay[1] = start[0] ? {XW{1'b0}} : control_reg;

  always @(posedge clk) begin
    if (rst) begin
      control_reg   <= {XW{1'b0}};
      hold_idle_reg <= 4'd0;
    end else begin
      control_reg <= control_sum[XW] ? {XW{1'b1}} : control_sum[XW-1:0];
      if (!held_line || chan_busy[0] || (remaining[0] != {DW{1'b0}})) begin
        hold_idle_reg <= 4'd0;
      end else if (!control_idle) begin
        hold_idle_reg <= hold_idle_reg + 4'd1;
      end
    end
  end

  // fetch and flush bookkeeping
  always @(posedge clk) begin
    if (rst) begin
      fetch_count_reg <= 4'd0;
      turn_reg        <= 1'b0;
      flush_busy_reg  <= 1'b0;
      flush_count_reg <= 8'd0;
    end else begin
      if (fetch_valid || (flush_go != 2'b00)) begin
        fetch_count_reg <= fetch_count_reg + 4'd1;
      end
      if (fetch_valid && (want == 2'b11)) begin
        turn_reg <= ~turn_reg;
      end
      if (flush_go != 2'b00) begin
        flush_busy_reg  <= 1'b1;
        flush_count_reg <= flush_count_reg + 8'd1;
      end else if (window == 4'd0) begin
        flush_busy_reg <= 1'b0;
      end
    end
  end

  assign flush_count = flush_count_reg;

  // a class flushed behind express frames is not fetched again on the preemptable channel until
  // the express channel is idle and empty, since the fetch would only be flushed again
  wire express_ahead = chan_busy[0] || (queue_count[0] != 2'd0);

  always @(posedge clk) begin
    if (rst || !express_ahead) begin
      express_block_reg <= {NC{1'b0}};
    end else if (flush_go[1]) begin
      express_block_reg[head_class[1]] <= 1'b1;
    end
  end

  // per class: fetch count, frames in flight and channel steering
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_book
      wire fetched = fetch_valid && (fetch_class == c[CW-1:0]);
      wire done_0 = chan_frame_done[0] && (current_class[0] == c[CW-1:0]);
      wire done_1 = chan_frame_done[1] && (current_class[1] == c[CW-1:0]);
      wire [1:0] flushed_0 = (flush_go[0] && (head_class[0] == c)) ? flush_frames[1:0] : 2'd0;
      wire [1:0] flushed_1 = (flush_go[1] && (head_class[1] == c)) ? flush_frames[3:2] : 2'd0;
      wire [1:0] inflight_next = inflight_reg[c*2+:2] + {1'b0, fetched} - {1'b0, done_0}
                                 - {1'b0, done_1} - flushed_0 - flushed_1;
      wire blocked = waiting[c] && !fetched
          && (!gate_state[c] || !(fetch_fit[class_chan_reg[c]][c] || skip[c]));
      wire hold_take = hold_evt_ready && (hold_evt_class == c[CW-1:0]);

      always @(posedge clk) begin
        if (rst) begin
          inflight_reg[c*2+:2] <= 2'd0;
          class_pend_reg[c] <= 1'b0;
          class_last_reg[c*4+:4] <= 4'd0;
          class_chan_reg[c] <= 1'b0;
          hold_seen_reg[c] <= 1'b0;
          hold_pend_reg[c] <= 1'b0;
        end else begin
          inflight_reg[c*2+:2] <= inflight_next;
          if (fetched) begin
            class_pend_reg[c]      <= 1'b1;
            class_last_reg[c*4+:4] <= fetch_count_reg;
          end else begin
            class_pend_reg[c] <= stale[c];
          end

          // a class moves only with nothing of it fetched or on the wire
          if ((class_chan_reg[c] != wanted_chan[c]) && (inflight_reg[c*2+:2] == 2'd0)
              && !fetched) begin
            class_chan_reg[c] <= wanted_chan[c];
          end

          if (fetched) begin
            hold_seen_reg[c] <= 1'b0;
          end else if (blocked && enable && !hold_seen_reg[c]) begin
            hold_seen_reg[c] <= 1'b1;
          end
          if (blocked && enable && !hold_seen_reg[c]) begin
            hold_pend_reg[c] <= 1'b1;
          end else if (hold_evt_valid && hold_take) begin
            hold_pend_reg[c] <= 1'b0;
          end
        end
      end
    end
  endgenerate

  // pending hold events leave one per cycle, highest class first
  reg [CW-1:0] hold_pick;
  integer h;
  always @(*) begin
    hold_pick = {CW{1'b0}};
    for (h = 0; h < NC; h = h + 1) begin
      if (hold_pend_reg[h]) begin
        hold_pick = h[CW-1:0];
      end
    end
  end

  assign hold_evt_valid = |hold_pend_reg;
  assign hold_evt_class = hold_pick;

endmodule
