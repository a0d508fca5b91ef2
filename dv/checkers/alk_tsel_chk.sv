`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_launch_chk (
    input logic        clk,
    input logic        rst,
    input logic        enable,
    input logic [ 1:0] start,
    input logic [ 1:0] launch,
    input logic [ 1:0] fail,
    input logic [ 1:0] flush_go,
    input logic [ 1:0] chan_head_ready,
    input logic        fetch_valid,
    input logic        fetch_ready,
    input logic [ 3:0] fetch_data,
    input logic [ 7:0] known,
    input logic [ 7:0] head_valid_reg,
    input logic [ 3:0] window,
    input logic [ 7:0] class_chan_reg,
    input logic [15:0] inflight_reg,
    input logic [ 7:0] gate_state,
    input logic [ 7:0] skip,
    input logic [ 7:0] credit_ok,
    input logic [ 2:0] g_chan_0_head_class,
    input logic [ 2:0] g_chan_1_head_class,
    input logic [ 8:0] g_chan_0_head_duration,
    input logic [ 8:0] g_chan_1_head_duration
);

  a_start_enabled :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) start != 2'b00 |-> enable)
  else $error("frame started with transmit disabled or no valid replica");

  a_start_head_ready :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (start[0] |-> chan_head_ready[0]) and (start[1] |-> chan_head_ready[1]))
  else $error("frame started before it was safe from underrun");

  a_launch_pulse :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (launch[0] |=> !launch[0]) and (launch[1] |=> !launch[1]))
  else $error("launch held for two cycles");

  // fetch crossing
  a_fetch_room :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) fetch_valid |-> fetch_ready)
  else $error("fetch written to a full crossing");

  a_fetch_known :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      fetch_valid |-> known[fetch_data[2:0]] && head_valid_reg[fetch_data[2:0]])
  else $error("fetch of a class whose status is stale or empty");

  a_fetch_window :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) window <= 4'd14)
  else $error("more than 14 fetches not reflected in the status");

  // a flush leaves only once obuf has taken every earlier fetch, and never with a launch
  a_flush_ordered :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) flush_go != 2'b00 |-> window == 4'd0)
  else $error("flush issued with fetches still in flight");

  a_flush_not_fetch :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) flush_go != 2'b00 |-> !fetch_valid)
  else $error("flush and fetch in one cycle");

  a_flush_failed :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (flush_go[0] |-> fail[0] && !start[0]) and (flush_go[1] |-> fail[1] && !start[1]))
  else $error("flush of a frame that passed its final check");

  // a class changes channel only with nothing of it fetched or on the wire
  for (genvar c = 0; c < 8; c++) begin : g_class
    a_move_empty :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        class_chan_reg[c] != $past(class_chan_reg[c]) |-> $past(inflight_reg[c*2+:2]) == 2'd0)
    else $error("class %0d changed channel with frames in flight", c);
  end

  // gate invariants on the MAC-cycle gate states: no frame of a closed class starts, and a frame
  // keeps its gate open for its whole duration from the deciding cycle, unless it is preemptable
  // and the MAC is held from its close on
  logic [2:0] head_class[2];
  logic [8:0] head_duration[2];

  assign head_class[0] = g_chan_0_head_class;
  assign head_class[1] = g_chan_1_head_class;
  assign head_duration[0] = g_chan_0_head_duration;
  assign head_duration[1] = g_chan_1_head_duration;

  a_start_gate_open :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (start[0] |-> gate_state[head_class[0]]) and (start[1] |-> gate_state[head_class[1]]))
  else $error("frame of a closed class started");

  a_start_credit :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (start[0] |-> credit_ok[head_class[0]]) and (start[1] |-> credit_ok[head_class[1]]))
  else $error("frame of a shaped class started with negative credit");

  // two spans per channel, since a frame may start before the duration of the previous one ends
  logic [8:0] left_reg[2][2];
  logic [2:0] class_reg[2][2];
  logic       skip_reg[2][2];
  logic       slot_reg[2];

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (rst) begin
        left_reg[ch][0] <= '0;
        left_reg[ch][1] <= '0;
        slot_reg[ch] <= 1'b0;
      end else begin
        for (int s = 0; s < 2; s++) if (left_reg[ch][s] != 0) left_reg[ch][s] <= left_reg[ch][s] - 1'b1;
        if (start[ch]) begin
          left_reg[ch][slot_reg[ch]] <= head_duration[ch] - 1'b1;
          class_reg[ch][slot_reg[ch]] <= head_class[ch];
          skip_reg[ch][slot_reg[ch]] <= skip[head_class[ch]];
          slot_reg[ch] <= !slot_reg[ch];
        end
      end
    end
  end

  for (genvar ch = 0; ch < 2; ch++) begin : g_span
    for (genvar s = 0; s < 2; s++) begin : g_slot
      a_span_open :
      assert property (@(posedge clk) disable iff (rst !== 1'b0)
          left_reg[ch][s] != 0 |-> gate_state[class_reg[ch][s]] || skip_reg[ch][s])
      else $error("channel %0d: frame of class %0d overlaps its gate close", ch, class_reg[ch][s]);
    end
  end

endmodule

module alk_tsel_gate_chk (
    input logic                         clk,
    input logic                         rst,
    input logic                         s_gev_valid,
    input logic                         s_gev_ready,
    input logic [      `ALK_GEV_W-1:0] s_gev_data,
    input logic [`ALK_TS_WINDOW_W-1:0] count_reg,
    input logic                         pop,
    input logic                         apply,
    input logic [                  7:0] gate_reg
);

  a_window_bound :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) count_reg <= `ALK_TS_WINDOW)
  else $error("gate event window over %0d entries", `ALK_TS_WINDOW);

  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pop |-> count_reg != 0)
  else $error("gate event popped from an empty window");

  a_state_by_event :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !apply |=> $stable(gate_reg))
  else $error("gate states changed without an event");

  // events of one epoch come in time order
  logic       seen_reg;
  logic [3:0] epoch_reg;
  logic [63:0] time_reg;

  always_ff @(posedge clk) begin
    if (rst) seen_reg <= 1'b0;
    else if (s_gev_valid && s_gev_ready) begin
      seen_reg  <= 1'b1;
      epoch_reg <= s_gev_data[`ALK_GEV_EPOCH];
      time_reg  <= s_gev_data[`ALK_GEV_TIME];
    end
  end

  a_time_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      s_gev_valid && s_gev_ready && seen_reg && s_gev_data[`ALK_GEV_EPOCH] == epoch_reg
      |-> s_gev_data[`ALK_GEV_TIME] >= time_reg)
  else $error("gate event earlier than the one before it in the same epoch");

endmodule

module alk_tsel_chk (
    input logic       clk_core,
    input logic       port_rst_core,
    input logic       m_fetch_valid,
    input logic       m_fetch_ready,
    input logic [2:0] m_fetch_class,
    input logic       m_fetch_channel
);

  a_fetch_held :
  assert property (@(posedge clk_core) disable iff (port_rst_core !== 1'b0)
      m_fetch_valid && !m_fetch_ready |=> m_fetch_valid && $stable(m_fetch_class) && $stable(m_fetch_channel))
  else $error("fetch request changed before obuf took it");

endmodule

bind alk_tsel_launch alk_tsel_launch_chk u_chk (
    .clk                   (clk),
    .rst                   (rst),
    .enable                (enable),
    .start                 (start),
    .launch                (launch),
    .fail                  (fail),
    .flush_go              (flush_go),
    .chan_head_ready       (chan_head_ready),
    .fetch_valid           (fetch_valid),
    .fetch_ready           (fetch_ready),
    .fetch_data            (fetch_data),
    .known                 (known),
    .head_valid_reg        (head_valid_reg),
    .window                (window),
    .class_chan_reg        (class_chan_reg),
    .inflight_reg          (inflight_reg),
    .gate_state            (gate_state),
    .skip                  (skip),
    .credit_ok             (credit_ok),
    .g_chan_0_head_class   (head_class[0]),
    .g_chan_1_head_class   (head_class[1]),
    .g_chan_0_head_duration(head_duration[0]),
    .g_chan_1_head_duration(head_duration[1])
);
bind alk_tsel_gate alk_tsel_gate_chk u_chk (.*);
bind alk_tsel_egress alk_tsel_chk u_chk (.*);

bind alk_tsel_egress alk_drain_chk u_hold_drain_chk (
    .clk_core(clk_core),
    .core_rst(port_rst_core),
    .mac_clk (mac_clk),
    .mac_rst (port_rst_mac),
    .push    (hold_evt_valid && hold_evt_ready),
    .take    (tsel_evt_hold)
);

// credit rules that hold whatever the traffic
module alk_tsel_cbs_chk (
    input logic               clk,
    input logic               rst,
    input logic               enable,
    input logic               sending,
    input logic               waiting,
    input logic               gate_open,
    input logic signed [43:0] credit_reg,
    input logic signed [43:0] hi_reg,
    input logic signed [43:0] lo_reg
);

  a_frozen_closed :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !enable)
      !sending && !gate_open && $past(enable) |=> $stable(credit_reg))
  else $error("credit moved while the gate was closed");

  a_idle_reset :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !enable)
      !sending && gate_open && !waiting && credit_reg > 0 |=> credit_reg == 0)
  else $error("positive credit kept with nothing waiting");

  a_idle_never_positive :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !enable)
      !sending && gate_open && !waiting && credit_reg <= 0 |=> credit_reg <= 0)
  else $error("credit rose above zero with nothing waiting");

  a_upper :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !enable)
      !sending && $stable(hi_reg) && credit_reg <= hi_reg |=> credit_reg <= hi_reg)
  else $error("credit above hiCredit");

  a_lower :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !enable)
      sending && $stable(lo_reg) && credit_reg >= lo_reg |=> credit_reg >= lo_reg)
  else $error("credit below loCredit");

endmodule

bind alk_tsel_cbs alk_tsel_cbs_chk u_chk (.*);

// pause request release
module alk_tsel_control_chk (
    input logic       clk,
    input logic       rst,
    input logic [7:0] pause_req,
    input logic [7:0] pfc_req,
    input logic       fetch,
    input logic [1:0] first_waiting,
    input logic       release_now,
    input logic       forced_wait
);

  logic [7:0] pfc_last;
  logic [7:0] pause_last;
  logic       rst_last;
  logic       fetch_last;

  always_ff @(posedge clk) begin
    pfc_last   <= pfc_req;
    pause_last <= pause_req;
    rst_last   <= rst;
    fetch_last <= fetch;
  end

  a_reset_all_ones :
  assert property (@(posedge clk) rst |-> pfc_req == '1)
  else $error("pfc_req not all ones in reset");

  // every value holds 24 MAC cycles
  a_hold :
  assert property (@(posedge clk) disable iff (rst)
      (pfc_req != pfc_last) |=> (pfc_req == pfc_last) [* 23])
  else $error("pfc_req changed within 24 MAC cycles of its last change");

  a_takes_request :
  assert property (@(posedge clk) disable iff (rst)
      !rst_last && (pfc_req != pfc_last) |-> pfc_req == pause_last)
  else $error("pfc_req took a value the request did not have");

  a_not_behind_decision :
  assert property (@(posedge clk) disable iff (rst)
      release_now |-> !first_waiting[0] && !fetch_last)
  else $error("pause request released behind a decided express frame or a fetch");

  a_forced_only_pending :
  assert property (@(posedge clk) disable iff (rst) release_now |-> pause_req != pfc_req)
  else $error("release with nothing pending");

endmodule

bind alk_tsel_control alk_tsel_control_chk u_chk (.*);
