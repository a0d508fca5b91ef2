`include "alk_defs.vh"

// resets and time steps, seen at the switch boundary
module alk_switch_cover #(
    parameter int NUM_PORTS = 16
) (
    input logic                 clk_core,
    input logic                 rst_core,
    input logic [NUM_PORTS-1:0] mac_clk,
    input logic [NUM_PORTS-1:0] mac_rst,
    input logic [NUM_PORTS-1:0] s_rx_tvalid,
    input logic [NUM_PORTS-1:0] m_txe_tvalid,
    input logic [NUM_PORTS-1:0] m_txp_tvalid,
    input logic                 s_axil_arvalid,
    input logic                 s_axil_awvalid,
    input logic                 step_apply,
    input logic                 resv_valid,
    input logic [NUM_PORTS*NUM_PORTS-1:0] resv_map
);

  logic traffic;
  logic rst_core_last;

  assign traffic = (s_rx_tvalid != '0) || (m_txe_tvalid != '0) || (m_txp_tvalid != '0);

  always_ff @(posedge clk_core) rst_core_last <= rst_core;

  c_step_in_window :
  cover property (@(posedge clk_core) !rst_core && step_apply && resv_valid && resv_map != '0);

  c_core_reset_in_traffic :
  cover property (@(posedge clk_core) rst_core && !rst_core_last && traffic && mac_rst == '0);

  c_core_access_first_cycle :
  cover property (@(posedge clk_core)
      !rst_core && rst_core_last && (s_axil_arvalid || s_axil_awvalid));

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic mac_rst_last;
    logic others_quiet;
    logic traffic_last;

    // the outputs are held off from the reset input on, so traffic is taken from the cycle before
    always_ff @(posedge mac_clk[p]) begin
      mac_rst_last <= mac_rst[p];
      traffic_last <= s_rx_tvalid[p] || m_txe_tvalid[p] || m_txp_tvalid[p];
    end

    assign others_quiet = !rst_core && ((mac_rst & ~(NUM_PORTS'(1) << p)) == '0);

    c_mac_reset_in_traffic :
    cover property (@(posedge mac_clk[p])
        mac_rst[p] && !mac_rst_last && others_quiet && traffic_last);

    c_mac_access_first_cycle :
    cover property (@(posedge mac_clk[p]) !mac_rst[p] && mac_rst_last && s_rx_tvalid[p]);
  end

endmodule

// reservation windows against eligibility, sampled where the scheduler samples them
module alk_sched_cover #(
    parameter int NUM_PORTS = 16
) (
    input logic                                            clk,
    input logic                                            rst,
    input logic [                         `ALK_SLOT_W-1:0] slot_phase,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic                                            resv_valid,
    input logic [                    `ALK_NUM_CLASSES-1:0] resv_classes,
    input logic [                 NUM_PORTS*NUM_PORTS-1:0] resv_map,
    input logic [                           NUM_PORTS-1:0] grant_valid,
    input logic [               NUM_PORTS*`ALK_PORT_W-1:0] grant_out
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;

  // per pair summaries of this sample
  logic [N*N-1:0] pair_resv;
  logic [N*N-1:0] pair_ready;
  logic [N*N-1:0] pair_any;

  always_comb begin
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        pair_resv[o*N+i]  = resv_valid && resv_map[o*N+i];
        pair_ready[o*N+i] = 1'b0;
        pair_any[o*N+i]   = 1'b0;
        for (int c = 0; c < NC; c++) begin
          if (resv_classes[c] && elig[(i*N+o)*NC+c]) pair_ready[o*N+i] = 1'b1;
          if (elig[(i*N+o)*NC+c]) pair_any[o*N+i] = 1'b1;
        end
      end
    end
  end

  // the two previous samples
  logic [N*N-1:0] resv_last;
  logic [N*N-1:0] ready_last;
  logic [N*N-1:0] ready_before;
  logic [N*N-1:0] classes_ready_last;

  // inputs and outputs of empty reserved pairs in the slot being matched
  logic [N-1:0] lent_in;
  logic [N-1:0] lent_out;

  always_ff @(posedge clk) begin
    if (rst) begin
      resv_last    <= '0;
      ready_last   <= '0;
      ready_before <= '0;
      lent_in      <= '0;
      lent_out     <= '0;
    end else if (slot_phase == '0) begin
      resv_last    <= pair_resv;
      ready_last   <= pair_ready;
      ready_before <= ready_last;
      for (int o = 0; o < N; o++) begin
        lent_out[o] <= 1'b0;
        for (int i = 0; i < N; i++) begin
          if (pair_resv[o*N+i] && !pair_ready[o*N+i]) lent_out[o] <= 1'b1;
        end
      end
      for (int i = 0; i < N; i++) begin
        lent_in[i] <= 1'b0;
        for (int o = 0; o < N; o++) begin
          if (pair_resv[o*N+i] && !pair_ready[o*N+i]) lent_in[i] <= 1'b1;
        end
      end
    end
  end

  // the window's cell became eligible in the slot before the window opened. A burst needs every
  // input but the output's own, since a frame never leaves by the port it came in on.
  logic early_arrival;
  logic burst_at_open;

  always_comb begin
    early_arrival = 1'b0;
    burst_at_open = 1'b0;
    for (int p = 0; p < N * N; p++) begin
      if (pair_resv[p] && !resv_last[p] && pair_ready[p] && ready_last[p] && !ready_before[p])
        early_arrival = 1'b1;
    end
    for (int o = 0; o < N; o++) begin
      automatic logic opens = 1'b0;
      automatic logic every_input = 1'b1;
      for (int i = 0; i < N; i++) begin
        if (pair_resv[o*N+i] && !resv_last[o*N+i]) opens = 1'b1;
        if (i != o && !pair_any[o*N+i]) every_input = 1'b0;
      end
      if (opens && every_input) burst_at_open = 1'b1;
    end
  end

  logic lent_granted;

  always_comb begin
    lent_granted = 1'b0;
    for (int i = 0; i < N; i++) begin
      if (grant_valid[i] && (lent_in[i] || lent_out[int'(grant_out[i*PW+:PW])])) lent_granted = 1'b1;
    end
  end

  c_resv_early_arrival :
  cover property (@(posedge clk) disable iff (rst) slot_phase == '0 && early_arrival);

  c_resv_lent :
  cover property (@(posedge clk) disable iff (rst) slot_phase == 3'd7 && lent_granted);

  c_burst_all_inputs_at_open :
  cover property (@(posedge clk) disable iff (rst) slot_phase == '0 && burst_at_open);

endmodule

// a maximum-size best-effort frame held back by the guard band of a closing gate
module alk_tsel_cover (
    input logic                                          clk,
    input logic                                          rst,
    input logic [                   `ALK_NUM_CLASSES-1:0] gate_state,
    input logic [                   `ALK_NUM_CLASSES-1:0] known,
    input logic [                   `ALK_NUM_CLASSES-1:0] head_valid_reg,
    input logic [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0]        head_len_reg,
    input logic [                   `ALK_NUM_CLASSES-1:0] class_chan_reg,
    input logic [                   `ALK_NUM_CLASSES-1:0] fit_express,
    input logic [                   `ALK_NUM_CLASSES-1:0] fit_preempt
);

  localparam int NC = `ALK_NUM_CLASSES;
  localparam int LW = `ALK_LEN_W;
  localparam int MaxFrame = 1518;

  logic long_frame_held;

  always_comb begin
    long_frame_held = 1'b0;
    for (int c = 0; c < NC; c++) begin
      if (gate_state[c] && known[c] && head_valid_reg[c] && int'(head_len_reg[c*LW+:LW]) >= MaxFrame
          && !(class_chan_reg[c] ? fit_preempt[c] : fit_express[c]))
        long_frame_held = 1'b1;
    end
  end

  c_long_frame_guard :
  cover property (@(posedge clk) disable iff (rst) long_frame_held);

endmodule

bind alk_switch alk_switch_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_cover (
    .clk_core      (clk_core),
    .rst_core      (rst_core),
    .mac_clk       (mac_clk),
    .mac_rst       (mac_rst),
    .s_rx_tvalid   (s_rx_tvalid),
    .m_txe_tvalid  (m_txe_tvalid),
    .m_txp_tvalid  (m_txp_tvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_awvalid(s_axil_awvalid),
    .step_apply    (step_apply),
    .resv_valid    (u_sched.resv_valid),
    .resv_map      (u_sched.resv_map)
);

bind alk_sched_match alk_sched_cover #(
    .NUM_PORTS(NUM_PORTS)
) u_cover (
    .clk         (clk),
    .rst         (rst),
    .slot_phase  (slot_phase),
    .elig        (elig),
    .resv_valid  (resv_valid),
    .resv_classes(resv_classes),
    .resv_map    (resv_map),
    .grant_valid (grant_valid),
    .grant_out   (grant_out)
);

bind alk_tsel_launch alk_tsel_cover u_cover (
    .clk           (clk),
    .rst           (rst),
    .gate_state    (gate_state),
    .known         (known),
    .head_valid_reg(head_valid_reg),
    .head_len_reg  (head_len_reg),
    .class_chan_reg(class_chan_reg),
    .fit_express   (fetch_fit[0]),
    .fit_preempt   (fetch_fit[1])
);
