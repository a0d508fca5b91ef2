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
    input  wire [                   `ALK_NUM_CLASSES-1:0] gate_state,
    input  wire                                           gate_ready,
    input  wire                                           tx_hold,
    input  wire [                   `ALK_NUM_CLASSES-1:0] close_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] close_in,
    input  wire [                   `ALK_NUM_CLASSES-1:0] close_held,
    input  wire [                   `ALK_NUM_CLASSES-1:0] open_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] open_in,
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
    output wire                                           hold_evt_valid,
    input  wire                                           hold_evt_ready,
    output wire [                       `ALK_CLASS_W-1:0] hold_evt_class,
    output wire [                                    7:0] flush_count,
    output wire [                                    1:0] credit_negative
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam SW = `ALK_TS_TIME_SAT_W;
  localparam SHW = `ALK_TS_MC_CBS_W;
  localparam DW = 9;
  localparam BW = 11;
  localparam FW = 18;
  localparam QUEUE_MAX = 2;
  // fetches and flushes not yet reflected in the status are counted mod 16, so at most 14
  localparam [3:0] WINDOW_MAX = 4'd14;
  // obuf reads one frame per channel at a time and takes fetches in order, so a channel fetches
  // ahead only while everything it holds fits in its 32-beat queue, or a blocked fetch would
  // hold back the other channel's
  localparam [BW-1:0] AHEAD_LIMIT = 11'd32;
  localparam [SW-1:0] PREFETCH = `ALK_TS_PREFETCH_NS;
  localparam [FW-1:0] GUARD = `ALK_TS_GUARD_FIFTHS;

  // latest head status
  reg              status_seen_reg;
  reg  [   NC-1:0] head_valid_reg;
  reg  [NC*LW-1:0] head_len_reg;
  reg  [      3:0] head_count_reg;

  // own fetches
  reg  [      3:0] fetch_count_reg;
  reg  [   NC-1:0] class_pend_reg;
  reg  [ NC*4-1:0] class_last_reg;
  reg  [   NC-1:0] class_chan_reg;
  reg  [ NC*2-1:0] inflight_reg;
  reg              turn_reg;
  reg              flush_busy_reg;
  reg  [      7:0] flush_count_reg;

  // per channel: fetched frames not yet launched, and the frame on the wire
  reg  [      1:0] queue_count_reg  [0:1];
  reg  [   CW-1:0] queue_class_reg  [0:1] [0:QUEUE_MAX-1];
  reg  [   LW-1:0] queue_len_reg    [0:1] [0:QUEUE_MAX-1];
  reg  [   CW-1:0] current_class_reg[0:1];
  reg  [   DW-1:0] remaining_reg    [0:1];
  reg  [      1:0] launch_reg;
  reg  [   LW-1:0] launch_len_reg   [0:1];

  // hold events, one per frame that waits for its gate or the guard band
  reg  [   NC-1:0] hold_seen_reg;
  reg  [   NC-1:0] hold_pend_reg;

  wire             enable;
  wire [      3:0] window;
  wire [   NC-1:0] stale;
  wire [   NC-1:0] known;
  wire [   NC-1:0] waiting;
  wire [   NC-1:0] wanted_chan;
  wire [   NC-1:0] prefetch;
  wire [   NC-1:0] skip;
  wire [   NC-1:0] shaped;
  wire [   NC-1:0] credit_ok;
  wire [   NC-1:0] queued_class;
  wire [   NC-1:0] sending_class;
  wire [      1:0] want;
  wire [   CW-1:0] pick_class       [0:1];
  wire [   NC-1:0] fetch_fit        [0:1];
  wire [      1:0] start;
  wire [      1:0] fail;
  wire [      1:0] fetch_go;
  wire [      1:0] flush_go;
  wire             fetch_chan;
  wire [   CW-1:0] fetch_class;
  wire [   LW-1:0] fetch_len;
  wire [   BW-1:0] backlog          [0:1];
  wire [   DW-1:0] head_duration    [0:1];

  // MAC cycles a frame occupies: ceil((length + 8 B preamble + 12 B gap) / 8 B) plus one of alignment
  function automatic [DW-1:0] duration(input [LW-1:0] length);
    begin
      duration = {1'b0, length[LW-1:3]} + 9'd4 + {8'd0, (length[2:0] >= 3'd5)};
    end
  endfunction

  // the frame ends more than 11 ns ahead of the close: 5 * (close - now) > 32 * cycles + 55
  function automatic fits(input valid, input [SW-1:0] left, input [BW:0] cycles);
    reg [FW-1:0] have;
    reg [FW-1:0] need;
    begin
      have = ({{(FW - SW) {1'b0}}, left} << 2) + {{(FW - SW) {1'b0}}, left};
      need = ({{(FW - BW - 1) {1'b0}}, cycles} << 5) + GUARD;
      fits = !valid || (have > need);
    end
  endfunction

  assign enable = mac_cfg[`ALK_MACCFG_DELIVERED] && mac_cfg[`ALK_MACCFG_TX_EN] && mac_time_valid
      && cfg_ready && gate_ready;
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
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire [3:0] behind = class_last_reg[c*4+:4] - head_count_reg;
      wire on_0 = shaper_on[0] && (shaper_class[0] == c);
      wire on_1 = shaper_on[1] && (shaper_class[1] == c);

      assign stale[c] = class_pend_reg[c] && (behind < window);
      assign known[c] = status_seen_reg && !stale[c];
      assign waiting[c] = known[c] && head_valid_reg[c];
      assign wanted_chan[c] = mac_cfg[`ALK_MACCFG_PREEMPT_EN] && mac_cfg[1+c];

      assign prefetch[c] = !gate_state[c] && open_valid[c] && (open_in[c*SW+:SW] <= PREFETCH);

      // a preemptable frame may overrun its close when the MAC is held from the close on
      assign skip[c] = guard_skip && class_chan_reg[c] && mac_cfg[`ALK_MACCFG_PREEMPT_EN]
          && close_valid[c] && close_held[c];

      assign shaped[c] = on_0 || on_1;
      assign credit_ok[c] = (!on_0 || shaper_allowed[0]) && (!on_1 || shaper_allowed[1]);

      assign queued_class[c] =
          ((queue_count_reg[0] != 2'd0) && (queue_class_reg[0][0] == c))
          || ((queue_count_reg[0] == 2'd2) && (queue_class_reg[0][1] == c))
          || ((queue_count_reg[1] != 2'd0) && (queue_class_reg[1][0] == c))
          || ((queue_count_reg[1] == 2'd2) && (queue_class_reg[1][1] == c));
      assign sending_class[c] =
          ((remaining_reg[0] != {DW{1'b0}}) && (current_class_reg[0] == c))
          || ((remaining_reg[1] != {DW{1'b0}}) && (current_class_reg[1] == c));
    end
  endgenerate

  // selection and launch per channel
  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_chan
      reg              found;
      reg     [CW-1:0] best;
      reg     [NC-1:0] candidate;
      reg     [NC-1:0] fit;
      integer          k;

      wire    [DW-1:0] next_duration = duration(queue_len_reg[ch][1]);
      wire    [CW-1:0] head_class = queue_class_reg[ch][0];

      assign head_duration[ch] = duration(queue_len_reg[ch][0]);
      assign backlog[ch] = {2'b0, remaining_reg[ch]}
          + ((queue_count_reg[ch] != 2'd0) ? {2'b0, head_duration[ch]} : {BW{1'b0}})
          + ((queue_count_reg[ch] == 2'd2) ? {2'b0, next_duration} : {BW{1'b0}});

      // express frames preempt a preemptable frame on the wire, so they lengthen its channel's
      // backlog
      wire [BW-1:0] fetch_after = ((ch == 1) && chan_busy[1]) ? backlog[1] + backlog[0]
          : backlog[ch];

      // strict priority over the classes that may send: the highest one that may have a frame
      // decides, and an unknown status makes the channel wait rather than send a lower class first
      always @(*) begin
        found = 1'b0;
        best  = {CW{1'b0}};
        for (k = NC - 1; k >= 0; k = k - 1) begin
          fit[k] = fits(
            close_valid[k],
            close_in[k*SW+:SW],
            {1'b0, fetch_after} + {3'b0, duration(
              head_len_reg[k*LW+:LW])}
          );
          candidate[k] = (class_chan_reg[k] == ch) && (wanted_chan[k] == ch)
              && !((ch == 1) && express_block_reg[k])
              && (!shaped[k] || (credit_ok[k] && inflight_reg[k*2+:2] == 2'd0))
              && ((gate_state[k] && (fit[k] || skip[k])) || prefetch[k]);
          if (!found && candidate[k] && (!known[k] || head_valid_reg[k])) begin
            found = 1'b1;
            best  = k[CW-1:0];
          end
        end
      end

      assign pick_class[ch] = best;
      assign fetch_fit[ch] = fit;
      assign want[ch] = found && waiting[best] && enable && (queue_count_reg[ch] < QUEUE_MAX)
          && (backlog[ch] <= AHEAD_LIMIT);

      // final check of the head frame, from this cycle
      wire head_fits = fits(
          close_valid[head_class], close_in[head_class*SW+:SW], {3'b0, head_duration[ch]}
      ) || skip[head_class];
      wire gate_ok = gate_state[head_class] && head_fits;
      wire ready_to_go = (queue_count_reg[ch] != 2'd0) && enable
          && (!chan_busy[ch] || chan_frame_done[ch]) && !launch_reg[ch];

      if (ch == 0) begin : g_express
        assign start[ch] = ready_to_go && chan_head_ready[ch] && gate_ok && credit_ok[head_class];
        assign fail[ch]  = ready_to_go && !gate_ok && !prefetch[head_class];
      end else begin : g_preempt
        // the MAC sends express frames first, so a preemptable frame must also fit after the
        // express frames on the wire and fetched, and it waits while the MAC is held
        wire express_known = !chan_busy[0] || (remaining_reg[0] != {DW{1'b0}});
        wire after_express = fits(
            close_valid[head_class],
            close_in[head_class*SW+:SW],
            {1'b0, backlog[0]} + {3'b0, head_duration[ch]}
        ) || skip[head_class];
        wire held = tx_hold && mac_cfg[`ALK_MACCFG_PREEMPT_EN];

        assign start[ch] = ready_to_go && chan_head_ready[ch] && gate_ok && credit_ok[head_class]
            && express_known && after_express && !held;
        // a frame that cannot end before its close after the express frames is flushed at once,
        // not when they end, so it does not hold back a frame of another class whose window opens
        // meanwhile
        assign fail[ch] = ready_to_go && !prefetch[head_class]
            && !(gate_state[head_class] && after_express);
      end
    end
  endgenerate

  // one fetch per cycle, the channels take turns when both want one; a failed head frame stops
  // fetching until its channel is flushed
  wire fetch_block = flush_busy_reg || (fail != 2'b00);

  assign fetch_chan = (want == 2'b11) ? turn_reg : want[1];
  assign fetch_go = (status_seen_reg && (window < WINDOW_MAX) && fetch_ready && (want != 2'b00)
      && !fetch_block) ? (fetch_chan ? 2'b10 : 2'b01) : 2'b00;
  assign fetch_class = pick_class[fetch_chan];
  assign fetch_len = head_len_reg[fetch_class*LW+:LW];
  assign fetch_valid = |fetch_go;
  assign fetch_data = {fetch_chan, fetch_class};

  // flush: only with every earlier fetch taken by obuf, so the flush reaches it after them
  assign flush_go[0] = fail[0] && !flush_busy_reg && (window == 4'd0);
  assign flush_go[1] = fail[1] && !fail[0] && !flush_busy_reg && (window == 4'd0);
  assign flush = flush_go;

  // the head frame leaves, with the frame behind it when that is of the same class, since a
  // class queue gets back only its oldest frames
  wire [1:0] flush_count_0 = ((queue_count_reg[0] == 2'd2)
      && (queue_class_reg[0][1] == queue_class_reg[0][0])) ? 2'd2 : 2'd1;
  wire [1:0] flush_count_1 = ((queue_count_reg[1] == 2'd2)
      && (queue_class_reg[1][1] == queue_class_reg[1][0])) ? 2'd2 : 2'd1;

  assign flush_frames = {flush_count_1, flush_count_0};

  // status intake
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
  wire express_ahead = chan_busy[0] || (queue_count_reg[0] != 2'd0);

  always @(posedge clk) begin
    if (rst || !express_ahead) begin
      express_block_reg <= {NC{1'b0}};
    end else if (flush_go[1]) begin
      express_block_reg[queue_class_reg[1][0]] <= 1'b1;
    end
  end

  // per class: fetch count, frames in flight and channel steering
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_book
      wire fetched = fetch_valid && (fetch_class == c[CW-1:0]);
      wire done_0 = chan_frame_done[0] && (current_class_reg[0] == c[CW-1:0]);
      wire done_1 = chan_frame_done[1] && (current_class_reg[1] == c[CW-1:0]);
      wire [1:0] flushed_0 = (flush_go[0] && (queue_class_reg[0][0] == c)) ? flush_count_0 : 2'd0;
      wire [1:0] flushed_1 = (flush_go[1] && (queue_class_reg[1][0] == c)) ? flush_count_1 : 2'd0;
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

  // channel queues and launch
  integer q;

  always @(posedge clk) begin
    for (q = 0; q < 2; q = q + 1) begin
      if (rst) begin
        queue_count_reg[q]   <= 2'd0;
        current_class_reg[q] <= {CW{1'b0}};
        remaining_reg[q]     <= {DW{1'b0}};
        launch_reg[q]        <= 1'b0;
      end else begin
        launch_reg[q] <= start[q];
        if (start[q]) begin
          current_class_reg[q] <= queue_class_reg[q][0];
          remaining_reg[q]     <= head_duration[q];
        end else if (remaining_reg[q] != {DW{1'b0}}) begin
          remaining_reg[q] <= remaining_reg[q] - 1'b1;
        end

        // pop on launch or flush, push on fetch; entry 0 is the head
        if (start[q] || flush_go[q]) begin
          queue_class_reg[q][0] <= queue_class_reg[q][1];
          queue_len_reg[q][0]   <= queue_len_reg[q][1];
        end
        if (fetch_go[q]) begin
          if ((queue_count_reg[q] == 2'd0) || (start[q] && (queue_count_reg[q] == 2'd1))) begin
            queue_class_reg[q][0] <= fetch_class;
            queue_len_reg[q][0]   <= fetch_len;
          end else begin
            queue_class_reg[q][1] <= fetch_class;
            queue_len_reg[q][1]   <= fetch_len;
          end
        end
        if (flush_go[q]) begin
          queue_count_reg[q] <= queue_count_reg[q] - flush_frames[q*2+:2];
        end else begin
          queue_count_reg[q] <= queue_count_reg[q] + {1'b0, fetch_go[q]} - {1'b0, start[q]};
        end
      end
    end
  end

  always @(posedge clk) begin
    for (q = 0; q < 2; q = q + 1) begin
      if (start[q]) begin
        launch_len_reg[q] <= queue_len_reg[q][0];
      end
    end
  end

  assign launch = launch_reg;
  assign launch_len = {launch_len_reg[1], launch_len_reg[0]};

endmodule
