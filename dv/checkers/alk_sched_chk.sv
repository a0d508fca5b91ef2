`include "alk_defs.vh"

module alk_sched_chk #(
    parameter int NUM_PORTS = 16
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic [                 `ALK_SLOT_W-1:0] slot_phase,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input logic                                    resv_valid,
    input logic [            `ALK_NUM_CLASSES-1:0] resv_classes,
    input logic [         NUM_PORTS*NUM_PORTS-1:0] resv_map,
    input logic [               NUM_PORTS-1:0]     grant_valid,
    input logic [   NUM_PORTS*`ALK_PORT_W-1:0]     grant_out,
    input logic [  NUM_PORTS*`ALK_CLASS_W-1:0]     grant_class,
    input logic [               NUM_PORTS-1:0]     xbar_sel_valid,
    input logic [   NUM_PORTS*`ALK_PORT_W-1:0]     xbar_sel_in
);

  localparam int N = NUM_PORTS;
  localparam int PW = `ALK_PORT_W;
  localparam int CW = `ALK_CLASS_W;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int SLOT = `ALK_CELL_BEATS;
  localparam int L_IBUF = `ALK_L_IBUF;
  localparam int SEL_START = (L_IBUF + SLOT - 1) % SLOT;
  localparam int LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;

  // matching summaries
  logic         grant_clash;
  logic         sel_clash;
  logic         grant_range;
  logic         sel_range;
  logic [N-1:0] granted_valid;
  logic [N*PW-1:0] granted_in;

  always_comb begin
    grant_clash   = 1'b0;
    sel_clash     = 1'b0;
    grant_range   = 1'b1;
    sel_range     = 1'b1;
    granted_valid = '0;
    granted_in    = '0;
    for (int a = 0; a < N; a++) begin
      if (grant_valid[a] && grant_out[a*PW+:PW] >= N) grant_range = 1'b0;
      if (xbar_sel_valid[a] && xbar_sel_in[a*PW+:PW] >= N) sel_range = 1'b0;
      for (int b = a + 1; b < N; b++) begin
        if (grant_valid[a] && grant_valid[b] && grant_out[a*PW+:PW] == grant_out[b*PW+:PW])
          grant_clash = 1'b1;
        if (xbar_sel_valid[a] && xbar_sel_valid[b] &&
            xbar_sel_in[a*PW+:PW] == xbar_sel_in[b*PW+:PW])
          sel_clash = 1'b1;
      end
      for (int b = 0; b < N; b++) begin
        if (grant_valid[b] && grant_out[b*PW+:PW] == a) begin
          granted_valid[a]       = 1'b1;
          granted_in[a*PW+:PW]   = PW'(b);
        end
      end
    end
  end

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

  // reserved pairs that must be connected, from the sample at phase 0
  logic [   N-1:0] want_valid;
  logic [N*PW-1:0] want_in;
  logic [N*CW-1:0] want_class;
  logic [   N-1:0] held_valid;
  logic [N*PW-1:0] held_in;
  logic [N*CW-1:0] held_class;
  logic            map_clash;

  always_comb begin
    want_valid = '0;
    want_in    = '0;
    want_class = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (resv_map[o*N+i]) begin
          want_in[o*PW+:PW] = PW'(i);
          for (int c = 0; c < NC; c++) begin
            automatic int b = (i * N + o) * NC + c;
            automatic logic was_granted = prev_valid[i] && prev_out[i*PW+:PW] == PW'(o) &&
                prev_class[i*CW+:CW] == CW'(c);
            if (resv_valid && resv_classes[c] && (was_granted ? elig_after[b] : elig[b])) begin
              want_valid[o] = 1'b1;
              want_class[o*CW+:CW] = CW'(c);
            end
          end
        end
      end
    end
  end

  // doubly reserved input or output
  alk_resv_map_chk #(
      .NUM_PORTS(N)
  ) u_map (
      .resv_map(resv_map),
      .clash   (map_clash)
  );

  always_ff @(posedge clk) begin
    if (rst) begin
      held_valid <= '0;
    end else if (slot_phase == 3'd0) begin
      held_valid <= want_valid;
      held_in    <= want_in;
      held_class <= want_class;
    end
  end

  logic resv_miss;

  always_comb begin
    resv_miss = 1'b0;
    for (int o = 0; o < N; o++) begin
      automatic int r = int'(held_in[o*PW+:PW]);
      if (held_valid[o] && !(grant_valid[r] && grant_out[r*PW+:PW] == PW'(o) &&
                             grant_class[r*CW+:CW] == held_class[o*CW+:CW]))
        resv_miss = 1'b1;
    end
  end

  // cycles since reset, so that history checks skip the reset
  int unsigned since_reset;

  always_ff @(posedge clk) begin
    if (rst) since_reset <= 0;
    else if (since_reset < 1000) since_reset <= since_reset + 1;
  end

  // single expression forms for the proof tools
  always @(posedge clk) begin
    if (!rst) begin
      a_grant_one_to_one_imm :
      assert (!grant_clash)
      else $error("alk_sched: two inputs granted the same output");
      a_sel_one_to_one_imm :
      assert (!sel_clash)
      else $error("alk_sched: one input selected by two outputs");
      a_grant_phase_imm :
      assert (grant_valid == '0 || slot_phase == 3'd7)
      else $error("alk_sched: grant outside phase 7");
      a_resv_connected_imm :
      assert (slot_phase != 3'd7 || since_reset < SLOT || !resv_miss)
      else $error("alk_sched: a reserved pair with an eligible cell is not connected");
      a_resv_distinct_imm :
      assert (slot_phase != 3'd0 || !resv_valid || !map_clash)
      else $error("alk_sched: window reserves one input or output twice");
    end
  end

  // the proof tools read the immediate forms above only, from a reset start
`ifdef FORMAL
  logic formal_started = 1'b0;

  always @(posedge clk) begin
    formal_started <= 1'b1;
    if (!formal_started) assume (rst);
  end
`else

  a_grant_one_to_one :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (grant_valid != '0) |-> !grant_clash);

  a_sel_one_to_one :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (xbar_sel_valid != '0) |-> !sel_clash);

  a_grant_phase :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (grant_valid != '0) |-> slot_phase == 3'd7);

  a_resv_connected :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (slot_phase == 3'd7 && since_reset >= SLOT) |-> !resv_miss);

  a_grant_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) grant_range && sel_range);

  a_phase_after_reset :
  assert property (@(posedge clk) $fell(rst) |-> slot_phase == 3'd0);

  a_phase_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      !$past(rst) |-> slot_phase == 3'($past(slot_phase) + 1));

  a_sel_changes_at_slot_edge :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      (since_reset > 1) && ($changed(xbar_sel_valid) || $changed(xbar_sel_in))
      |-> slot_phase == 3'(SEL_START));

  for (genvar g = 0; g < N; g++) begin : g_out
    a_sel_follows_grant :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        (since_reset > L_IBUF + 1) && slot_phase == 3'(SEL_START)
        |-> xbar_sel_valid[g] == $past(granted_valid[g], L_IBUF) &&
            (!xbar_sel_valid[g] ||
             xbar_sel_in[g*PW+:PW] == $past(granted_in[g*PW+:PW], L_IBUF)));

    a_sel_held :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        $rose(xbar_sel_valid[g]) |=> (xbar_sel_valid[g] && $stable(xbar_sel_in[g*PW+:PW]))[*7]);
  end

  // the lock length is counted in a 4 bit slot counter
  initial begin
    assert ((LOCK_CYCLES + SLOT - 2) / SLOT < 16)
    else $fatal(1, "alk_sched: lock length does not fit its counter");
    assert (L_IBUF >= 2)
    else $fatal(1, "alk_sched: select delay line needs ALK_L_IBUF of 2 or more");
  end

`endif

endmodule

bind alk_sched_match alk_sched_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_sched_chk (
    .clk           (clk),
    .rst           (rst),
    .slot_phase    (slot_phase),
    .elig          (elig),
    .elig_after    (elig_after),
    .resv_valid    (resv_valid),
    .resv_classes  (resv_classes),
    .resv_map      (resv_map),
    .grant_valid   (grant_valid),
    .grant_out     (grant_out),
    .grant_class   (grant_class),
    .xbar_sel_valid(xbar_sel_valid),
    .xbar_sel_in   (xbar_sel_in)
);
