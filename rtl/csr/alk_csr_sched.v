`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_sched #(
    parameter NUM_PORTS = 16
) (
    input  wire                                        clk,
    input  wire                                        rst,
    input  wire                                        wr_en,
    input  wire [                                15:0] wr_addr,
    input  wire [                                31:0] wr_data,
    input  wire [                                31:0] wr_mask,
    input  wire [                                15:0] rd_addr,
    input  wire                                        rd_sample,
    output wire                                        wr_hit,
    output wire                                        rd_hit,
    output reg  [                                31:0] rd_data,
    input  wire                                        change_error_flag,
    input  wire [                    `ALK_STIME_W-1:0] sched_now,
    input  wire [                    `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                                        step_pending,
    input  wire [                    `ALK_STIME_W-1:0] step_at,
    input  wire                                        evt_step_refused,
    input  wire                                        set_busy,
    input  wire [                       NUM_PORTS-1:0] replica_locked,
    input  wire [                     NUM_PORTS+2-1:0] sch_pending,
    input  wire [      (NUM_PORTS+2)*`ALK_STIME_W-1:0] sch_change_time,
    /* verilator lint_off UNUSEDSIGNAL */
    // block 1 shows its pending flag only
    input  wire [      (NUM_PORTS+2)*`ALK_STIME_W-1:0] sch_oper_base,
    input  wire [      (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] sch_oper_cycle,
    input  wire [      (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] sch_oper_ext,
    input  wire [        (NUM_PORTS+2)*`ALK_LEN_W-1:0] sch_oper_len,
    input  wire [                     NUM_PORTS+2-1:0] sch_oper_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                    NUM_PORTS*32-1:0] tsel_status,
    output reg                                         sch_commit_valid,
    output reg  [                     NUM_PORTS+2-1:0] sch_commit_mask,
    output reg  [                    `ALK_STIME_W-1:0] sch_commit_time,
    output reg                                         step_req,
    output wire [                    `ALK_STIME_W-1:0] step_req_offset,
    output wire [      (NUM_PORTS+2)*`ALK_STIME_W-1:0] adm_base,
    output wire [      (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] adm_cycle,
    output wire [      (NUM_PORTS+2)*`ALK_CYCLE_W-1:0] adm_ext,
    output wire [        (NUM_PORTS+2)*`ALK_LEN_W-1:0] adm_len,
    output wire [(NUM_PORTS+2)*`ALK_SCH_ADMCTRL_W-1:0] adm_ctrl,
    output wire [NUM_PORTS*`ALK_CSR_TSEL_WORDS*32-1:0] cfg_tsel,
    output reg                                         evt_commit_done,
    output reg                                         evt_commit_refused,
    output reg                                         evt_step_blocked,
    output wire                                        set_refuse,
    output wire                                        replica_irq
);

  localparam N = NUM_PORTS;
  localparam S = NUM_PORTS + 2;
  localparam TW = `ALK_CSR_TSEL_WORDS;
  localparam CW = `ALK_CYCLE_W;
  localparam LW = `ALK_LEN_W;
  localparam AW = `ALK_SCH_ADMCTRL_W;
  localparam [15:0] S_WORD = S[15:0];
  localparam [15:0] N_WORD = N[15:0];
  localparam [15:0] SCH_END = `ALK_CSR_SCH_BASE + S_WORD * `ALK_CSR_SCH_STRIDE;
  localparam [15:0] TSEL_END = `ALK_CSR_TSEL_BASE + N_WORD * `ALK_CSR_TSEL_STRIDE;
  localparam [31:0] COMMIT_LEAD = `ALK_COMMIT_LEAD_NS;

  // a committed schedule that has not raised its pending flag after this many cycles is taken as done
  localparam [4:0] PENDING_RISE_LIMIT = 5'd16;

  reg     [      S-1:0] commit_mask_reg;
  reg                   commit_refused_reg;
  reg     [      S-1:0] inflight_reg;
  reg     [      S-1:0] inflight_next;
  reg     [      S-1:0] seen_pending_reg;
  reg     [        4:0] commit_age_reg;
  reg                   commit_stage_reg;
  reg     [      S-1:0] commit_stage_mask_reg;
  reg     [       32:0] commit_lo_reg;
  reg     [       31:0] commit_hi_reg;
  reg                   commit_lead_reg;
  reg     [       31:0] commit_start_reg;
  reg     [       31:0] sched_low_reg;
  wire    [       31:0] commit_elapsed;
  wire                  step_write;
  wire                  commit_take;
  wire                  commit_refuse;
  reg     [       63:0] step_offset_reg;
  reg                   step_refused_reg;
  reg                   set_refused_reg;
  reg     [        1:0] set_recent_reg;
  wire                  set_write;
  reg     [       63:0] step_time_reg;
  reg     [       31:0] sched_hi_reg;
  reg     [      N-1:0] locked_prev_reg;
  reg     [      N-1:0] unlock_reg;
  reg     [      N-1:0] unlock_en_reg;
  reg     [   S*64-1:0] adm_base_reg;
  reg     [   S*CW-1:0] adm_cycle_reg;
  reg     [   S*CW-1:0] adm_ext_reg;
  reg     [   S*LW-1:0] adm_len_reg;
  reg     [   S*AW-1:0] adm_ctrl_reg;
  reg     [N*TW*32-1:0] tsel_reg;
  reg     [  TW*32-1:0] tsel_port_words;
  wire    [       31:0] mask_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // bits above the ports of the build
  wire    [       31:0] wr_set;
  wire    [       31:0] mask_written;
  wire    [       31:0] unlock_en_written;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  commit_write;
  wire                  any_pending;
  wire                  wr_sch;
  wire                  wr_tsel;
  wire    [        4:0] wr_block;
  wire    [        5:0] wr_offset;
  wire    [        3:0] wr_port;
  wire    [       31:0] wr_word;
  wire    [        4:0] rd_block;
  wire    [        5:0] rd_offset;
  wire    [        3:0] rd_port;
  wire    [       31:0] rd_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // the flags of the block read, shifted down to bit 0
  wire    [      S-1:0] pending_at;
  wire    [      S-1:0] oper_valid_at;
  wire    [   S*64-1:0] base_at;
  wire    [   S*CW-1:0] cycle_at;
  wire    [   S*CW-1:0] ext_at;
  wire    [   S*LW-1:0] len_at;
  wire    [   S*AW-1:0] ctrl_at;
  wire    [   S*64-1:0] oper_base_at;
  wire    [   S*CW-1:0] oper_cycle_at;
  wire    [   S*CW-1:0] oper_ext_at;
  wire    [   S*LW-1:0] oper_len_at;
  wire    [   S*64-1:0] change_at;
  wire    [  TW*32-1:0] tsel_at;
  wire    [   N*32-1:0] tsel_status_at;
  /* verilator lint_on UNUSEDSIGNAL */

  integer               s;
  integer               p;
  integer               w;
  integer               q;

  function in_sch;
    input [15:0] addr;
    begin
      in_sch = (addr >= `ALK_CSR_SCH_BASE) && (addr < SCH_END);
    end
  endfunction

  function in_tsel;
    input [15:0] addr;
    begin
      in_tsel = (addr >= `ALK_CSR_TSEL_BASE) && (addr < TSEL_END);
    end
  endfunction

  function mapped;
    input [15:0] addr;
    begin
      if (in_sch(addr)) begin
        if (addr[10:6] == `ALK_SCH_SGATE) begin
          mapped = (addr[5:0] == `ALK_CSR_SCH_STATUS);
        end else begin
          mapped = (addr[5:0] <= `ALK_CSR_SCH_ADMIN_CTRL) || (addr[5:0] >= `ALK_CSR_SCH_OPER_BASE_LO);
        end
      end else if (in_tsel(addr)) begin
        mapped = (addr[5:0] <= `ALK_CSR_TSEL_STATUS);
      end else begin
        case (addr)
          `ALK_CSR_COMMIT_MASK, `ALK_CSR_COMMIT_CTRL, `ALK_CSR_COMMIT_STATUS, `ALK_CSR_COMMIT_TIME_LO,
          `ALK_CSR_COMMIT_TIME_HI, `ALK_CSR_STEP_OFFSET_LO, `ALK_CSR_STEP_OFFSET_HI,
          `ALK_CSR_STEP_CTRL, `ALK_CSR_STEP_STATUS, `ALK_CSR_STEP_TIME_LO, `ALK_CSR_STEP_TIME_HI,
          `ALK_CSR_SCHED_TIME_LO, `ALK_CSR_SCHED_TIME_HI, `ALK_CSR_REPLICA_UNLOCK,
          `ALK_CSR_REPLICA_UNLOCK_EN, `ALK_CSR_REPLICA_LOCKED:
          mapped = 1'b1;
          default: mapped = 1'b0;
        endcase
      end
    end
  endfunction

  function [31:0] merge_word;
    input [31:0] old;
    input [31:0] data;
    input [31:0] mask;
    begin
      merge_word = (old & ~mask) | (data & mask);
    end
  endfunction

  assign wr_hit = mapped(wr_addr);
  assign rd_hit = mapped(rd_addr);
  assign wr_set = wr_data & wr_mask;
  assign wr_sch = wr_en && in_sch(wr_addr);
  assign wr_tsel = wr_en && in_tsel(wr_addr);
  assign wr_block = wr_addr[10:6];
  assign wr_offset = wr_addr[5:0];
  assign wr_port = wr_addr[9:6];
  assign wr_word = {28'd0, wr_addr[5:2]};
  assign rd_block = rd_addr[10:6];
  assign rd_offset = rd_addr[5:0];
  assign rd_port = rd_addr[9:6];
  assign rd_word = {28'd0, rd_addr[5:2]};
  assign pending_at = sch_pending >> rd_block;
  assign oper_valid_at = sch_oper_valid >> rd_block;

  // the read block's fields shifted down to bit 0, so that no index reaches past a vector
  assign base_at = adm_base_reg >> (rd_block * 64);
  assign cycle_at = adm_cycle_reg >> (rd_block * CW);
  assign ext_at = adm_ext_reg >> (rd_block * CW);
  assign len_at = adm_len_reg >> (rd_block * LW);
  assign ctrl_at = adm_ctrl_reg >> (rd_block * AW);
  assign oper_base_at = sch_oper_base >> (rd_block * 64);
  assign oper_cycle_at = sch_oper_cycle >> (rd_block * CW);
  assign oper_ext_at = sch_oper_ext >> (rd_block * CW);
  assign oper_len_at = sch_oper_len >> (rd_block * LW);
  assign change_at = sch_change_time >> (rd_block * 64);
  assign tsel_at = tsel_port_words >> (rd_word * 32);
  assign tsel_status_at = tsel_status >> (rd_port * 32);
  assign commit_write = wr_en && (wr_addr == `ALK_CSR_COMMIT_CTRL) && wr_set[0];
  assign step_write = wr_en && (wr_addr == `ALK_CSR_STEP_CTRL) && wr_set[0];
  assign commit_take = commit_write && (commit_mask_reg != {S{1'b0}});
  assign set_write = wr_en && (wr_addr == `ALK_CSR_TIME_CTRL) && wr_set[0];
  assign commit_refuse = any_pending || step_pending || step_req || set_busy || (|set_recent_reg);
  assign set_refuse = commit_lead_reg || step_pending || step_req || set_busy || (|set_recent_reg);
  assign commit_elapsed = sched_low_reg - commit_start_reg;
  assign any_pending = (|sch_pending) || (|inflight_reg);
  assign mask_word = ({{(32 - N) {1'b0}}, commit_mask_reg[S-1:2]} << `ALK_CSR_COMMIT_GCL_LSB) |
      {30'd0, commit_mask_reg[1:0]};
  assign mask_written = merge_word(mask_word, wr_data, wr_mask);
  assign unlock_en_written = merge_word({{(32 - N) {1'b0}}, unlock_en_reg}, wr_data, wr_mask);

  // a committed schedule leaves the in-flight set once its pending flag has risen and fallen
  always @(*) begin
    inflight_next = inflight_reg;
    for (s = 0; s < S; s = s + 1) begin
      if (!sch_pending[s] && (seen_pending_reg[s] || commit_age_reg == PENDING_RISE_LIMIT)) begin
        inflight_next[s] = 1'b0;
      end
    end
  end

  // joint commit
  always @(posedge clk) begin
    if (rst) begin
      commit_mask_reg    <= {S{1'b0}};
      commit_refused_reg <= 1'b0;
      inflight_reg       <= {S{1'b0}};
      seen_pending_reg   <= {S{1'b0}};
      commit_age_reg     <= 5'd0;
      commit_stage_reg   <= 1'b0;
      sch_commit_valid   <= 1'b0;
      sch_commit_mask    <= {S{1'b0}};
      sch_commit_time    <= 64'd0;
      evt_commit_done    <= 1'b0;
      evt_commit_refused <= 1'b0;
    end else begin
      sch_commit_valid   <= 1'b0;
      evt_commit_refused <= 1'b0;
      commit_stage_reg   <= 1'b0;
      evt_commit_done    <= (inflight_reg != {S{1'b0}}) && (inflight_next == {S{1'b0}});
      inflight_reg       <= inflight_next;
      seen_pending_reg   <= seen_pending_reg | (sch_pending & inflight_reg);
      if (commit_age_reg != PENDING_RISE_LIMIT) begin
        commit_age_reg <= commit_age_reg + 1'b1;
      end

      if (wr_en && wr_addr == `ALK_CSR_COMMIT_MASK) begin
        commit_mask_reg <= {mask_written[`ALK_CSR_COMMIT_GCL_LSB+:N], mask_written[1:0]};
      end

      // a commit and a step or a time set in each other's lead would queue two calculator round
      // trips, so the later of the two is refused
      if (commit_take) begin
        if (commit_refuse) begin
          commit_refused_reg <= 1'b1;
          evt_commit_refused <= 1'b1;
        end else begin
          commit_refused_reg    <= 1'b0;
          inflight_reg          <= commit_mask_reg;
          seen_pending_reg      <= {S{1'b0}};
          commit_age_reg        <= 5'd0;
          commit_stage_reg      <= 1'b1;
          commit_stage_mask_reg <= commit_mask_reg;
          commit_lo_reg         <= {1'b0, sched_now[31:0]} + {1'b0, COMMIT_LEAD};
          commit_hi_reg         <= sched_now[63:32];
        end
      end

      // the high word of the commit time takes the registered carry a cycle later
      if (commit_stage_reg) begin
        sch_commit_valid <= 1'b1;
        sch_commit_mask  <= commit_stage_mask_reg;
        sch_commit_time  <= {commit_hi_reg + {31'd0, commit_lo_reg[32]}, commit_lo_reg[31:0]};
      end
    end
  end

  // commit lead, until the schedule time has moved on by the lead. A time set is refused in the lead,
  // so the elapsed time never wraps. The schedule time is registered first, because it comes from
  // the time unit late in the cycle.
  always @(posedge clk) begin
    sched_low_reg <= sched_now[31:0];
  end

  always @(posedge clk) begin
    if (rst) begin
      commit_lead_reg  <= 1'b0;
      commit_start_reg <= 32'd0;
    end else if (commit_take && !commit_refuse) begin
      commit_lead_reg  <= 1'b1;
      commit_start_reg <= sched_now[31:0];
    end else if (commit_elapsed >= COMMIT_LEAD) begin
      commit_lead_reg <= 1'b0;
    end
  end

  // steps, schedule time and replica lock
  always @(posedge clk) begin
    if (rst) begin
      step_offset_reg  <= 64'd0;
      step_req         <= 1'b0;
      evt_step_blocked <= 1'b0;
      step_refused_reg <= 1'b0;
      set_refused_reg  <= 1'b0;
      set_recent_reg   <= 2'b00;
      step_time_reg    <= 64'd0;
      sched_hi_reg     <= 32'd0;
      locked_prev_reg  <= {N{1'b0}};
      unlock_reg       <= {N{1'b0}};
      unlock_en_reg    <= {N{1'b0}};
    end else begin
      step_req <= step_write && !commit_lead_reg;
      evt_step_blocked <= step_write && commit_lead_reg;
      if (wr_en && wr_addr == `ALK_CSR_STEP_OFFSET_LO) begin
        step_offset_reg[31:0] <= merge_word(step_offset_reg[31:0], wr_data, wr_mask);
      end
      if (wr_en && wr_addr == `ALK_CSR_STEP_OFFSET_HI) begin
        step_offset_reg[63:32] <= merge_word(step_offset_reg[63:32], wr_data, wr_mask);
      end
      if (evt_step_refused) begin
        step_refused_reg <= 1'b1;
      end else if (step_write) begin
        step_refused_reg <= commit_lead_reg;
      end
      if (step_pending) begin
        step_time_reg <= step_at;
      end

      // the time unit shows a set as busy two cycles after its write
      set_recent_reg <= {set_recent_reg[0], set_write && !set_refuse};
      if (set_write) begin
        set_refused_reg <= set_refuse;
      end
      if (rd_sample && rd_addr == `ALK_CSR_SCHED_TIME_LO) begin
        sched_hi_reg <= sched_now[63:32];
      end

      locked_prev_reg <= replica_locked;
      unlock_reg <= (unlock_reg & ~((wr_en && wr_addr == `ALK_CSR_REPLICA_UNLOCK) ?
          wr_set[N-1:0] : {N{1'b0}})) | (locked_prev_reg & ~replica_locked);
      if (wr_en && wr_addr == `ALK_CSR_REPLICA_UNLOCK_EN) begin
        unlock_en_reg <= unlock_en_written[N-1:0];
      end
    end
  end

  // admin parameters of every schedule block but the stream gates
  always @(posedge clk) begin
    if (rst) begin
      adm_base_reg  <= {(S * 64) {1'b0}};
      adm_cycle_reg <= {(S * CW) {1'b0}};
      adm_ext_reg   <= {(S * CW) {1'b0}};
      adm_len_reg   <= {(S * LW) {1'b0}};
      adm_ctrl_reg  <= {(S * AW) {1'b0}};
    end else if (wr_sch) begin
      for (s = 0; s < S; s = s + 1) begin
        if (s != `ALK_SCH_SGATE && wr_block == s[4:0]) begin
          case (wr_offset)
            `ALK_CSR_SCH_ADMIN_BASE_LO:
            adm_base_reg[s*64+:32] <= merge_word(adm_base_reg[s*64+:32], wr_data, wr_mask);
            `ALK_CSR_SCH_ADMIN_BASE_HI:
            adm_base_reg[s*64+32+:32] <= merge_word(adm_base_reg[s*64+32+:32], wr_data, wr_mask);
            `ALK_CSR_SCH_ADMIN_CYCLE: begin
              adm_cycle_reg[s*CW+:CW] <= merge_word(adm_cycle_reg[s*CW+:CW], wr_data, wr_mask);
            end
            `ALK_CSR_SCH_ADMIN_EXT: begin
              adm_ext_reg[s*CW+:CW] <= merge_word(adm_ext_reg[s*CW+:CW], wr_data, wr_mask);
            end
            `ALK_CSR_SCH_ADMIN_LEN: begin
              adm_len_reg[s*LW+:LW] <= (adm_len_reg[s*LW+:LW] & ~wr_mask[LW-1:0]) |
                  (wr_data[LW-1:0] & wr_mask[LW-1:0]);
            end
            `ALK_CSR_SCH_ADMIN_CTRL: begin
              adm_ctrl_reg[s*AW+:AW] <= (adm_ctrl_reg[s*AW+:AW] & ~wr_mask[AW-1:0]) |
                  (wr_data[AW-1:0] & wr_mask[AW-1:0]);
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // transmission selection words, kept raw
  always @(posedge clk) begin
    if (rst) begin
      tsel_reg <= {(N * TW * 32) {1'b0}};
    end else if (wr_tsel && wr_word < TW) begin
      for (p = 0; p < N; p = p + 1) begin
        if (wr_port == p[3:0]) begin
          for (w = 0; w < TW; w = w + 1) begin
            if (wr_word == w) begin
              tsel_reg[(p*TW+w)*32+:32] <= merge_word(tsel_reg[(p*TW+w)*32+:32], wr_data, wr_mask);
            end
          end
        end
      end
    end
  end

  // the port's words are picked before the word, so that no multiply of the port lies on the read
  always @(*) begin
    tsel_port_words = {(TW * 32) {1'b0}};
    for (q = 0; q < N; q = q + 1) begin
      if (rd_port == q[3:0]) begin
        tsel_port_words = tsel_reg[q*TW*32+:TW*32];
      end
    end
  end

  // read words
  always @(*) begin
    rd_data = 32'd0;
    if (in_sch(rd_addr)) begin
      case (rd_offset)
        `ALK_CSR_SCH_ADMIN_BASE_LO: rd_data = base_at[31:0];
        `ALK_CSR_SCH_ADMIN_BASE_HI: rd_data = base_at[63:32];
        `ALK_CSR_SCH_ADMIN_CYCLE:   rd_data = cycle_at[CW-1:0];
        `ALK_CSR_SCH_ADMIN_EXT:     rd_data = ext_at[CW-1:0];
        `ALK_CSR_SCH_ADMIN_LEN:     rd_data = {21'd0, len_at[LW-1:0]};
        `ALK_CSR_SCH_ADMIN_CTRL:    rd_data = {23'd0, ctrl_at[AW-1:0]};
        `ALK_CSR_SCH_OPER_BASE_LO:  rd_data = oper_base_at[31:0];
        `ALK_CSR_SCH_OPER_BASE_HI:  rd_data = oper_base_at[63:32];
        `ALK_CSR_SCH_OPER_CYCLE:    rd_data = oper_cycle_at[CW-1:0];
        `ALK_CSR_SCH_OPER_EXT:      rd_data = oper_ext_at[CW-1:0];
        `ALK_CSR_SCH_OPER_LEN:      rd_data = {21'd0, oper_len_at[LW-1:0]};
        `ALK_CSR_SCH_CHANGE_LO:     rd_data = change_at[31:0];
        `ALK_CSR_SCH_CHANGE_HI:     rd_data = change_at[63:32];
        `ALK_CSR_SCH_STATUS: begin
          rd_data = {30'd0, oper_valid_at[0] && (rd_block != `ALK_SCH_SGATE), pending_at[0]};
        end
        default:                    rd_data = 32'd0;
      endcase
      if (rd_block == `ALK_SCH_SGATE && rd_offset != `ALK_CSR_SCH_STATUS) begin
        rd_data = 32'd0;
      end
    end else if (in_tsel(rd_addr)) begin
      if (rd_word < TW) begin
        rd_data = tsel_at[31:0];
      end else if (rd_offset == `ALK_CSR_TSEL_STATUS) begin
        rd_data = tsel_status_at[31:0];
      end
    end else begin
      case (rd_addr)
        `ALK_CSR_COMMIT_MASK: begin
          rd_data = mask_word;
        end
        `ALK_CSR_COMMIT_STATUS:
        rd_data = {28'd0, commit_lead_reg, change_error_flag, commit_refused_reg, any_pending};
        `ALK_CSR_COMMIT_TIME_LO: rd_data = sch_commit_time[31:0];
        `ALK_CSR_COMMIT_TIME_HI: rd_data = sch_commit_time[63:32];
        `ALK_CSR_STEP_OFFSET_LO: rd_data = step_offset_reg[31:0];
        `ALK_CSR_STEP_OFFSET_HI: rd_data = step_offset_reg[63:32];
        `ALK_CSR_STEP_STATUS: begin
          rd_data = {22'd0, set_refused_reg, step_refused_reg, sched_epoch, 3'd0, step_pending};
        end
        `ALK_CSR_STEP_TIME_LO: rd_data = step_time_reg[31:0];
        `ALK_CSR_STEP_TIME_HI: rd_data = step_time_reg[63:32];
        `ALK_CSR_SCHED_TIME_LO: rd_data = sched_now[31:0];
        `ALK_CSR_SCHED_TIME_HI: rd_data = sched_hi_reg;
        `ALK_CSR_REPLICA_UNLOCK: rd_data = {{(32 - N) {1'b0}}, unlock_reg};
        `ALK_CSR_REPLICA_UNLOCK_EN: rd_data = {{(32 - N) {1'b0}}, unlock_en_reg};
        `ALK_CSR_REPLICA_LOCKED: rd_data = {{(32 - N) {1'b0}}, replica_locked};
        default: rd_data = 32'd0;
      endcase
    end
  end

  assign step_req_offset = step_offset_reg;
  assign adm_base = adm_base_reg;
  assign adm_cycle = adm_cycle_reg;
  assign adm_ext = adm_ext_reg;
  assign adm_len = adm_len_reg;
  assign adm_ctrl = adm_ctrl_reg;
  assign cfg_tsel = tsel_reg;
  assign replica_irq = |(unlock_reg & unlock_en_reg);

endmodule
