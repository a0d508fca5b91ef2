`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_tail #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire                                               decide_valid,
    input  wire [                            `ALK_PORT_W-1:0] decide_port,
    input  wire [                            `ALK_TAIL_W-1:0] decide_tail,
    input  wire [                             `ALK_PSQ_W-1:0] decide_queue,
    input  wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    output wire [                              NUM_PORTS-1:0] m_verdict_valid,
    output wire [                   NUM_PORTS*`ALK_VER_W-1:0] m_verdict_data,
    output wire                                               m_learn_valid,
    input  wire                                               m_learn_ready,
    output wire [                           `ALK_LEARN_W-1:0] m_learn_data,
    output wire                                               pst_valid,
    output wire [                             `ALK_PST_W-1:0] pst_data,
    output wire                                               psfp_evt_blocked,
    input  wire [                      `ALK_PSQ_HANDLE_W-1:0] blocked_index,
    output wire                                               blocked_value,
    input  wire                                               blocked_we,
    input  wire                                               blocked_wvalue,
    output wire                                               meter_frame_valid,
    output wire                                               meter_frame_metered,
    output wire [                             `ALK_MTR_W-1:0] meter_frame_meter,
    output wire [                             `ALK_LEN_W-1:0] meter_frame_len,
    output wire                                               meter_frame_dei,
    output wire                                               meter_reach,
    input  wire [                                        1:0] meter_color,
    input  wire                                               meter_drop_yellow,
    input  wire [                          `ALK_SG_GATES-1:0] inv_rx_en,
    input  wire [                          `ALK_SG_GATES-1:0] octets_en,
    input  wire [                          `ALK_SG_GATES-1:0] inv_rx_flag,
    input  wire [                          `ALK_SG_GATES-1:0] octets_flag,
    output wire                                               set_inv_rx,
    output wire                                               set_octets,
    output wire [                         `ALK_SG_GATE_W-1:0] set_gate,
    input  wire                                               event_valid,
    input  wire [                         `ALK_SG_GATE_W-1:0] event_gate,
    input  wire [                          `ALK_SG_SEQ_W-1:0] event_seq
);

  localparam N = NUM_PORTS;
  localparam PW = `ALK_PORT_W;
  localparam LW = `ALK_LEN_W;
  localparam RLW = `ALK_RX_LEN_W;
  localparam RW = `ALK_REASON_W;
  localparam CW = `ALK_CLASS_W;
  localparam HANDLE_W = `ALK_PSQ_HANDLE_W;
  localparam FILTERS = 1 << HANDLE_W;
  localparam GW = `ALK_SG_GATE_W;
  localparam GN = `ALK_SG_GATES;
  localparam MW = `ALK_MTR_W;
  localparam SGS_W = `ALK_SGS_W;
  localparam QW = `ALK_SG_SEQ_W;

  // stage 0, the joined frame: blocking and SDU checks
  integer i;

  wire [RLW-1:0] decide_len = decide_tail[`ALK_TAIL_LEN];
  wire decide_err = decide_tail[`ALK_TAIL_ERR];
  wire decide_runt = decide_tail[`ALK_TAIL_RUNT];
  wire decide_long = decide_tail[`ALK_TAIL_LONG];
  wire decide_apply = decide_queue[`ALK_PSQ_APPLY];
  wire [HANDLE_W-1:0] decide_handle = decide_queue[`ALK_PSQ_HANDLE+:HANDLE_W];
  wire [LW-1:0] decide_sdu = decide_queue[`ALK_PSQ_SDU+:LW];
  wire [SGS_W-1:0] decide_state = decide_queue[`ALK_PSQ_STATE+:SGS_W];
  wire decide_ipv = decide_queue[`ALK_PSQ_GATE_EN] && decide_state[`ALK_SGS_IPV_EN];
  wire [2:0] decide_pcp = decide_ipv ? decide_state[`ALK_SGS_IPV] : decide_queue[`ALK_PSQ_PCP+:3];
  reg [FILTERS-1:0] blocked_reg;
  wire decide_blocked = decide_apply && blocked_reg[decide_handle];
  wire decide_sdu_over = decide_apply && (decide_sdu != {LW{1'b0}}) &&
      (decide_len > {{(RLW - LW) {1'b0}}, decide_sdu});
  wire decide_rx_bad = decide_err || decide_runt || decide_long;
  reg [RW-1:0] decide_reason;
  wire decide_set_block = decide_valid && decide_sdu_over && decide_queue[`ALK_PSQ_BLOCK_EN] &&
      !decide_rx_bad;
  reg [CW-1:0] decide_class;

  // class map of the ingress port, indexed by the IPV where the gate sets one
  reg [`ALK_NUM_CLASSES*CW-1:0] decide_map;

  always @(*) begin
    decide_map = {(`ALK_NUM_CLASSES * CW) {1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (decide_port == i[PW-1:0]) begin
        decide_map = cfg_pcp_map[i*`ALK_NUM_CLASSES*CW+:`ALK_NUM_CLASSES*CW];
      end
    end
    decide_class = decide_map[decide_pcp*CW+:CW];
  end

  always @(*) begin
    if (decide_err) begin
      decide_reason = `ALK_DROP_RX_ERR;
    end else if (decide_runt) begin
      decide_reason = `ALK_DROP_RUNT;
    end else if (decide_long) begin
      decide_reason = `ALK_DROP_TOO_LONG;
    end else if (decide_queue[`ALK_PSQ_DROP]) begin
      decide_reason = decide_queue[`ALK_PSQ_REASON+:RW];
    end else if (decide_blocked) begin
      decide_reason = `ALK_DROP_BLOCKED;
    end else if (decide_sdu_over) begin
      decide_reason = `ALK_DROP_SDU;
    end else begin
      decide_reason = `ALK_DROP_NONE;
    end
  end

  // blocked flags
  // A frame that blocks its stream in the same cycle as a table write to that flag wins,
  // because it is the later event of the two.
  always @(posedge clk) begin
    if (rst) begin
      blocked_reg <= {FILTERS{1'b0}};
    end else begin
      if (blocked_we) begin
        blocked_reg[blocked_index] <= blocked_wvalue;
      end
      if (decide_set_block) begin
        blocked_reg[decide_handle] <= 1'b1;
      end
    end
  end

  assign blocked_value = blocked_reg[blocked_index];

  reg evt_blocked_reg;

  always @(posedge clk) begin
    if (rst) begin
      evt_blocked_reg <= 1'b0;
    end else begin
      evt_blocked_reg <= decide_set_block && !blocked_reg[decide_handle];
    end
  end

  assign psfp_evt_blocked    = evt_blocked_reg;

  // the meter reads its RAM with the frame of stage 0
  assign meter_frame_valid   = decide_valid;
  assign meter_frame_metered = decide_queue[`ALK_PSQ_METER_EN];
  assign meter_frame_meter   = decide_queue[`ALK_PSQ_METER+:MW];
  // only a frame within the port's maximum length is charged, and that length fits LW
  assign meter_frame_len     = decide_len[LW-1:0];
  assign meter_frame_dei     = decide_queue[`ALK_PSQ_DEI];

  // fields carried from stage 0 to the gate stage
  localparam F_PORT = 0;
  localparam F_REASON = F_PORT + PW;
  localparam F_MASK = F_REASON + RW;
  localparam F_CLASS = F_MASK + 16;
  localparam F_DEI = F_CLASS + CW;
  localparam F_PTP = F_DEI + 1;
  localparam F_LEN = F_PTP + 1;
  localparam F_LEARN = F_LEN + RLW;
  localparam F_SA = F_LEARN + 1;
  localparam F_VID = F_SA + 48;
  localparam F_APPLY = F_VID + 12;
  localparam F_HANDLE = F_APPLY + 1;
  localparam F_SDU_PASS = F_HANDLE + HANDLE_W;
  localparam F_GATE_EN = F_SDU_PASS + 1;
  localparam F_GATE = F_GATE_EN + 1;
  localparam F_METER_EN = F_GATE + GW;
  localparam F_METER = F_METER_EN + 1;
  localparam F_STATE = F_METER + MW;
  localparam F_W = F_STATE + SGS_W;
  localparam GATE_STAGE = 10;

  reg [F_W-1:0] decide_fields;

  always @(*) begin
    decide_fields                     = {F_W{1'b0}};
    decide_fields[F_PORT+:PW]         = decide_port;
    decide_fields[F_REASON+:RW]       = decide_reason;
    decide_fields[F_MASK+:16]         = decide_queue[`ALK_PSQ_MASK+:16];
    decide_fields[F_CLASS+:CW]        = decide_class;
    decide_fields[F_DEI]              = decide_queue[`ALK_PSQ_DEI];
    decide_fields[F_PTP]              = decide_tail[`ALK_TAIL_PTP];
    decide_fields[F_LEN+:RLW]         = decide_len;
    decide_fields[F_LEARN]            = decide_queue[`ALK_PSQ_LEARN];
    decide_fields[F_SA+:48]           = decide_queue[`ALK_PSQ_SA+:48];
    decide_fields[F_VID+:12]          = decide_queue[`ALK_PSQ_VID+:12];
    decide_fields[F_APPLY]            = decide_apply;
    decide_fields[F_HANDLE+:HANDLE_W] = decide_handle;
    decide_fields[F_SDU_PASS]         = !decide_sdu_over;
    decide_fields[F_GATE_EN]          = decide_queue[`ALK_PSQ_GATE_EN];
    decide_fields[F_GATE+:GW]         = decide_queue[`ALK_PSQ_GATE+:GW];
    decide_fields[F_METER_EN]         = decide_queue[`ALK_PSQ_METER_EN];
    decide_fields[F_METER+:MW]        = decide_queue[`ALK_PSQ_METER+:MW];
    decide_fields[F_STATE+:SGS_W]     = decide_state;
  end

  reg [GATE_STAGE:1] tail_valid_reg;
  reg [F_W-1:0] tail_fields_reg[1:GATE_STAGE];
  integer t;

  always @(posedge clk) begin
    if (rst) begin
      tail_valid_reg <= {GATE_STAGE{1'b0}};
    end else begin
      tail_valid_reg <= {tail_valid_reg[GATE_STAGE-1:1], decide_valid};
    end
  end

  always @(posedge clk) begin
    tail_fields_reg[1] <= decide_fields;
    for (t = 2; t <= GATE_STAGE; t = t + 1) begin
      tail_fields_reg[t] <= tail_fields_reg[t-1];
    end
  end

  wire unused_tail = &{1'b0, decide_tail[`ALK_TAIL_MSGTYPE], decide_tail[`ALK_TAIL_SEQID]};

  // interval octet budget per gate: sequence of the interval and octets left
  // Both are written from the register of stage 11, the sequence into flops and the octets left
  // into a RAM that returns old data on a same-gate read, so stage 10 takes both from the writes
  // of stages 11 and 12 that its read at stage 9 missed.
  reg [GN-1:0] budget_valid_reg;
  reg [QW-1:0] budget_seq_reg[0:GN-1];
  wire [31:0] g10_left;
  wire [F_W-1:0] f9 = tail_fields_reg[GATE_STAGE-1];
  wire [F_W-1:0] f10 = tail_fields_reg[GATE_STAGE];
  wire [GW-1:0] gate9 = f9[F_GATE+:GW];
  wire [GW-1:0] gate10 = f10[F_GATE+:GW];
  wire [SGS_W-1:0] state9 = f9[F_STATE+:SGS_W];
  wire [SGS_W-1:0] state10 = f10[F_STATE+:SGS_W];
  wire unused_f9 = &{1'b0, f9, state9, state10};
  reg g10_valid_reg;
  reg [QW-1:0] g10_seq_reg;
  reg g10_new_pass_reg;
  reg [31:0] g10_new_left_reg;
  reg budget_we11_reg;
  reg [GW-1:0] budget_gate11_reg;
  reg [QW-1:0] budget_seq11_reg;
  reg [31:0] budget_left11_reg;
  reg budget_we12_reg;
  reg [GW-1:0] budget_gate12_reg;
  reg [QW-1:0] budget_seq12_reg;
  reg [31:0] budget_left12_reg;

  alk_ram_1r1w #(
      .DEPTH (GN),
      .WIDTH (32),
      .ADDR_W(GW)
  ) u_budget_left (
      .clk  (clk),
      .ren  (tail_valid_reg[GATE_STAGE-1]),
      .raddr(gate9),
      .rdata(g10_left),
      .wen  (budget_we11_reg),
      .waddr(budget_gate11_reg),
      .wdata(budget_left11_reg)
  );

  // The flags and enables of the frame's gate are picked a stage early, with a flag on its way
  // from the gate stage taken in, so the gate stage only sees the frame in front of it.
  reg g10_closed_reg;
  reg g10_inv_rx_en_reg;
  reg g10_octets_en_reg;
  reg set_inv_rx_reg;
  reg set_octets_reg;
  reg [GW-1:0] set_gate_reg;

  always @(posedge clk) begin
    g10_closed_reg    <= inv_rx_flag[gate9] || octets_flag[gate9] ||
        ((set_inv_rx_reg || set_octets_reg) && (set_gate_reg == gate9));
    g10_inv_rx_en_reg <= inv_rx_en[gate9];
    g10_octets_en_reg <= octets_en[gate9];
  end

  always @(posedge clk) begin
    g10_valid_reg    <= budget_valid_reg[gate9];
    g10_seq_reg      <= budget_seq_reg[gate9];
    g10_new_pass_reg <= state9[`ALK_SGS_OCTET_MAX] >= {{(32 - RLW) {1'b0}}, f9[F_LEN+:RLW]};
    g10_new_left_reg <= state9[`ALK_SGS_OCTET_MAX] - {{(32 - RLW) {1'b0}}, f9[F_LEN+:RLW]};
  end

  // stage 10, stream gate
  wire forward10 = budget_we11_reg && (budget_gate11_reg == gate10);
  wire forward12 = budget_we12_reg && (budget_gate12_reg == gate10);
  reg [QW-1:0] seq10;

  always @(*) begin
    if (forward10) begin
      seq10 = budget_seq11_reg;
    end else if (forward12) begin
      seq10 = budget_seq12_reg;
    end else begin
      seq10 = g10_seq_reg;
    end
  end

  wire [RLW-1:0] len10 = f10[F_LEN+:RLW];
  wire same_interval10 = (forward10 || forward12 || g10_valid_reg) && (seq10 == state10[`ALK_SGS_SEQ]);
  wire limited10 = state10[`ALK_SGS_OCTET_MAX] != 32'd0;

  // each source of the octets left is tested and reduced by the length before the forward
  // select, so the select follows the adders instead of leading into them
  // Bit 32 of a rest is set when the octets left are short of the length.
  `include "alk_psfp_add.vh"

  wire [39:0] minus_len10 = ~{{(40 - RLW) {1'b0}}, len10};

  wire [40:0] rest11_sum = add_select({8'd0, budget_left11_reg}, minus_len10, 1'b1);
  wire [40:0] rest12_sum = add_select({8'd0, budget_left12_reg}, minus_len10, 1'b1);
  wire [40:0] rest_ram_sum = add_select({8'd0, g10_left}, minus_len10, 1'b1);
  wire [32:0] rest11 = {!rest11_sum[40], rest11_sum[31:0]};
  wire [32:0] rest12 = {!rest12_sum[40], rest12_sum[31:0]};
  wire [32:0] rest_ram = {!rest_ram_sum[40], rest_ram_sum[31:0]};
  wire unused_rest = &{1'b0, rest11_sum[39:32], rest12_sum[39:32], rest_ram_sum[39:32]};
  reg [32:0] rest10;

  always @(*) begin
    if (forward10) begin
      rest10 = rest11;
    end else if (forward12) begin
      rest10 = rest12;
    end else begin
      rest10 = rest_ram;
    end
  end

  wire budget_pass10 = !limited10 || (same_interval10 ? !rest10[32] : g10_new_pass_reg);
  wire [31:0] budget_left10 = same_interval10 ? rest10[31:0] : g10_new_left_reg;
  wire reach_gate10 = tail_valid_reg[GATE_STAGE] && (f10[F_REASON+:RW] == `ALK_DROP_NONE) && f10[F_GATE_EN];
  wire flag_pending10 = (set_inv_rx_reg || set_octets_reg) && (set_gate_reg == gate10);
  wire flag_closed10 = g10_closed_reg || flag_pending10;
  wire open10 = state10[`ALK_SGS_OPEN] && !flag_closed10;
  wire gate_drop10 = reach_gate10 && (!open10 || !budget_pass10);
  wire budget_we10 = reach_gate10 && open10 && limited10 && budget_pass10;
  reg [RW-1:0] reason10;

  // The flags are set from a register, to keep the 256 flags of the gate unit out of the gate
  // stage, and the flag on its way closes the gate for the frame behind.
  always @(posedge clk) begin
    if (rst) begin
      set_inv_rx_reg <= 1'b0;
      set_octets_reg <= 1'b0;
    end else begin
      set_inv_rx_reg <= reach_gate10 && !open10 && g10_inv_rx_en_reg;
      set_octets_reg <= reach_gate10 && open10 && !budget_pass10 && g10_octets_en_reg;
    end
  end

  always @(posedge clk) begin
    set_gate_reg <= gate10;
  end

  assign set_inv_rx = set_inv_rx_reg;
  assign set_octets = set_octets_reg;
  assign set_gate   = set_gate_reg;

  always @(*) begin
    reason10 = f10[F_REASON+:RW];
    if (gate_drop10) begin
      reason10 = `ALK_DROP_GATE;
    end
  end

  // An event that reuses the sequence number of a stored budget retires it, so an interval
  // 256 events later never inherits an old budget. A budget still on its way from stage 11 is
  // retired by not storing it.
  wire event_retire = event_valid && (budget_seq_reg[event_gate] == event_seq);
  wire event_retire11 = event_valid && budget_we11_reg && (budget_gate11_reg == event_gate) &&
      (budget_seq11_reg == event_seq);

  always @(posedge clk) begin
    if (rst) begin
      budget_we11_reg  <= 1'b0;
      budget_we12_reg  <= 1'b0;
      budget_valid_reg <= {GN{1'b0}};
    end else begin
      budget_we11_reg <= budget_we10;
      budget_we12_reg <= budget_we11_reg;
      if (event_retire || event_retire11) begin
        budget_valid_reg[event_gate] <= 1'b0;
      end
      if (budget_we11_reg && !event_retire11) begin
        budget_valid_reg[budget_gate11_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    budget_gate11_reg <= gate10;
    budget_seq11_reg  <= state10[`ALK_SGS_SEQ];
    budget_left11_reg <= budget_left10;
    budget_gate12_reg <= budget_gate11_reg;
    budget_seq12_reg  <= budget_seq11_reg;
    budget_left12_reg <= budget_left11_reg;
    if (budget_we11_reg) begin
      budget_seq_reg[budget_gate11_reg] <= budget_seq11_reg;
    end
  end

  // stage 11, meter color
  reg t11_valid_reg;
  reg [F_W-1:0] f11;
  reg [RW-1:0] reason11_reg;
  reg gate_pass11_reg;

  always @(posedge clk) begin
    if (rst) begin
      t11_valid_reg <= 1'b0;
    end else begin
      t11_valid_reg <= tail_valid_reg[GATE_STAGE];
    end
  end

  always @(posedge clk) begin
    f11             <= f10;
    reason11_reg    <= reason10;
    gate_pass11_reg <= (f10[F_REASON+:RW] == `ALK_DROP_NONE) && !gate_drop10;
  end

  wire reach_meter11 = (reason11_reg == `ALK_DROP_NONE) && f11[F_METER_EN];
  wire [1:0] color11 = reach_meter11 ? meter_color : `ALK_COLOR_GREEN;
  wire meter_drop11 = (color11 == `ALK_COLOR_RED) || ((color11 == `ALK_COLOR_YELLOW) && meter_drop_yellow);
  reg [RW-1:0] reason11;

  assign meter_reach = t11_valid_reg && reach_meter11;

  always @(*) begin
    reason11 = reason11_reg;
    if (reach_meter11 && meter_drop11) begin
      reason11 = `ALK_DROP_RED;
    end
  end

  wire                  drop11 = reason11 != `ALK_DROP_NONE;
  wire [        PW-1:0] port11 = f11[F_PORT+:PW];

  // verdict
  reg  [         N-1:0] verdict_valid_reg;
  reg  [`ALK_VER_W-1:0] verdict_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      verdict_valid_reg <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        verdict_valid_reg[i] <= t11_valid_reg && (port11 == i[PW-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (t11_valid_reg) begin
      verdict_data_reg                  <= {`ALK_VER_W{1'b0}};
      verdict_data_reg[`ALK_VER_DROP]   <= drop11;
      verdict_data_reg[`ALK_VER_REASON] <= reason11;
      verdict_data_reg[`ALK_VER_MASK]   <= f11[F_MASK+:16];
      verdict_data_reg[`ALK_VER_CLASS]  <= f11[F_CLASS+:CW];
      verdict_data_reg[`ALK_VER_DE]     <= f11[F_DEI] || (color11 == `ALK_COLOR_YELLOW);
      verdict_data_reg[`ALK_VER_PTP]    <= f11[F_PTP];
      verdict_data_reg[`ALK_VER_LEN]    <= f11[F_LEN+:RLW];
    end
  end

  assign m_verdict_valid = verdict_valid_reg;
  assign m_verdict_data  = {N{verdict_data_reg}};

  // per-stream statistics
  reg pst_valid_reg;
  reg [`ALK_PST_W-1:0] pst_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      pst_valid_reg <= 1'b0;
    end else begin
      pst_valid_reg <= t11_valid_reg && f11[F_APPLY];
    end
  end

  always @(posedge clk) begin
    if (t11_valid_reg) begin
      pst_data_reg                    <= {`ALK_PST_W{1'b0}};
      pst_data_reg[`ALK_PST_FILTER]   <= f11[F_HANDLE+:HANDLE_W];
      pst_data_reg[`ALK_PST_PASS]     <= gate_pass11_reg;
      pst_data_reg[`ALK_PST_SDU_PASS] <= f11[F_SDU_PASS];
      pst_data_reg[`ALK_PST_RED]      <= color11 == `ALK_COLOR_RED;
      pst_data_reg[`ALK_PST_METER]    <= f11[F_METER+:MW];
      pst_data_reg[`ALK_PST_METER_EN] <= f11[F_METER_EN];
      pst_data_reg[`ALK_PST_COLOR]    <= color11;
    end
  end

  assign pst_valid = pst_valid_reg;
  assign pst_data  = pst_data_reg;

  // learn request
  // A learn that arrives while one is held is dropped, so learning never stalls the verdicts.
  reg learn_valid_reg;
  reg [`ALK_LEARN_W-1:0] learn_data_reg;
  wire learn_want = t11_valid_reg && !drop11 && f11[F_LEARN];
  wire learn_load = learn_want && (!learn_valid_reg || m_learn_ready);

  always @(posedge clk) begin
    if (rst) begin
      learn_valid_reg <= 1'b0;
    end else if (learn_load) begin
      learn_valid_reg <= 1'b1;
    end else if (m_learn_ready) begin
      learn_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (learn_load) begin
      learn_data_reg                  <= {`ALK_LEARN_W{1'b0}};
      learn_data_reg[`ALK_LEARN_MAC]  <= f11[F_SA+:48];
      learn_data_reg[`ALK_LEARN_VID]  <= f11[F_VID+:12];
      learn_data_reg[`ALK_LEARN_PORT] <= port11;
    end
  end

  assign m_learn_valid = learn_valid_reg;
  assign m_learn_data  = learn_data_reg;

endmodule
