`include "alk_defs.vh"
`include "alk_tsel.vh"

module alk_tsel_control (
    input  wire                                           clk,
    input  wire                                           rst,
    input  wire                                           ready,
    input  wire [                   `ALK_NUM_CLASSES-1:0] pause_req,
    output wire [                   `ALK_NUM_CLASSES-1:0] pfc_req,
    input  wire                                           fetch,
    input  wire [                                    1:0] first_waiting,
    input  wire                                           preempt_launch,
    input  wire                                           held,
    input  wire [                                   10:0] ahead,
    input  wire                                           fetched_room,
    input  wire [                   `ALK_NUM_CLASSES-1:0] gate_state,
    input  wire [                   `ALK_NUM_CLASSES-1:0] close_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] close_in,
    input  wire [                   `ALK_NUM_CLASSES-1:0] open_valid,
    input  wire [`ALK_NUM_CLASSES*`ALK_TS_TIME_SAT_W-1:0] open_in,
    input  wire                                           step_valid,
    input  wire [                 `ALK_TS_TIME_SAT_W-1:0] step_in,
    input  wire [                  `ALK_TS_ELAPSED_W-1:0] elapsed,
    output wire                                           release_now,
    output wire                                           forced_wait,
    output wire [                                    2:0] forced_count
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam SW = `ALK_TS_TIME_SAT_W;
  localparam BW = 11;
  localparam GW = 19;
  localparam AW = `ALK_TS_AGE_W;
  localparam [AW-1:0] AGE_LAST = `ALK_TS_FORCED_AGE - 1;
  localparam [4:0] HOLD_LAST = `ALK_TS_PFC_HOLD - 1;
  localparam [BW-1:0] SPAN_EXTRA = `ALK_TS_CONTROL_SPAN;

  reg [NC-1:0] pfc_req_reg;
  reg [4:0] hold_count_reg;
  reg [AW-1:0] pending_age_reg;
  reg fetch_seen_reg;
  reg room_reg;
  reg [2:0] forced_count_reg;

  // opening test, one cycle ahead of the release: 5 * (O - R) > 32 * (A + 14) + 61 for every
  // opening O that the control frame could reach, against the replica R of this cycle
  wire [GW-2:0] elapsed_5 = {{(GW - 1 - `ALK_TS_ELAPSED_W - 2) {1'b0}}, elapsed, 2'b00}
      + {{(GW - 1 - `ALK_TS_ELAPSED_W) {1'b0}}, elapsed};
  wire [BW-1:0] span = ahead + SPAN_EXTRA;
  wire [GW-2:0] used = {{(GW - 1 - BW - 5) {1'b0}}, span, 5'd0} + elapsed_5
      + `ALK_TS_CONTROL_FIFTHS;

  function automatic fits_before(input [SW-1:0] left, input [GW-2:0] need);
    reg [GW-2:0] left_5;
    begin
      left_5 = {{(GW - 1 - SW - 2) {1'b0}}, left, 2'b00} + {{(GW - 1 - SW) {1'b0}}, left};
      fits_before = left_5 > need;
    end
  endfunction

  wire [NC-1:0] class_room;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_class
      wire [SW-1:0] open_left = open_in[c*SW+:SW];
      wire [SW-1:0] close_left = close_in[c*SW+:SW];
      wire open_clear = !open_valid[c] || fits_before(open_left, used);
      wire close_clear = !close_valid[c] || fits_before(close_left, used);
      // an open class may close inside the span when the event that opens it next lies beyond
      wire reopens_later = !open_valid[c] || ((open_left > close_left) && open_clear);

      assign class_room[c] = gate_state[c] ? (close_clear || reopens_later) : open_clear;
    end
  endgenerate

  // a pending step opens every class at its instant
  wire step_room = !step_valid || fits_before(step_in, used);
  wire room_next = (class_room == {NC{1'b1}}) && step_room && fetched_room;

  // release
  wire pending = (pause_req != pfc_req_reg);
  wire forced = (pending_age_reg == AGE_LAST);
  wire hold_done = (hold_count_reg == HOLD_LAST);
  wire decided_express = first_waiting[0];
  // A preemptable frame in a hold counts 11 cycles in A, but only from the cycle after its
  // decision, so it holds the release in the cycle its launch shows.
  wire decided_preempt = first_waiting[1] && (!held || preempt_launch) && !forced;
  wire line_clear = !fetch_seen_reg && !decided_express && !decided_preempt;
  wire release_go = pending && hold_done && line_clear && (forced || room_reg || !ready);

  always @(posedge clk) begin
    if (rst) begin
      fetch_seen_reg   <= 1'b0;
      room_reg         <= 1'b0;
      pfc_req_reg      <= {NC{1'b1}};
      hold_count_reg   <= HOLD_LAST;
      pending_age_reg  <= {AW{1'b0}};
      forced_count_reg <= 3'd0;
    end else begin
      fetch_seen_reg <= fetch;
      room_reg       <= room_next;

      if (release_go) begin
        pfc_req_reg    <= pause_req;
        hold_count_reg <= 5'd0;
      end else if (!hold_done) begin
        hold_count_reg <= hold_count_reg + 5'd1;
      end

      if (release_go || !pending) begin
        pending_age_reg <= {AW{1'b0}};
      end else if (!forced) begin
        pending_age_reg <= pending_age_reg + 1'b1;
      end

      if (release_go && forced && ready) begin
        forced_count_reg <= forced_count_reg + 3'd1;
      end
    end
  end

  // the request reads all ones while the port is held in reset, so the partner stays paused
  assign pfc_req      = pfc_req_reg | {NC{rst}};
  assign release_now  = release_go;
  assign forced_wait  = forced && pending;
  assign forced_count = forced_count_reg;

endmodule
