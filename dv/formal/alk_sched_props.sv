`include "alk_defs.vh"

module alk_sched_props #(
    parameter int NUM_PORTS = 16
) (
    input logic                                            clk,
    input logic                                            rst,
    input logic [                         `ALK_SLOT_W-1:0] slot_phase,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input logic                                            resv_valid,
    input logic [                    `ALK_NUM_CLASSES-1:0] resv_classes,
    input logic [                 NUM_PORTS*NUM_PORTS-1:0] resv_map,
    input logic [                           NUM_PORTS-1:0] grant_valid,
    input logic [               NUM_PORTS*`ALK_PORT_W-1:0] grant_out,
    input logic [              NUM_PORTS*`ALK_CLASS_W-1:0] grant_class
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int CW = `ALK_CLASS_W;
  localparam int VW = N * N * NC;
  localparam int SLOT = `ALK_CELL_BEATS;
  localparam int LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;
  localparam int FIRST_GAP = LOCK_CYCLES + SLOT - 1;

  // last grant, as the scheduler sees it at the next sample
  logic [   N-1:0] prev_valid;
  logic [N*PW-1:0] prev_out;
  logic [N*CW-1:0] prev_class;

  always_ff @(posedge clk) begin
    if (rst) prev_valid <= '0;
    else prev_valid <= grant_valid;
    prev_out   <= grant_out;
    prev_class <= grant_class;
  end

  // corrected sample, [(in*N+out)*NC+class]
  logic [VW-1:0] want_elig;
  logic [VW-1:0] want_first;
  logic [VW-1:0] snap_elig;
  logic [VW-1:0] snap_first;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int o = 0; o < N; o++) begin
        for (int c = 0; c < NC; c++) begin
          automatic int b = (i * N + o) * NC + c;
          automatic logic was_granted = prev_valid[i] && prev_out[i*PW+:PW] == PW'(o) &&
              prev_class[i*CW+:CW] == CW'(c);
          want_elig[b]  = was_granted ? elig_after[b] : elig[b];
          want_first[b] = was_granted ? head_last[b] : head_first[b];
        end
      end
    end
  end

  logic          snap_resv;
  logic [  NC-1:0] snap_classes;
  logic [ N*N-1:0] snap_map;

  always_ff @(posedge clk) begin
    if (slot_phase == '0) begin
      snap_elig    <= want_elig;
      snap_first   <= want_first;
      snap_resv    <= resv_valid;
      snap_classes <= resv_classes;
      snap_map     <= resv_map;
    end
  end

  // granted VOQ of every input, and first cells per output; a reserved class on its reserved pair
  // passes the lock but still sets it
  logic [N-1:0] requested;
  logic [N-1:0] first_to;
  logic [N-1:0] first_free;

  always_comb begin
    first_to   = '0;
    first_free = '0;
    for (int i = 0; i < N; i++) begin
      automatic int b = (i * N + int'(grant_out[i*PW+:PW])) * NC + int'(grant_class[i*CW+:CW]);
      requested[i] = (b < VW) && snap_elig[b];
      for (int o = 0; o < N; o++) begin
        if (grant_valid[i] && grant_out[i*PW+:PW] == PW'(o) && b < VW && snap_first[b]) begin
          first_to[o] = 1'b1;
          if (!(snap_resv && snap_map[o*N+i] && snap_classes[grant_class[i*CW+:CW]]))
            first_free[o] = 1'b1;
        end
      end
    end
  end

  // cycles since the last first cell granted to each output
  int unsigned since_first[N];

  always_ff @(posedge clk) begin
    for (int o = 0; o < N; o++) begin
      if (rst) since_first[o] <= 1000;
      else if (first_to[o]) since_first[o] <= 1;
      else if (since_first[o] < 1000) since_first[o] <= since_first[o] + 1;
    end
  end

  for (genvar g = 0; g < N; g++) begin : g_port
    a_grant_requested :
    assert property (@(posedge clk) disable iff (rst !== 1'b0) grant_valid[g] |-> requested[g]);

    a_first_lock :
    assert property (@(posedge clk) disable iff (rst !== 1'b0) first_free[g] |-> since_first[g] >= FIRST_GAP);
  end

endmodule

bind alk_sched_match alk_sched_props #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_sched_props (
    .clk        (clk),
    .rst        (rst),
    .slot_phase (slot_phase),
    .elig       (elig),
    .head_last  (head_last),
    .elig_after (elig_after),
    .head_first (head_first),
    .resv_valid (resv_valid),
    .resv_classes(resv_classes),
    .resv_map   (resv_map),
    .grant_valid(grant_valid),
    .grant_out  (grant_out),
    .grant_class(grant_class)
);
