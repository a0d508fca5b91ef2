`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_step (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      step_pending,
    input  wire [              63:0] step_at,
    input  wire [              63:0] step_offset,
    input  wire                      finish,
    input  wire [ `ALK_SG_GATES-1:0] run,
    input  wire [ `ALK_SG_GATES-1:0] pend,
    input  wire                      commit_busy,
    input  wire [`ALK_SG_GATE_W-1:0] commit_gate,
    output wire                      armed,
    output wire [              63:0] target,
    output wire                      calc_want,
    input  wire                      calc_ready,
    input  wire                      calc_resp,
    input  wire                      calc_future,
    input  wire [              63:0] calc_start,
    output wire [              63:0] calc_base,
    output wire [              31:0] calc_cycle,
    output wire                      oper_want,
    input  wire                      oper_grant,
    output wire [`ALK_SG_GATE_W-1:0] oper_gate,
    input  wire [              63:0] oper_change,
    input  wire [              31:0] oper_cycle,
    input  wire [`ALK_SG_POOL_W-1:0] oper_start,
    input  wire [ `ALK_SG_LEN_W-1:0] oper_len,
    output wire                      adm_want,
    input  wire                      adm_grant,
    input  wire [               4:0] adm_init,
    input  wire [              31:0] adm_cycle,
    input  wire [`ALK_SG_POOL_W-1:0] adm_start,
    input  wire [ `ALK_SG_LEN_W-1:0] adm_len,
    input  wire                      adm_enable,
    input  wire [              63:0] adm_change,
    output wire                      pool_want,
    input  wire                      pool_grant,
    output wire [`ALK_SG_POOL_W-1:0] pool_addr,
    input  wire [               4:0] pool_state,
    input  wire [              31:0] pool_interval,
    input  wire [              31:0] pool_octet_max,
    input  wire                      sum_clean,
    output wire                      sum_read,
    output wire [`ALK_SG_POOL_W-1:0] sum_addr,
    input  wire [ `ALK_SG_SUM_W-1:0] sum_rdata,
    output wire                      save_want,
    input  wire                      save_grant,
    output wire [`ALK_SG_GATE_W-1:0] save_gate,
    output wire [`ALK_SG_STEP_W-1:0] save_data
);

  localparam GW = `ALK_SG_GATE_W;
  localparam PW = `ALK_SG_POOL_W;
  localparam LW = `ALK_SG_LEN_W;
  localparam UW = `ALK_SG_SUM_W;
  localparam UH = UW - 32;
  localparam BW = 4;
  localparam [BW-1:0] TOP_BIT = LW - 2;

  `include "alk_psfp_cmp.vh"

  // fetch side: operational word, initial state and cycle start of every running gate
  localparam [3:0] A_IDLE = 4'd0;
  localparam [3:0] A_TARGET = 4'd1;
  localparam [3:0] A_SCAN = 4'd2;
  localparam [3:0] A_OPER = 4'd3;
  localparam [3:0] A_ADM = 4'd4;
  localparam [3:0] A_REQ = 4'd5;
  localparam [3:0] A_RESP = 4'd6;
  localparam [3:0] A_HAND = 4'd7;
  localparam [3:0] A_DONE = 4'd8;
  localparam [3:0] A_PICK = 4'd9;
  localparam [3:0] A_DECIDE = 4'd10;

  reg [3:0] a_state_reg;
  reg [GW-1:0] a_gate_reg;
  reg a_last_reg;
  reg [63:0] step_at_in_reg;
  reg [63:0] offset_in_reg;
  reg [16:0] target_part_reg[0:3];
  wire [2:1] target_carry;
  integer q;
  reg [63:0] target_reg;
  reg oper_wait_reg;
  reg adm_wait_reg;
  reg [63:0] a_base_reg;
  reg [31:0] a_cycle_reg;
  reg [PW-1:0] a_start_reg;
  reg [LW-1:0] a_len_reg;
  reg [4:0] a_init_reg;
  reg a_running_reg;
  reg a_pend_reg;
  reg a_admin_reg;
  reg [63:0] a_change_reg;
  reg [31:0] a_adm_cycle_reg;
  reg [PW-1:0] a_adm_start_reg;
  reg [LW-1:0] a_adm_len_reg;
  reg a_adm_enable_reg;
  reg [2:0] a_at_change_reg;
  reg [2:0] a_target_change_reg;
  wire a_use_admin = !less(a_at_change_reg) || !less(a_target_change_reg);
  reg a_future_reg;
  reg [63:0] a_cstart_reg;

  // hand-over register between the two sides
  reg hand_valid_reg;
  reg hand_last_reg;
  reg [GW-1:0] hand_gate_reg;
  reg hand_running_reg;
  reg hand_admin_reg;
  reg hand_future_reg;
  reg [63:0] hand_cstart_reg;
  reg [31:0] hand_cycle_reg;
  reg [PW-1:0] hand_start_reg;
  reg [LW-1:0] hand_len_reg;
  reg [4:0] hand_init_reg;

  // search side
  localparam [3:0] B_IDLE = 4'd0;
  localparam [3:0] B_BASE = 4'd1;
  localparam [3:0] B_BASE_DATA = 4'd2;
  localparam [3:0] B_LIMIT = 4'd3;
  localparam [3:0] B_PROBE = 4'd4;
  localparam [3:0] B_COMPARE = 4'd5;
  localparam [3:0] B_FOUND = 4'd6;
  localparam [3:0] B_POOL = 4'd7;
  localparam [3:0] B_OFFSET = 4'd8;
  localparam [3:0] B_NEXT_LO = 4'd9;
  localparam [3:0] B_NEXT_HI = 4'd10;
  localparam [3:0] B_SAVE = 4'd11;
  localparam [3:0] B_BASE_WAIT = 4'd12;
  localparam [3:0] B_PROBE_WAIT = 4'd13;

  reg [3:0] b_state_reg;
  reg b_last_reg;
  reg armed_reg;
  reg pool_wait_reg;
  reg pool_data_reg;

  wire take_hand = hand_valid_reg && (b_state_reg == B_IDLE);

  always @(posedge clk) begin
    if (rst) begin
      a_state_reg   <= A_IDLE;
      a_gate_reg    <= {GW{1'b0}};
      oper_wait_reg <= 1'b0;
      adm_wait_reg  <= 1'b0;
    end else begin
      oper_wait_reg <= oper_grant;
      adm_wait_reg  <= adm_grant;
      case (a_state_reg)
        A_IDLE: begin
          if (step_pending) begin
            a_gate_reg  <= {GW{1'b0}};
            a_state_reg <= A_TARGET;
          end
        end
        A_TARGET: begin
          a_state_reg <= A_SCAN;
        end
        A_SCAN: begin
          if (!commit_busy || (commit_gate > a_gate_reg)) begin
            if (pend[a_gate_reg]) begin
              a_state_reg <= A_ADM;
            end else begin
              a_state_reg <= run[a_gate_reg] ? A_OPER : A_HAND;
            end
          end
        end
        A_OPER: begin
          if (oper_wait_reg) begin
            a_state_reg <= a_pend_reg ? A_REQ : A_ADM;
          end
        end
        A_ADM: begin
          if (adm_wait_reg) begin
            a_state_reg <= a_pend_reg ? A_PICK : A_REQ;
          end
        end
        A_PICK: begin
          a_state_reg <= A_DECIDE;
        end
        A_DECIDE: begin
          if (a_use_admin) begin
            a_state_reg <= a_adm_enable_reg ? A_REQ : A_HAND;
          end else begin
            a_state_reg <= a_running_reg ? A_OPER : A_HAND;
          end
        end
        A_REQ: begin
          if (calc_ready) begin
            a_state_reg <= A_RESP;
          end
        end
        A_RESP: begin
          if (calc_resp) begin
            a_state_reg <= A_HAND;
          end
        end
        A_HAND: begin
          if (!hand_valid_reg || take_hand) begin
            a_gate_reg  <= a_gate_reg + 1'b1;
            a_state_reg <= a_last_reg ? A_DONE : A_SCAN;
          end
        end
        default: begin
          if (finish) begin
            a_state_reg <= A_IDLE;
          end
        end
      endcase
      if (!step_pending && !armed_reg && (a_state_reg != A_IDLE)) begin
        a_state_reg <= A_IDLE;
      end
    end
  end

  // the step's instant in the new time, from inputs taken through registers
  // Both inputs are those of the cycle in which the step was seen, and they hold still while
  // it is pending. The 16-bit parts are added apart, and their carries are taken in by every
  // scan, which comes before any hand-over. A part passes a carry on when it carried out
  // itself, or when it is all ones and takes one in.
  assign target_carry[1] = target_part_reg[1][16] ||
      (target_part_reg[0][16] && (target_part_reg[1][15:0] == 16'hffff));
  assign target_carry[2] = target_part_reg[2][16] ||
      (target_carry[1] && (target_part_reg[2][15:0] == 16'hffff));

  always @(posedge clk) begin
    step_at_in_reg <= step_at;
    offset_in_reg  <= step_offset;
    if (a_state_reg == A_TARGET) begin
      for (q = 0; q < 4; q = q + 1) begin
        target_part_reg[q] <= {1'b0, step_at_in_reg[q*16+:16]} + {1'b0, offset_in_reg[q*16+:16]};
      end
    end
    if (a_state_reg == A_SCAN) begin
      target_reg[15:0]  <= target_part_reg[0][15:0];
      target_reg[31:16] <= target_part_reg[1][15:0] + {15'd0, target_part_reg[0][16]};
      target_reg[47:32] <= target_part_reg[2][15:0] + {15'd0, target_carry[1]};
      target_reg[63:48] <= target_part_reg[3][15:0] + {15'd0, target_carry[2]};
    end
  end

  always @(posedge clk) begin
    a_last_reg <= a_gate_reg == {GW{1'b1}};
    if (a_state_reg == A_SCAN) begin
      a_running_reg <= run[a_gate_reg];
      a_pend_reg    <= pend[a_gate_reg];
      a_admin_reg   <= 1'b0;
      a_future_reg  <= 1'b0;
    end
    if (a_state_reg == A_OPER && oper_wait_reg) begin
      a_base_reg  <= oper_change;
      a_cycle_reg <= oper_cycle;
      a_start_reg <= oper_start;
      a_len_reg   <= oper_len;
    end
    if (a_state_reg == A_ADM && adm_wait_reg) begin
      a_init_reg       <= adm_init;
      a_change_reg     <= adm_change;
      a_adm_cycle_reg  <= adm_cycle;
      a_adm_start_reg  <= adm_start;
      a_adm_len_reg    <= adm_len;
      a_adm_enable_reg <= adm_enable;
    end

    // a pending change at or before the instant is made before the step, and one at or before
    // the landing at the step, so the admin list is the one in force at the landing
    if (a_state_reg == A_PICK) begin
      a_at_change_reg     <= half_cmp(step_at_in_reg, a_change_reg);
      a_target_change_reg <= half_cmp(target_reg, a_change_reg);
    end
    if (a_state_reg == A_DECIDE && a_use_admin) begin
      a_admin_reg   <= 1'b1;
      a_running_reg <= a_adm_enable_reg;
      a_base_reg    <= a_change_reg;
      a_cycle_reg   <= a_adm_cycle_reg;
      a_start_reg   <= a_adm_start_reg;
      a_len_reg     <= a_adm_len_reg;
    end
    if (a_state_reg == A_RESP && calc_resp) begin
      a_cstart_reg <= calc_start;
      a_future_reg <= calc_future;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      hand_valid_reg <= 1'b0;
    end else if ((a_state_reg == A_HAND) && (!hand_valid_reg || take_hand)) begin
      hand_valid_reg <= 1'b1;
    end else if (take_hand || !step_pending && !armed_reg) begin
      hand_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if ((a_state_reg == A_HAND) && (!hand_valid_reg || take_hand)) begin
      hand_last_reg    <= a_last_reg;
      hand_gate_reg    <= a_gate_reg;
      hand_running_reg <= a_running_reg;
      hand_admin_reg   <= a_admin_reg;
      hand_future_reg  <= a_future_reg;
      hand_cstart_reg  <= a_cstart_reg;
      hand_cycle_reg   <= a_cycle_reg;
      hand_start_reg   <= a_start_reg;
      hand_len_reg     <= a_len_reg;
      hand_init_reg    <= a_init_reg;
    end
  end

  // Entry k of a list starts at sum[start+k] - sum[start] into its cycle, so the entry in force
  // at an offset is the last k whose sum is at most sum[start] + offset. A binary search over
  // k finds it in at most 11 reads of the sums.
  reg [GW-1:0] b_gate_reg;
  reg b_running_reg;
  reg b_admin_reg;
  reg [63:0] b_cstart_reg;
  reg [31:0] b_cycle_reg;
  reg [PW-1:0] b_start_reg;
  reg [LW-1:0] b_len_reg;
  reg [31:0] b_offset_reg;
  reg [16:0] offset_low_reg;
  reg [UW-1:0] b_base_reg;
  reg [32:0] limit_lo_reg;
  reg [UH-1:0] limit_hi_reg;
  reg [LW-1:0] k_reg;
  reg [UW-1:0] k_sum_reg;
  reg [BW-1:0] bit_reg;
  reg [LW-1:0] cand_reg;
  reg cmp_ready_reg;
  reg [2:0] cmp_reg;
  reg [UW-1:0] cmp_sum_reg;
  reg [36:0] entry_reg;
  reg [31:0] interval_reg;
  reg [32:0] offset_next_reg;
  reg [32:0] next_lo_reg;
  reg [16:0] end_part_reg[0:2];
  reg [32:0] end_lo_reg;
  reg [63:0] next_reg;
  reg [63:0] end_reg;
  reg [LW-1:0] index_reg;

  wire cmp_le = cmp_reg[2] || (cmp_reg[1] && cmp_reg[0]);
  wire take_cand = cmp_ready_reg && cmp_le;
  wire [LW-1:0] k_now = take_cand ? cand_reg : k_reg;
  wire [UW-1:0] k_sum_now = take_cand ? cmp_sum_reg : k_sum_reg;
  // The next candidate and its sum address are formed for both outcomes of the last compare
  // and picked late, to keep the compare out of the adds in front of the sum macros.
  wire [LW-1:0] probe_step = {{(LW - 1) {1'b0}}, 1'b1} << bit_reg;
  wire [LW:0] cand_keep = {1'b0, k_reg} + {1'b0, probe_step};
  wire [LW:0] cand_take = {1'b0, cand_reg} + {1'b0, probe_step};
  wire cand_keep_ok = cand_keep < {1'b0, b_len_reg};
  wire cand_take_ok = cand_take < {1'b0, b_len_reg};
  wire [PW-1:0] probe_keep_addr = b_start_reg + cand_keep[PW-1:0];
  wire [PW-1:0] probe_take_addr = b_start_reg + cand_take[PW-1:0];
  wire [LW-1:0] cand = take_cand ? cand_take[LW-1:0] : cand_keep[LW-1:0];
  wire cand_ok = take_cand ? cand_take_ok : cand_keep_ok;
  wire [PW-1:0] probe_addr = take_cand ? probe_take_addr : probe_keep_addr;

  // limit add and compare in 16-bit halves
  wire [16:0] limit_low_sum = {1'b0, sum_rdata[15:0]} + {1'b0, b_offset_reg[15:0]};
  wire [16:0] limit_high_sum = {1'b0, sum_rdata[31:16]} + {1'b0, b_offset_reg[31:16]};
  wire [16:0] limit_high_carry = {1'b0, sum_rdata[31:16]} + {1'b0, b_offset_reg[31:16]} + 17'd1;
  wire low_le = sum_rdata[15:0] <= limit_lo_reg[15:0];
  wire middle_lt = sum_rdata[31:16] < limit_lo_reg[31:16];
  wire middle_eq = sum_rdata[31:16] == limit_lo_reg[31:16];

  always @(posedge clk) begin
    if (rst) begin
      b_state_reg   <= B_IDLE;
      armed_reg     <= 1'b0;
      pool_wait_reg <= 1'b0;
      pool_data_reg <= 1'b0;
      cmp_ready_reg <= 1'b0;
    end else begin
      pool_wait_reg <= pool_grant;
      pool_data_reg <= pool_wait_reg;
      case (b_state_reg)
        B_IDLE: begin
          if (take_hand) begin
            b_state_reg <= !hand_running_reg ? B_SAVE : (hand_future_reg ? B_SAVE : B_BASE);
          end
        end
        B_BASE: begin
          if (sum_clean) begin
            b_state_reg <= B_BASE_WAIT;
          end
        end
        B_BASE_WAIT: begin
          b_state_reg <= B_BASE_DATA;
        end
        B_BASE_DATA: begin
          b_state_reg <= B_LIMIT;
        end
        B_LIMIT: begin
          cmp_ready_reg <= 1'b0;
          b_state_reg   <= B_PROBE;
        end
        B_PROBE: begin
          cmp_ready_reg <= 1'b0;
          if (cand_ok) begin
            b_state_reg <= B_PROBE_WAIT;
          end else if (bit_reg == {BW{1'b0}}) begin
            b_state_reg <= B_FOUND;
          end
        end
        B_PROBE_WAIT: begin
          b_state_reg <= B_COMPARE;
        end
        B_COMPARE: begin
          cmp_ready_reg <= 1'b1;
          b_state_reg   <= (bit_reg == {BW{1'b0}}) ? B_FOUND : B_PROBE;
        end
        B_FOUND: begin
          cmp_ready_reg <= 1'b0;
          b_state_reg   <= B_POOL;
        end
        B_POOL: begin
          if (pool_data_reg) begin
            b_state_reg <= B_OFFSET;
          end
        end
        B_OFFSET: begin
          b_state_reg <= B_NEXT_LO;
        end
        B_NEXT_LO: begin
          b_state_reg <= B_NEXT_HI;
        end
        B_NEXT_HI: begin
          b_state_reg <= B_SAVE;
        end
        default: begin
          if (save_grant) begin
            b_state_reg <= B_IDLE;
            if (b_last_reg) begin
              armed_reg <= 1'b1;
            end
          end
        end
      endcase
      if (finish || (!step_pending && !armed_reg)) begin
        b_state_reg   <= B_IDLE;
        armed_reg     <= 1'b0;
        cmp_ready_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_hand) begin
      b_last_reg    <= hand_last_reg;
      b_gate_reg    <= hand_gate_reg;
      b_running_reg <= hand_running_reg;
      b_admin_reg   <= hand_admin_reg;
      b_cstart_reg  <= hand_cstart_reg;
      b_cycle_reg   <= hand_cycle_reg;
      b_start_reg   <= hand_start_reg;
      b_len_reg     <= hand_len_reg;
    end

    // offset of the instant into its cycle, in halves over the two cycles before the base arrives
    if (b_state_reg == B_BASE) begin
      offset_low_reg <= {1'b0, target_reg[15:0]} - {1'b0, b_cstart_reg[15:0]};
    end
    if (b_state_reg == B_BASE_WAIT) begin
      b_offset_reg <= {
        target_reg[31:16] - b_cstart_reg[31:16] - {15'd0, offset_low_reg[16]}, offset_low_reg[15:0]
      };
    end

    // sum at the list start and the limit of the search, in halves
    if (b_state_reg == B_BASE_DATA) begin
      b_base_reg   <= sum_rdata;
      limit_lo_reg <= {
        limit_low_sum[16] ? limit_high_carry : limit_high_sum, limit_low_sum[15:0]
      };
    end
    if (b_state_reg == B_LIMIT) begin
      limit_hi_reg <= b_base_reg[UW-1:32] + {{(UH - 1) {1'b0}}, limit_lo_reg[32]};
      k_reg        <= {LW{1'b0}};
      k_sum_reg    <= b_base_reg;
      bit_reg      <= TOP_BIT;
    end

    // one probe every three cycles, the comparison in halves
    if (b_state_reg == B_PROBE) begin
      k_reg     <= k_now;
      k_sum_reg <= k_sum_now;
      cand_reg  <= cand;
      if (!cand_ok && (bit_reg != {BW{1'b0}})) begin
        bit_reg <= bit_reg - 1'b1;
      end
    end
    if (b_state_reg == B_COMPARE) begin
      cmp_reg <= {
        sum_rdata[UW-1:32] < limit_hi_reg,
        sum_rdata[UW-1:32] == limit_hi_reg,
        middle_lt || (middle_eq && low_le)
      };
      cmp_sum_reg <= sum_rdata;
      if (bit_reg != {BW{1'b0}}) begin
        bit_reg <= bit_reg - 1'b1;
      end
    end
    if (b_state_reg == B_FOUND) begin
      k_reg     <= k_now;
      k_sum_reg <= k_sum_now;
    end

    // the entry in force, its end and the cycle end
    if (b_state_reg == B_POOL && pool_data_reg) begin
      entry_reg    <= {pool_octet_max, pool_state};
      interval_reg <= pool_interval;
      index_reg    <= k_reg + 1'b1;
    end
    if (b_state_reg == B_OFFSET) begin
      end_part_reg[0] <= {1'b0, b_cstart_reg[15:0]} + {1'b0, b_cycle_reg[15:0]};
      end_part_reg[1] <= {1'b0, b_cstart_reg[31:16]} + {1'b0, b_cycle_reg[31:16]};
      end_part_reg[2] <= {1'b0, b_cstart_reg[31:16]} + {1'b0, b_cycle_reg[31:16]} + 17'd1;
      offset_next_reg <= {1'b0, k_sum_reg[31:0] - b_base_reg[31:0]} + {1'b0, interval_reg};
    end
    if (b_state_reg == B_NEXT_LO) begin
      next_lo_reg <= {1'b0, b_cstart_reg[31:0]} + {1'b0, offset_next_reg[31:0]};
      end_lo_reg  <= {end_part_reg[0][16] ? end_part_reg[2] : end_part_reg[1], end_part_reg[0][15:0]};
    end
    if (b_state_reg == B_NEXT_HI) begin
      next_reg <= {
        b_cstart_reg[63:32] + {31'd0, offset_next_reg[32]} + {31'd0, next_lo_reg[32]},
        next_lo_reg[31:0]
      };
      end_reg <= {b_cstart_reg[63:32] + {31'd0, end_lo_reg[32]}, end_lo_reg[31:0]};
    end

    // before the first cycle start the initial state holds and the list starts at the base
    if (take_hand && hand_future_reg) begin
      index_reg <= {LW{1'b0}};
      next_reg  <= hand_cstart_reg;
      end_reg   <= hand_cstart_reg;
      entry_reg <= {32'd0, hand_init_reg};
    end
  end

  assign armed = armed_reg;
  assign target = target_reg;
  assign calc_want = a_state_reg == A_REQ;
  assign calc_base = a_base_reg;
  assign calc_cycle = a_cycle_reg;
  assign oper_want = (a_state_reg == A_OPER) && !oper_wait_reg;
  assign oper_gate = a_gate_reg;
  assign adm_want = (a_state_reg == A_ADM) && !adm_wait_reg;
  assign pool_want = (b_state_reg == B_POOL) && !pool_wait_reg && !pool_data_reg;
  assign pool_addr = b_start_reg + k_reg[PW-1:0];
  assign sum_read = ((b_state_reg == B_BASE) && sum_clean) || ((b_state_reg == B_PROBE) && cand_ok);
  assign sum_addr = (b_state_reg == B_BASE) ? b_start_reg : probe_addr;
  assign save_want = b_state_reg == B_SAVE;
  assign save_gate = b_gate_reg;
  assign save_data = {b_admin_reg, b_running_reg, index_reg, next_reg, end_reg, entry_reg};

endmodule
