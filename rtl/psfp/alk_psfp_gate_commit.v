`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_commit (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       phase,
    input  wire                       commit_valid,
    input  wire [               63:0] commit_time,
    input  wire                       step_pending,
    input  wire [               63:0] step_at,
    input  wire [               63:0] step_offset,
    input  wire                       pending,
    input  wire [  `ALK_SG_GATES-1:0] dirty,
    input  wire [              127:0] adm0_rdata,
    input  wire [`ALK_SGP_CTRL_W-1:0] adm1_rdata,
    output wire                       calc_want,
    input  wire                       calc_ready,
    input  wire                       calc_resp,
    input  wire                       calc_future,
    input  wire [               63:0] calc_start,
    output wire [               63:0] calc_base,
    output wire [               31:0] calc_cycle,
    output wire                       busy,
    output wire                       start,
    output wire                       adm_read,
    output wire                       change_write,
    output wire [ `ALK_SG_GATE_W-1:0] gate,
    output wire [               63:0] change_time,
    output wire [               63:0] current_time,
    output wire                       moved,
    output wire                       change_error
);

  localparam GW = `ALK_SG_GATE_W;
  localparam GN = `ALK_SG_GATES;
  localparam LW = `ALK_SG_LEN_W;
  localparam [31:0] MIN_NS = `ALK_SG_MIN_NS;

  localparam [3:0] C_IDLE = 4'd0;
  localparam [3:0] C_SCAN = 4'd1;
  localparam [3:0] C_ADM = 4'd2;
  localparam [3:0] C_ADM_DATA = 4'd3;
  localparam [3:0] C_REQ = 4'd4;
  localparam [3:0] C_RESP = 4'd5;
  localparam [3:0] C_SUM = 4'd6;
  localparam [3:0] C_WRITE = 4'd7;
  localparam [3:0] C_NEXT = 4'd8;
  localparam [3:0] C_START = 4'd9;
  localparam [3:0] C_MOVE = 4'd10;
  localparam [3:0] C_MOVED = 4'd11;

  reg [3:0] state_reg;
  reg [GN-1:0] commit_set_reg;
  reg [GW-1:0] gate_reg;
  reg [63:0] commit_time_reg;
  reg step_seen_reg;
  reg [63:0] step_at_reg;
  reg [63:0] step_offset_reg;
  reg [2:0] time_at_reg;
  reg [16:0] moved_part_reg[0:3];
  reg [16:0] moved_carry_reg[1:3];
  reg moved_reg;
  wire [3:1] moved_carry;
  integer q;
  reg [63:0] base_reg;
  reg [31:0] cycle_reg;
  reg [63:0] start_reg;
  reg future_reg;
  reg [32:0] sum_lo_reg;
  reg [31:0] start_hi_inc_reg;
  reg same_reg;
  reg [63:0] change_reg;
  reg error_reg;

  wire enable = adm1_rdata[`ALK_SGP_ENABLE];
  wire bad = (adm1_rdata[`ALK_SGP_LEN] == {LW{1'b0}}) || (adm0_rdata[`ALK_SGP_CYCLE] < MIN_NS);
  wire take = (state_reg == C_IDLE) && commit_valid && !pending;

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= C_IDLE;
      commit_set_reg <= {GN{1'b0}};
      gate_reg       <= {GW{1'b0}};
      error_reg      <= 1'b0;
    end else begin
      error_reg <= 1'b0;
      case (state_reg)
        C_IDLE: begin
          if (take) begin
            commit_set_reg <= dirty;
            gate_reg       <= {GW{1'b0}};
            state_reg      <= C_MOVE;
          end
        end
        C_MOVE: begin
          state_reg <= C_MOVED;
        end
        C_MOVED: begin
          state_reg <= C_SCAN;
        end
        C_SCAN: begin
          state_reg <= commit_set_reg[gate_reg] ? C_ADM : C_NEXT;
        end
        C_ADM: begin
          if (phase) begin
            state_reg <= C_ADM_DATA;
          end
        end
        C_ADM_DATA: begin
          if (!enable) begin
            state_reg <= C_WRITE;
          end else if (bad) begin
            error_reg <= 1'b1;
            state_reg <= C_NEXT;
          end else begin
            state_reg <= C_REQ;
          end
        end
        C_REQ: begin
          if (calc_ready) begin
            state_reg <= C_RESP;
          end
        end
        C_RESP: begin
          if (calc_resp) begin
            state_reg <= C_START;
          end
        end
        C_START: begin
          state_reg <= C_SUM;
        end
        C_SUM: begin
          state_reg <= C_WRITE;
        end
        C_WRITE: begin
          if (phase) begin
            state_reg <= C_NEXT;
          end
        end
        default: begin
          gate_reg  <= gate_reg + 1'b1;
          state_reg <= (gate_reg == GN[GW-1:0] - 1'b1) ? C_IDLE : C_SCAN;
        end
      endcase
    end
  end

  // A commit taken while a step is pending has its CurrentTime moved by the step when that time
  // is at or after the step's instant. The sum is formed in 16-bit parts with and without a
  // carry in, and joined a cycle later.
  `include "alk_psfp_cmp.vh"

  assign moved_carry[1] = moved_part_reg[0][16];
  assign moved_carry[2] = moved_carry[1] ? moved_carry_reg[1][16] : moved_part_reg[1][16];
  assign moved_carry[3] = moved_carry[2] ? moved_carry_reg[2][16] : moved_part_reg[2][16];

  always @(posedge clk) begin
    if (rst) begin
      moved_reg <= 1'b0;
    end else if (state_reg == C_MOVED) begin
      moved_reg <= step_seen_reg && !less(time_at_reg);
    end else if (!step_pending) begin
      moved_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      step_seen_reg   <= step_pending;
      step_at_reg     <= step_at;
      step_offset_reg <= step_offset;
    end
    if (state_reg == C_MOVE) begin
      time_at_reg <= half_cmp(commit_time_reg, step_at_reg);
      for (q = 0; q < 4; q = q + 1) begin
        moved_part_reg[q] <= {1'b0, commit_time_reg[q*16+:16]} + {1'b0, step_offset_reg[q*16+:16]};
      end
      for (q = 1; q < 4; q = q + 1) begin
        moved_carry_reg[q] <= {1'b0, commit_time_reg[q*16+:16]} + {1'b0, step_offset_reg[q*16+:16]} +
            17'd1;
      end
    end
  end

  // change time: base in the future, the start of the cycle in progress if it is now, else the next
  // The answer of the calculator is registered before it is compared and added.
  always @(posedge clk) begin
    if (take) begin
      commit_time_reg <= commit_time;
    end
    if (state_reg == C_MOVED && step_seen_reg && !less(time_at_reg)) begin
      commit_time_reg <= {
        moved_carry[3] ? moved_carry_reg[3][15:0] : moved_part_reg[3][15:0],
        moved_carry[2] ? moved_carry_reg[2][15:0] : moved_part_reg[2][15:0],
        moved_carry[1] ? moved_carry_reg[1][15:0] : moved_part_reg[1][15:0],
        moved_part_reg[0][15:0]
      };
    end
    if (state_reg == C_ADM_DATA) begin
      base_reg   <= adm0_rdata[`ALK_SGP_BASE];
      cycle_reg  <= adm0_rdata[`ALK_SGP_CYCLE];
      change_reg <= commit_time_reg;
    end
    if (state_reg == C_RESP) begin
      start_reg  <= calc_start;
      future_reg <= calc_future;
    end
    if (state_reg == C_START) begin
      same_reg         <= start_reg == commit_time_reg;
      sum_lo_reg       <= {1'b0, start_reg[31:0]} + {1'b0, cycle_reg};
      start_hi_inc_reg <= start_reg[63:32] + 32'd1;
    end
    if (state_reg == C_SUM) begin
      if (future_reg || same_reg) begin
        change_reg <= start_reg;
      end else begin
        change_reg <= {sum_lo_reg[32] ? start_hi_inc_reg : start_reg[63:32], sum_lo_reg[31:0]};
      end
    end
  end

  wire unused_adm = &{1'b0, adm0_rdata[`ALK_SGP_EXT], adm1_rdata};

  assign calc_want    = state_reg == C_REQ;
  assign calc_base    = base_reg;
  assign calc_cycle   = cycle_reg;
  assign busy         = state_reg != C_IDLE;
  assign start        = take;
  assign adm_read     = (state_reg == C_ADM) && phase;
  assign change_write = (state_reg == C_WRITE) && phase;
  assign gate         = gate_reg;
  assign change_time  = change_reg;
  assign current_time = commit_time_reg;
  assign moved        = moved_reg;
  assign change_error = error_reg;

endmodule
