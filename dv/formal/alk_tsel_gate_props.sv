`include "alk_defs.vh"
`include "alk_tsel.vh"

// frames of both channels as the launcher fetches and starts them, and the MAC cycles each one
// must keep its gate open: D = ceil(L / 8) + 4 cycles from the deciding cycle
module alk_tsel_frames (
    input  logic                                   clk,
    input  logic                                   rst,
    input  logic [           `ALK_NUM_CLASSES-1:0] gate_state,
    input  logic                                   guard_skip,
    input  logic                                   preempt_en,
    input  logic                                   status_valid,
    input  logic [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] status_len,
    input  logic                                   fetch_valid,
    input  logic [                 `ALK_CLASS_W:0] fetch_data,
    input  logic [                            1:0] start,
    input  logic [                            1:0] flush,
    input  logic [                            3:0] flush_frames,
    output logic [                            1:0] head_open,
    output logic [                            1:0] queue_ok,
    output logic [                            3:0] span_active,
    output logic [                            3:0] span_open,
    output logic [                            3:0] span_skip_now,
    output logic [               2*`ALK_LEN_W-1:0] started_len
);

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int CW = `ALK_CLASS_W;
  localparam int LW = `ALK_LEN_W;

  logic [LW-1:0] len_reg[NC];
  logic [   1:0] queue_count[2];
  logic [CW-1:0] queue_class[2][4];
  logic [LW-1:0] queue_len[2][4];

  always_ff @(posedge clk) begin
    if (status_valid) begin
      for (int c = 0; c < NC; c++) len_reg[c] <= status_len[c*LW+:LW];
    end
  end

  // pops before the push of the same cycle
  always_ff @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (rst) begin
        queue_count[ch] <= 2'd0;
      end else begin
        automatic logic [1:0] pops = start[ch] ? 2'd1 : (flush[ch] ? flush_frames[ch*2+:2] : 2'd0);
        automatic logic [1:0] kept = queue_count[ch] - pops;
        for (int i = 0; i < 2; i++) begin
          queue_class[ch][i] <= queue_class[ch][i+32'(pops)];
          queue_len[ch][i]   <= queue_len[ch][i+32'(pops)];
        end
        if (fetch_valid && fetch_data[CW] == ch[0]) begin
          queue_class[ch][kept] <= fetch_data[CW-1:0];
          queue_len[ch][kept]   <= len_reg[fetch_data[CW-1:0]];
          queue_count[ch]       <= kept + 2'd1;
        end else begin
          queue_count[ch] <= kept;
        end
      end
    end
  end

  // two spans per channel, since a frame may start before the span of the one before it ends
  logic [   8:0] span_left  [2] [2];
  logic [CW-1:0] span_class [2] [2];
  logic          span_skip  [2] [2];
  logic          span_shut  [2] [2];
  logic          span_slot  [2];
  logic [LW-1:0] len_started[2];

  function automatic logic [8:0] cycles_of(input logic [LW-1:0] len);
    cycles_of = 9'((12'(len) + 12'd7) >> 3) + 9'd4;
  endfunction

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (rst) begin
        for (int s = 0; s < 2; s++) span_left[ch][s] <= '0;
        span_slot[ch] <= 1'b0;
      end else begin
        for (int s = 0; s < 2; s++) begin
          if (span_left[ch][s] != 0) begin
            span_left[ch][s] <= span_left[ch][s] - 9'd1;
            if (!gate_state[span_class[ch][s]]) span_shut[ch][s] <= 1'b1;
          end
        end
        if (start[ch]) begin
          span_left[ch][span_slot[ch]]  <= cycles_of(queue_len[ch][0]) - 9'd1;
          span_class[ch][span_slot[ch]] <= queue_class[ch][0];
          span_skip[ch][span_slot[ch]]  <= (ch == 1) && guard_skip && preempt_en;
          span_shut[ch][span_slot[ch]]  <= 1'b0;
          span_slot[ch]                 <= !span_slot[ch];
          len_started[ch]               <= queue_len[ch][0];
        end
      end
    end
  end

  // a span is checked up to its first closed cycle; after a close that leaves the MAC held, a
  // preemptable frame is the MAC's to hold
  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      head_open[ch] = queue_count[ch] != 2'd0 && gate_state[queue_class[ch][0]];
      queue_ok[ch] = queue_count[ch] <= 2'd2;
      started_len[ch*LW+:LW] = len_started[ch];
      for (int s = 0; s < 2; s++) begin
        span_active[ch*2+s] = span_left[ch][s] != 0 && !span_shut[ch][s];
        span_open[ch*2+s] = gate_state[span_class[ch][s]];
        span_skip_now[ch*2+s] = span_skip[ch][s];
      end
    end
  end

endmodule

// the gate invariants on the launcher's own gate states, with the hold after the closing event
// taken from the window; the proof takes both from the events themselves
module alk_tsel_gate_props (
    input logic                                   clk,
    input logic                                   rst,
    input logic [           `ALK_NUM_CLASSES-1:0] gate_state,
    input logic                                   apply,
    input logic [                            1:0] head_op,
    input logic                                   op_hold,
    input logic                                   guard_skip,
    input logic                                   preempt_en,
    input logic                                   status_valid,
    input logic [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] status_len,
    input logic                                   fetch_valid,
    input logic [                 `ALK_CLASS_W:0] fetch_data,
    input logic [                            1:0] start,
    input logic [                            1:0] launch,
    input logic [               2*`ALK_LEN_W-1:0] launch_len,
    input logic [                            1:0] flush,
    input logic [                            3:0] flush_frames
);

  logic [1:0] head_open;
  logic [1:0] queue_ok;
  logic [3:0] span_active;
  logic [3:0] span_open;
  logic [3:0] span_skip;
  logic [2*`ALK_LEN_W-1:0] started_len;

  alk_tsel_frames u_frames (
      .clk          (clk),
      .rst          (rst),
      .gate_state   (gate_state),
      .guard_skip   (guard_skip),
      .preempt_en   (preempt_en),
      .status_valid (status_valid),
      .status_len   (status_len),
      .fetch_valid  (fetch_valid),
      .fetch_data   (fetch_data),
      .start        (start),
      .flush        (flush),
      .flush_frames (flush_frames),
      .head_open    (head_open),
      .queue_ok     (queue_ok),
      .span_active  (span_active),
      .span_open    (span_open),
      .span_skip_now(span_skip),
      .started_len  (started_len)
  );

  wire held_now = apply ? (head_op == `ALK_GOP_HOLD || (head_op != `ALK_GOP_RELEASE && op_hold)) :
      op_hold;

  p_start_open :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (start & ~head_open) == 2'b00)
  else $error("frame of a closed class started");

  p_span_open :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (span_active & ~span_open & ~span_skip) == 4'h0)
  else $error("frame overlaps the close of its gate");

  p_span_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (span_active & ~span_open) != 4'h0 |-> held_now)
  else $error("preemptable frame overlaps a close that leaves the MAC released");

  p_launch_len :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (launch[0] |-> launch_len[0+:`ALK_LEN_W] == started_len[0+:`ALK_LEN_W]) and
      (launch[1] |-> launch_len[`ALK_LEN_W+:`ALK_LEN_W] == started_len[`ALK_LEN_W+:`ALK_LEN_W]))
  else $error("launched length differs from the fetched frame");

  p_queue_bound :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) queue_ok == 2'b11)
  else $error("more than two fetched frames on a channel");

endmodule

`ifndef ALK_PROOF
bind alk_tsel_egress alk_tsel_gate_props u_gate_props (
    .clk         (mac_clk),
    .rst         (port_rst_mac),
    .gate_state  (gate_state),
    .apply       (u_gate.apply),
    .head_op     (u_gate.op_reg[0]),
    .op_hold     (u_gate.op_hold_reg),
    .guard_skip  (mac_tsel_cfg[`ALK_TS_MC_GUARD_SKIP]),
    .preempt_en  (mac_cfg[`ALK_MACCFG_PREEMPT_EN]),
    .status_valid(status_valid),
    .status_len  (status_data[`ALK_NUM_CLASSES*`ALK_LEN_W-1:0]),
    .fetch_valid (fetch_wr_valid),
    .fetch_data  (fetch_wr_data),
    .start       (u_launch.start),
    .launch      (launch),
    .launch_len  (launch_len),
    .flush       (flush),
    .flush_frames(flush_frames)
);
`endif
