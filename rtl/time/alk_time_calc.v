`include "alk_defs.vh"

module alk_time_calc #(
    parameter CLIENTS = 18,
    parameter IDX_W   = 5
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [             CLIENTS-1:0] req_valid,
    output wire [             CLIENTS-1:0] req_ready,
    input  wire [CLIENTS*`ALK_STIME_W-1:0] req_base,
    input  wire [CLIENTS*`ALK_CYCLE_W-1:0] req_cycle,
    input  wire [CLIENTS*`ALK_STIME_W-1:0] req_now,
    output wire [             CLIENTS-1:0] resp_valid,
    output wire                            resp_future,
    output wire [        `ALK_STIME_W-1:0] resp_start
);

  localparam TW = `ALK_STIME_W;
  localparam CW = `ALK_CYCLE_W;
  localparam STEPS = TW / 2;
  localparam HALF = (CW + 2) / 2;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIFF = 3'd1;
  localparam [2:0] ST_SIGN = 3'd2;
  localparam [2:0] ST_DIVIDE = 3'd3;
  localparam [2:0] ST_START = 3'd4;
  localparam [2:0] ST_FINISH = 3'd5;

  reg     [        2:0] state_reg;
  reg     [  IDX_W-1:0] client_reg;
  reg     [     TW-1:0] base_reg;
  reg     [     CW-1:0] cycle_reg;
  reg     [     CW+1:0] cycle3_reg;
  reg     [     TW-1:0] now_reg;
  reg     [       32:0] diff_low_reg;
  reg     [     TW-1:0] diff_reg;
  reg                   future_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // the remainder is below the cycle, its top two bits end at zero
  reg     [     CW+1:0] rem_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [        5:0] count_reg;
  reg     [       32:0] start_low_reg;
  reg     [     TW-1:0] start_reg;
  reg     [CLIENTS-1:0] ready_reg;
  reg     [CLIENTS-1:0] resp_reg;

  wire    [CLIENTS-1:0] grant;
  wire    [  IDX_W-1:0] grant_idx;
  wire                  grant_any;
  wire                  take;
  reg     [     TW-1:0] pick_base;
  reg     [     CW-1:0] pick_cycle;
  reg     [     TW-1:0] pick_now;
  integer               i;
  wire    [     CW+1:0] shifted;
  wire    [     CW+2:0] less1;
  wire    [     CW+2:0] less2;
  wire    [     CW+2:0] less3;

  alk_rr_arb #(
      .N    (CLIENTS),
      .IDX_W(IDX_W)
  ) u_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (req_valid),
      .advance  (take),
      .grant    (grant),
      .grant_idx(grant_idx),
      .grant_any(grant_any)
  );

  assign take = (state_reg == ST_IDLE) && grant_any;

  // request of the granted client
  always @(*) begin
    pick_base  = {TW{1'b0}};
    pick_cycle = {CW{1'b0}};
    pick_now   = {TW{1'b0}};
    for (i = 0; i < CLIENTS; i = i + 1) begin
      pick_base  = pick_base | (req_base[i*TW+:TW] & {TW{grant[i]}});
      pick_cycle = pick_cycle | (req_cycle[i*CW+:CW] & {CW{grant[i]}});
      pick_now   = pick_now | (req_now[i*TW+:TW] & {TW{grant[i]}});
    end
  end

  // radix-4 remainder of (now - base) by the cycle, two dividend bits per cycle from the top
  assign shifted = {rem_reg[CW-1:0], diff_reg[TW-1:TW-2]};
  assign less1   = trial(shifted, {2'b0, cycle_reg});
  assign less2   = trial(shifted, {1'b0, cycle_reg, 1'b0});
  assign less3   = trial(shifted, cycle3_reg);

  // a trial subtraction with its sign on top, the upper half formed for both borrows of the lower
  // one, so the three signs settle within the cycle
  function [CW+2:0] trial;
    input [CW+1:0] minuend;
    input [CW+1:0] subtrahend;
    reg [HALF:0] low;
    reg [CW+2-HALF:0] high;
    reg [CW+2-HALF:0] high_borrow;
    begin
      low = {1'b0, minuend[HALF-1:0]} - {1'b0, subtrahend[HALF-1:0]};
      high = {1'b0, minuend[CW+1:HALF]} - {1'b0, subtrahend[CW+1:HALF]};
      high_borrow = {1'b0, minuend[CW+1:HALF]} - {1'b0, subtrahend[CW+1:HALF]} - 1'b1;
      trial = {low[HALF] ? high_borrow : high, low[HALF-1:0]};
    end
  endfunction

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      ready_reg <= {CLIENTS{1'b0}};
      resp_reg  <= {CLIENTS{1'b0}};
    end else begin
      ready_reg <= {CLIENTS{1'b0}};
      resp_reg  <= {CLIENTS{1'b0}};
      case (state_reg)
        ST_IDLE: begin
          if (grant_any) begin
            ready_reg  <= grant;
            client_reg <= grant_idx;
            base_reg   <= pick_base;
            cycle_reg  <= pick_cycle;
            now_reg    <= pick_now;
            state_reg  <= ST_DIFF;
          end
        end
        ST_DIFF: begin
          diff_low_reg <= {1'b0, now_reg[31:0]} + {1'b0, ~base_reg[31:0]} + 33'd1;
          cycle3_reg   <= {2'b0, cycle_reg} + {1'b0, cycle_reg, 1'b0};
          state_reg    <= ST_SIGN;
        end
        ST_SIGN: begin
          // the borrow out of the top half says now < base
          {future_reg, diff_reg} <= {
            ({1'b0, now_reg[63:32]} + {1'b0, ~base_reg[63:32]} + {32'd0, diff_low_reg[32]}) ^ 33'h1_0000_0000,
            diff_low_reg[31:0]
          };
          rem_reg <= {(CW + 2) {1'b0}};
          count_reg <= 6'd0;
          state_reg <= ST_DIVIDE;
        end
        ST_DIVIDE: begin
          if (!less3[CW+2]) begin
            rem_reg <= less3[CW+1:0];
          end else if (!less2[CW+2]) begin
            rem_reg <= less2[CW+1:0];
          end else if (!less1[CW+2]) begin
            rem_reg <= less1[CW+1:0];
          end else begin
            rem_reg <= shifted;
          end
          diff_reg  <= {diff_reg[TW-3:0], 2'b00};
          count_reg <= count_reg + 6'd1;
          if (count_reg == STEPS[5:0] - 6'd1) begin
            state_reg <= ST_START;
          end
        end
        ST_START: begin
          start_low_reg <= {1'b0, now_reg[31:0]} + {1'b0, ~rem_reg[31:0]} + 33'd1;
          state_reg     <= ST_FINISH;
        end
        default: begin
          start_reg <= future_reg ? base_reg :
              {now_reg[63:32] + 32'hFFFF_FFFF + {31'd0, start_low_reg[32]}, start_low_reg[31:0]};
          resp_reg[client_reg] <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  assign req_ready   = ready_reg;
  assign resp_valid  = resp_reg;
  assign resp_future = future_reg;
  assign resp_start  = start_reg;

endmodule
