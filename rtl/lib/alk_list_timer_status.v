`include "alk_defs.vh"

module alk_list_timer_status #(
    parameter LEN_W = 11
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [`ALK_STIME_W-1:0] sched_now,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    commit_taken,
    input  wire                    change_error,
    input  wire                    took_swap,
    input  wire [`ALK_STIME_W-1:0] took_from,
    input  wire [`ALK_EPOCH_W-1:0] took_epoch,
    input  wire [`ALK_STIME_W-1:0] adm_base,
    input  wire [`ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [`ALK_CYCLE_W-1:0] adm_ext,
    input  wire [       LEN_W-1:0] adm_len,
    input  wire                    adm_enable,
    output wire                    pending,
    output wire [`ALK_STIME_W-1:0] oper_base,
    output wire [`ALK_CYCLE_W-1:0] oper_cycle,
    output wire [`ALK_CYCLE_W-1:0] oper_ext,
    output wire [       LEN_W-1:0] oper_len,
    output wire                    oper_valid,
    output wire                    bank_swap
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam CW = `ALK_CYCLE_W;

  reg              pending_reg;
  reg              oper_valid_reg;
  reg  [   TW-1:0] oper_base_reg;
  reg  [   CW-1:0] oper_cycle_reg;
  reg  [   CW-1:0] oper_ext_reg;
  reg  [LEN_W-1:0] oper_len_reg;
  reg              bank_swap_reg;
  reg              swap_wait_reg;
  reg  [      1:0] swap_settle_reg;
  reg  [   TW-1:0] swap_time_reg;
  reg  [   EW-1:0] swap_epoch_reg;
  reg              high_gt_reg;
  reg              high_eq_reg;
  reg              low_ge_reg;
  reg              epoch_eq_reg;
  reg              took_swap_reg;
  reg  [   TW-1:0] took_from_reg;
  reg  [   EW-1:0] took_epoch_reg;
  wire [   TW-1:0] swap_time;
  wire [   EW-1:0] swap_epoch;
  wire             reached;

  assign pending    = pending_reg;
  assign oper_base  = oper_base_reg;
  assign oper_cycle = oper_cycle_reg;
  assign oper_ext   = oper_ext_reg;
  assign oper_len   = oper_len_reg;
  assign oper_valid = oper_valid_reg;
  assign bank_swap  = bank_swap_reg;

  // The instant of a hand-over is written a cycle late, and the compares take it from the
  // hand-over registers in that cycle. The hand-over comes late from the walker, and this keeps
  // it off the enables of the instant's registers.
  always @(posedge clk) begin
    took_from_reg  <= took_from;
    took_epoch_reg <= took_epoch;
    if (took_swap_reg) begin
      swap_time_reg  <= took_from_reg;
      swap_epoch_reg <= took_epoch_reg;
    end
  end

  assign swap_time  = took_swap_reg ? took_from_reg : swap_time_reg;
  assign swap_epoch = took_swap_reg ? took_epoch_reg : swap_epoch_reg;

  // schedule time has reached the instant of the change
  always @(posedge clk) begin
    high_gt_reg  <= sched_now[63:32] > swap_time[63:32];
    high_eq_reg  <= sched_now[63:32] == swap_time[63:32];
    low_ge_reg   <= sched_now[31:0] >= swap_time[31:0];
    epoch_eq_reg <= sched_epoch == swap_epoch;
  end

  // the compares lag the instant by two cycles, so they are ignored until they have settled
  assign reached = swap_wait_reg && swap_settle_reg[1] && epoch_eq_reg && (high_gt_reg || (high_eq_reg && low_ge_reg));

  always @(posedge clk) begin
    if (rst) begin
      swap_wait_reg   <= 1'b0;
      swap_settle_reg <= 2'b00;
      took_swap_reg   <= 1'b0;
      pending_reg     <= 1'b0;
      oper_valid_reg  <= 1'b0;
      oper_base_reg   <= {TW{1'b0}};
      oper_cycle_reg  <= {CW{1'b0}};
      oper_ext_reg    <= {CW{1'b0}};
      oper_len_reg    <= {LEN_W{1'b0}};
      bank_swap_reg   <= 1'b0;
    end else begin
      bank_swap_reg   <= 1'b0;
      swap_settle_reg <= {swap_settle_reg[0], swap_wait_reg};
      took_swap_reg   <= took_swap;

      if (reached) begin
        swap_wait_reg  <= 1'b0;
        pending_reg    <= 1'b0;
        oper_valid_reg <= adm_enable;
        oper_base_reg  <= adm_base;
        oper_cycle_reg <= adm_cycle;
        oper_ext_reg   <= adm_ext;
        oper_len_reg   <= adm_len;
        bank_swap_reg  <= 1'b1;
      end

      if (commit_taken) begin
        pending_reg <= 1'b1;
      end
      if (change_error) begin
        pending_reg <= 1'b0;
      end

      if (took_swap) begin
        swap_wait_reg <= 1'b1;
      end
    end
  end

endmodule
