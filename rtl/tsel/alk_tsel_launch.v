`include "alk_defs.vh"

module alk_tsel_launch (
    input  wire                                         clk,
    input  wire                                         rst,
    /* verilator lint_off UNUSEDSIGNAL */
    // gate events will be applied against the replica time
    input  wire [                      `ALK_TIME_W-1:0] mac_time,
    // only the fields below are defined for the MAC domain
    input  wire [                    `ALK_MACCFG_W-1:0] mac_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                         mac_time_valid,
    input  wire                                         status_valid,
    input  wire [4+`ALK_NUM_CLASSES*(`ALK_LEN_W+1)-1:0] status_data,
    output wire                                         fetch_valid,
    input  wire                                         fetch_ready,
    output wire [                       `ALK_CLASS_W:0] fetch_data,
    output wire [                                  1:0] launch,
    input  wire [                                  1:0] chan_head_ready,
    input  wire [                                  1:0] chan_frame_done,
    input  wire [                                  1:0] chan_busy
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam DW = 9;
  localparam BW = 11;
  localparam QUEUE_MAX = 2;
  // fetches not yet reflected in the status are counted mod 16, so at most 14 are allowed
  localparam [3:0] WINDOW_MAX = 4'd14;
  localparam [BW-1:0] NEVER_CLOSES = {BW{1'b1}};
  // obuf reads one frame per channel at a time and takes fetches in order, so a channel fetches
  // ahead only while everything it holds fits in its 32-beat queue, or a blocked fetch would
  // hold back the other channel's
  localparam [BW-1:0] AHEAD_LIMIT = 11'd32;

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

  // per channel: fetched frames not yet launched, and the frame on the wire
  reg  [      1:0] queue_count_reg  [0:1];
  reg  [   CW-1:0] queue_class_reg  [0:1] [0:QUEUE_MAX-1];
  reg  [   LW-1:0] queue_len_reg    [0:1] [0:QUEUE_MAX-1];
  reg  [   CW-1:0] current_class_reg[0:1];
  reg  [   DW-1:0] remaining_reg    [0:1];
  reg  [      1:0] launch_reg;

  wire             enable;
  wire [      3:0] window;
  wire [   NC-1:0] stale;
  wire [   NC-1:0] known;
  wire [   NC-1:0] waiting;
  wire [   NC-1:0] wanted_chan;
  wire [   NC-1:0] gate_open;
  wire [NC*BW-1:0] close_in;
  wire [      1:0] want;
  wire [   CW-1:0] pick_class       [0:1];
  wire [      1:0] start;
  wire [      1:0] fetch_go;
  wire             fetch_chan;
  wire [   CW-1:0] fetch_class;
  wire [   LW-1:0] fetch_len;
  wire [   BW-1:0] backlog          [0:1];

  // MAC cycles a frame occupies: ceil((length + 8 B preamble + 12 B gap) / 8 B) plus one of alignment
  function automatic [DW-1:0] duration(input [LW-1:0] length);
    begin
      duration = {1'b0, length[LW-1:3]} + 9'd4 + {8'd0, (length[2:0] >= 3'd5)};
    end
  endfunction

  assign enable = mac_cfg[`ALK_MACCFG_DELIVERED] && mac_cfg[`ALK_MACCFG_TX_EN] && mac_time_valid;
  assign window = fetch_count_reg - head_count_reg;

  // gate state and time to the next close, open and never closing until the lists exist
  assign gate_open = {NC{1'b1}};
  assign close_in = {NC{NEVER_CLOSES}};

  // a class status counts only once it reflects every fetch of that class
  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire [3:0] behind = class_last_reg[c*4+:4] - head_count_reg;
      assign stale[c] = class_pend_reg[c] && (behind < window);
      assign known[c] = status_seen_reg && !stale[c];
      assign waiting[c] = known[c] && head_valid_reg[c];
      assign wanted_chan[c] = mac_cfg[`ALK_MACCFG_PREEMPT_EN] && mac_cfg[1+c];
    end
  endgenerate

  // strict priority per channel: the highest class that may have a frame decides, and an
  // unknown status makes the channel wait rather than send a lower class first
  genvar ch;
  generate
    for (ch = 0; ch < 2; ch = ch + 1) begin : g_chan
      reg              found;
      reg     [CW-1:0] best;
      integer          k;

      always @(*) begin
        found = 1'b0;
        best  = {CW{1'b0}};
        for (k = NC - 1; k >= 0; k = k - 1) begin
          if (!found && (class_chan_reg[k] == ch) && (wanted_chan[k] == ch)
              && (!known[k] || head_valid_reg[k])) begin
            found = 1'b1;
            best  = k[CW-1:0];
          end
        end
      end

      // predicted wait until the channel is free, and the durations it is made of
      wire [DW-1:0] head_duration = duration(queue_len_reg[ch][0]);
      wire [DW-1:0] next_duration = duration(queue_len_reg[ch][1]);
      wire [DW-1:0] pick_duration = duration(head_len_reg[best*LW+:LW]);
      wire [CW-1:0] head_class = queue_class_reg[ch][0];

      assign pick_class[ch] = best;
      assign backlog[ch] = {2'b0, remaining_reg[ch]}
          + ((queue_count_reg[ch] != 2'd0) ? {2'b0, head_duration} : {BW{1'b0}})
          + ((queue_count_reg[ch] == 2'd2) ? {2'b0, next_duration} : {BW{1'b0}});

      // fetch ahead: the frame must fit before its gate closes, counted from the predicted start
      assign want[ch] = found && waiting[best] && enable && (queue_count_reg[ch] < QUEUE_MAX)
          && (backlog[ch] <= AHEAD_LIMIT) && gate_open[best]
          && ({1'b0, backlog[ch]} + {3'b0, pick_duration} <= {1'b0, close_in[best*BW+:BW]});

      // launch: the head frame starts in the first cycle the channel is free and every check holds
      assign start[ch] = (queue_count_reg[ch] != 2'd0) && chan_head_ready[ch] && enable
          && (!chan_busy[ch] || chan_frame_done[ch]) && !launch_reg[ch] && gate_open[head_class]
          && ({2'b0, head_duration} <= close_in[head_class*BW+:BW]);
    end
  endgenerate

  // one fetch per cycle, the channels take turns when both want one
  assign fetch_chan = (want == 2'b11) ? turn_reg : want[1];
  assign fetch_go = (status_seen_reg && (window < WINDOW_MAX) && fetch_ready && (want != 2'b00))
      ? (fetch_chan ? 2'b10 : 2'b01) : 2'b00;
  assign fetch_class = pick_class[fetch_chan];
  assign fetch_len = head_len_reg[fetch_class*LW+:LW];
  assign fetch_valid = |fetch_go;
  assign fetch_data = {fetch_chan, fetch_class};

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

  // fetch bookkeeping and channel steering per class
  always @(posedge clk) begin
    if (rst) begin
      fetch_count_reg <= 4'd0;
      turn_reg        <= 1'b0;
    end else if (fetch_valid) begin
      fetch_count_reg <= fetch_count_reg + 4'd1;
      if (want == 2'b11) begin
        turn_reg <= ~turn_reg;
      end
    end
  end

  generate
    for (c = 0; c < NC; c = c + 1) begin : g_book
      wire fetched = fetch_valid && (fetch_class == c[CW-1:0]);
      wire done_0 = chan_frame_done[0] && (current_class_reg[0] == c[CW-1:0]);
      wire done_1 = chan_frame_done[1] && (current_class_reg[1] == c[CW-1:0]);
      wire [1:0] inflight_next = inflight_reg[c*2+:2] + {1'b0, fetched} - {1'b0, done_0}
                                 - {1'b0, done_1};

      always @(posedge clk) begin
        if (rst) begin
          inflight_reg[c*2+:2] <= 2'd0;
          class_pend_reg[c]    <= 1'b0;
          class_last_reg[c*4+:4] <= 4'd0;
          class_chan_reg[c]    <= 1'b0;
        end else begin
          inflight_reg[c*2+:2] <= inflight_next;
          if (fetched) begin
            class_pend_reg[c]      <= 1'b1;
            class_last_reg[c*4+:4] <= fetch_count_reg;
          end else begin
            class_pend_reg[c] <= stale[c];
          end

          // a class moves only with nothing of it fetched or on the wire
          if ((class_chan_reg[c] != wanted_chan[c]) && (inflight_reg[c*2+:2] == 2'd0) && !fetched) begin
            class_chan_reg[c] <= wanted_chan[c];
          end
        end
      end
    end
  endgenerate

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
          remaining_reg[q]     <= duration(queue_len_reg[q][0]);
        end else if (remaining_reg[q] != {DW{1'b0}}) begin
          remaining_reg[q] <= remaining_reg[q] - 1'b1;
        end

        // pop on launch, push on fetch; entry 0 is the head
        if (start[q]) begin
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
        queue_count_reg[q] <= queue_count_reg[q] + {1'b0, fetch_go[q]} - {1'b0, start[q]};
      end
    end
  end

  assign launch = launch_reg;

endmodule
