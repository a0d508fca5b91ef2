`include "alk_defs.vh"
`include "alk_time.vh"

module alk_time_step (
    input  wire                        clk,
    input  wire                        rst,
    input  wire [    `ALK_STIME_W-1:0] sched_now,
    input  wire [    `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire [                 8:0] ns_advance,
    input  wire                        advance_carry,
    input  wire [                 7:0] next_incr_ns,
    input  wire                        step_req,
    input  wire [    `ALK_STIME_W-1:0] step_req_offset,
    input  wire                        set_valid,
    input  wire [`ALK_TIME_FULL_W-1:0] set_value,
    output wire                        step_pending,
    output wire                        step_ready,
    output wire                        step_near,
    output wire [    `ALK_STIME_W-1:0] step_at,
    output wire [    `ALK_STIME_W-1:0] step_offset,
    output wire [    `ALK_EPOCH_W-1:0] step_epoch,
    output wire                        step_apply,
    output wire [      `ALK_SEC_W-1:0] step_sec,
    output wire [                29:0] step_ns,
    output wire                        evt_step_refused,
    output wire                        set_apply,
    output wire                        set_busy,
    output wire [`ALK_TIME_FULL_W-1:0] set_time,
    output wire [    `ALK_STIME_W-1:0] set_flat,
    output wire [    `ALK_EPOCH_W-1:0] set_epoch
);

  localparam TW = `ALK_STIME_W;
  localparam EW = `ALK_EPOCH_W;
  localparam SW = `ALK_SEC_W;
  localparam REMAIN_W = 18;
  localparam [31:0] LEAD = `ALK_STEP_LEAD_NS;
  localparam [30:0] NS_PER_SEC = 31'd1000000000;
  localparam [5:0] GUARD = 6'd32;
  localparam [REMAIN_W-1:0] NEAR = `ALK_TM_STEP_NEAR_NS;

  localparam [2:0] SP_IDLE = 3'd0;
  localparam [2:0] SP_START = 3'd1;
  localparam [2:0] SP_DIVIDE = 3'd2;
  localparam [2:0] SP_SIGN = 3'd3;
  localparam [2:0] SP_READY = 3'd4;
  localparam [2:0] SP_NEGATE = 3'd5;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOW = 2'd1;
  localparam [1:0] ST_HIGH = 2'd2;
  localparam [1:0] ST_APPLY = 2'd3;

  reg  [                 2:0] step_state_reg;
  reg                         pending_reg;
  reg  [              TW-1:0] at_reg;
  reg  [              TW-1:0] offset_reg;
  reg  [              EW-1:0] epoch_reg;
  reg  [        REMAIN_W-1:0] remain_reg;
  reg                         negative_reg;
  reg  [              TW-1:0] magnitude_reg;
  reg  [                31:0] negate_low_reg;
  reg  [                31:0] negate_high_reg;
  reg  [                30:0] rem_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  // whole seconds of any 64-bit offset fit in the 48-bit field
  reg  [              TW-1:0] quotient_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [              SW-1:0] minus_quotient_reg;
  reg  [                 6:0] count_reg;
  reg  [              SW-1:0] sec_reg;
  reg  [                29:0] ns_reg;
  reg                         refused_reg;
  reg  [                 5:0] guard_reg;

  reg  [                 1:0] set_state_reg;
  reg  [`ALK_TIME_FULL_W-1:0] set_time_reg;
  reg  [              TW-1:0] addend_reg;
  reg  [                29:0] factor_reg;
  reg  [                32:0] sum_low_reg;
  reg  [              TW-1:0] sum_reg;
  reg  [                 4:0] bit_reg;
  reg                         set_apply_reg;
  reg  [              EW-1:0] set_epoch_reg;
  reg                         set_lead_reg;
  reg  [        REMAIN_W-1:0] set_remain_reg;
  wire [        REMAIN_W-1:0] set_remain_after;

  wire [                31:0] shifted;
  wire [                31:0] less;
  wire                        take;
  wire                        apply;
  wire [        REMAIN_W-1:0] remain_after;
  reg  [        REMAIN_W-1:0] remain_next;
  wire [        REMAIN_W-1:0] remain_less;
  reg                         reach0_reg;
  reg                         reach1_reg;
  wire                        busy;
  wire [                32:0] lead_low;
  wire [                31:0] lead_high_plus;
  wire [              TW-1:0] lead_at;

  assign busy = (set_state_reg != ST_IDLE) || set_apply_reg || set_lead_reg || pending_reg ||
      (guard_reg != 6'd0);
  assign take = step_req && !busy && !set_valid;

  // step_at is complete at the end of the request cycle, so step_pending can rise in the next
  // one; the high half plus one is formed beside the low add
  assign lead_low = {1'b0, sched_now[31:0]} + {1'b0, LEAD};
  assign lead_high_plus = sched_now[63:32] + 32'd1;
  assign lead_at = {lead_low[32] ? lead_high_plus : sched_now[63:32], lead_low[31:0]};

  // apply in the cycle whose advance reaches step_at, so the old epoch never shows step_at itself.
  // The step apply reaches every register of the master, so the compare is made a cycle ahead
  // with the next increment, for both values of the fraction carry, and the carry picks one.
  assign remain_after = remain_reg - {{(REMAIN_W - 9) {1'b0}}, ns_advance};
  assign remain_less = remain_next - {{(REMAIN_W - 8) {1'b0}}, next_incr_ns};
  assign apply = pending_reg && (step_state_reg == SP_READY) &&
      (advance_carry ? reach1_reg : reach0_reg);

  always @(*) begin
    if (take) begin
      remain_next = LEAD[REMAIN_W-1:0] - {{(REMAIN_W - 9) {1'b0}}, ns_advance};
    end else if (pending_reg) begin
      remain_next = remain_after;
    end else begin
      remain_next = remain_reg;
    end
  end

  always @(posedge clk) begin
    reach0_reg <= remain_less[REMAIN_W-1] || (remain_less == {REMAIN_W{1'b0}});
    reach1_reg <= remain_less[REMAIN_W-1] || (remain_less[REMAIN_W-1:1] == {(REMAIN_W - 1) {1'b0}});
  end

  // The halves of the negated offset are formed in every cycle from the magnitude, so no state
  // decode lies in front of their increments. The high half takes the carry of the low one
  // from a compare with zero.
  always @(posedge clk) begin
    negate_low_reg  <= ~magnitude_reg[31:0] + 32'd1;
    negate_high_reg <= ~magnitude_reg[63:32] + {31'd0, magnitude_reg[31:0] == 32'd0};
  end

  // offset as whole seconds and ns, the seconds rounded down, by shift and subtract
  assign shifted = {rem_reg, magnitude_reg[TW-1]};
  assign less = shifted - {1'b0, NS_PER_SEC};

  always @(posedge clk) begin
    if (rst) begin
      step_state_reg <= SP_IDLE;
      pending_reg    <= 1'b0;
      epoch_reg      <= {EW{1'b0}};
      at_reg         <= {TW{1'b0}};
      offset_reg     <= {TW{1'b0}};
      refused_reg    <= 1'b0;
      guard_reg      <= 6'd0;
    end else begin
      refused_reg <= step_req && !take;
      if (guard_reg != 6'd0) begin
        guard_reg <= guard_reg - 6'd1;
      end
      if (pending_reg) begin
        remain_reg <= remain_after;
      end
      case (step_state_reg)
        SP_IDLE: begin
          if (take) begin
            at_reg         <= lead_at;
            offset_reg     <= step_req_offset;
            negative_reg   <= step_req_offset[TW-1];
            magnitude_reg  <= step_req_offset;
            remain_reg     <= LEAD[REMAIN_W-1:0] - {{(REMAIN_W - 9) {1'b0}}, ns_advance};
            epoch_reg      <= sched_epoch + 1'b1;
            pending_reg    <= 1'b1;
            step_state_reg <= SP_START;
          end
        end
        // a negative offset is negated in two halves after the request
        SP_START: begin
          step_state_reg <= SP_NEGATE;
        end
        SP_NEGATE: begin
          if (negative_reg) begin
            magnitude_reg <= {negate_high_reg, negate_low_reg};
          end
          rem_reg <= 31'd0;
          quotient_reg <= {TW{1'b0}};
          minus_quotient_reg <= {SW{1'b0}};
          count_reg <= 7'd0;
          step_state_reg <= SP_DIVIDE;
        end
        SP_DIVIDE: begin
          if (!less[31]) begin
            rem_reg <= less[30:0];
          end else begin
            rem_reg <= shifted[30:0];
          end
          quotient_reg <= {quotient_reg[TW-2:0], !less[31]};
          // minus the quotient beside it, where -(2q + 1) is ~q shifted up over a one
          minus_quotient_reg <= less[31] ? {minus_quotient_reg[SW-2:0], 1'b0} :
              {~quotient_reg[SW-2:0], 1'b1};
          magnitude_reg <= {magnitude_reg[TW-2:0], 1'b0};
          count_reg <= count_reg + 7'd1;
          if (count_reg == 7'd63) begin
            step_state_reg <= SP_SIGN;
          end
        end
        SP_SIGN: begin
          // a negative offset takes the next whole second down and the ns above it
          if (negative_reg && rem_reg != 31'd0) begin
            sec_reg <= ~quotient_reg[SW-1:0];
            ns_reg  <= NS_PER_SEC[29:0] - rem_reg[29:0];
          end else if (negative_reg) begin
            sec_reg <= minus_quotient_reg;
            ns_reg  <= 30'd0;
          end else begin
            sec_reg <= quotient_reg[SW-1:0];
            ns_reg  <= rem_reg[29:0];
          end
          step_state_reg <= SP_READY;
        end
        default: begin
          if (apply) begin
            pending_reg    <= 1'b0;
            guard_reg      <= GUARD;
            step_state_reg <= SP_IDLE;
          end
        end
      endcase
      // a time set drops a pending step
      if (set_apply_reg) begin
        pending_reg    <= 1'b0;
        epoch_reg      <= set_epoch_reg;
        guard_reg      <= GUARD;
        step_state_reg <= SP_IDLE;
      end
    end
  end

  // time set: seconds times 10^9 by shift and add, then the ns, two cycles per bit of 10^9
  always @(posedge clk) begin
    if (rst) begin
      set_state_reg <= ST_IDLE;
      set_apply_reg <= 1'b0;
    end else begin
      set_apply_reg <= 1'b0;
      case (set_state_reg)
        ST_IDLE: begin
          if (set_valid) begin
            set_time_reg  <= set_value;
            addend_reg    <= {{(TW - SW) {1'b0}}, set_value[`ALK_TIME_FULL_W-1:64]};
            factor_reg    <= NS_PER_SEC[29:0];
            sum_reg       <= {32'd0, set_value[63:32]};
            bit_reg       <= 5'd0;
            set_state_reg <= ST_LOW;
          end
        end
        ST_LOW: begin
          sum_low_reg <= {1'b0, sum_reg[31:0]} + (factor_reg[0] ? {1'b0, addend_reg[31:0]} : 33'd0);
          set_state_reg <= ST_HIGH;
        end
        ST_HIGH: begin
          sum_reg <= {
            sum_reg[63:32] + (factor_reg[0] ? addend_reg[63:32] : 32'd0) + {31'd0, sum_low_reg[32]},
            sum_low_reg[31:0]
          };
          addend_reg <= {addend_reg[TW-2:0], 1'b0};
          factor_reg <= {1'b0, factor_reg[29:1]};
          bit_reg <= bit_reg + 5'd1;
          set_state_reg <= (bit_reg == 5'd29) ? ST_APPLY : ST_LOW;
        end
        default: begin
          set_apply_reg <= 1'b1;
          set_epoch_reg <= (pending_reg ? epoch_reg : sched_epoch) + 1'b1;
          set_state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // A time set has its own lead, in which a step is refused as during a commit's lead. The set
  // moves every schedule engine, and their calculator requests must drain before a step's begin.
  assign set_remain_after = set_remain_reg - {{(REMAIN_W - 9) {1'b0}}, ns_advance};

  always @(posedge clk) begin
    if (rst) begin
      set_lead_reg   <= 1'b0;
      set_remain_reg <= {REMAIN_W{1'b0}};
    end else if (set_apply_reg) begin
      set_lead_reg   <= 1'b1;
      set_remain_reg <= LEAD[REMAIN_W-1:0];
    end else if (set_lead_reg) begin
      set_lead_reg   <= !set_remain_after[REMAIN_W-1] && (set_remain_after != {REMAIN_W{1'b0}});
      set_remain_reg <= set_remain_after;
    end
  end

  assign step_pending     = pending_reg;
  assign step_ready       = pending_reg && (step_state_reg == SP_READY);
  assign step_near        = pending_reg && (remain_reg < NEAR);
  assign step_at          = at_reg;
  assign step_offset      = offset_reg;
  assign step_epoch       = epoch_reg;
  assign step_apply       = apply;
  assign step_sec         = sec_reg;
  assign step_ns          = ns_reg;
  assign evt_step_refused = refused_reg;
  assign set_apply        = set_apply_reg;
  assign set_busy         = (set_state_reg != ST_IDLE) || set_apply_reg || set_lead_reg;
  assign set_time         = set_time_reg;
  assign set_flat         = sum_reg;
  assign set_epoch        = set_epoch_reg;

endmodule
