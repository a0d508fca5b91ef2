`include "alk_defs.vh"

module alk_fdb #(
    parameter NUM_PORTS = 16
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [           NUM_PORTS-1:0] s_hdr_valid,
    output wire [           NUM_PORTS-1:0] s_hdr_ready,
    input  wire [NUM_PORTS*`ALK_HDR_W-1:0] s_hdr_data,
    output reg                             m_res_valid,
    output reg  [          `ALK_RES_W-1:0] m_res_data,
    input  wire                            s_learn_valid,
    output wire                            s_learn_ready,
    input  wire [        `ALK_LEARN_W-1:0] s_learn_data,
    input  wire                            cfg_age_enable,
    /* verilator lint_off UNUSEDSIGNAL */
    // the visit interval is the period over 1024, so the low bits go unused
    input  wire [                    31:0] cfg_age_period,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [      `ALK_MAX_PORTS-1:0] cfg_mgmt_mask,
    input  wire                            tbl_cmd_valid,
    input  wire [       `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [       `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [    `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // entries of both tables fit in the low bits of the table data
    input  wire [     `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                            tbl_done,
    output wire [       `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [    `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [     `ALK_TBL_DATA_W-1:0] tbl_rdata,
    output reg                             evt_learn,
    output reg                             evt_learn_drop,
    output reg                             evt_age,
    output reg                             init_done
);

  // reset stage
  wire rst_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  localparam HDR_W = `ALK_HDR_W;
  localparam PORT_W = `ALK_PORT_W;
  localparam MASK_W = `ALK_MAX_PORTS;
  localparam SETS = 1024;
  localparam SET_W = 10;
  localparam ENTRY_W = `ALK_MACE_VALID + 1;
  localparam WORD_W = 4 * ENTRY_W;
  localparam VLAN_W = `ALK_VLANE_VALID + 1;
  localparam [MASK_W-1:0] PORT_MASK = (NUM_PORTS >= MASK_W) ? {MASK_W{1'b1}} :
      ((16'd1 << NUM_PORTS) - 16'd1);

  // frame fields
  localparam FO_PORT = 0;
  localparam FO_DA = FO_PORT + PORT_W;
  localparam FO_SA = FO_DA + 48;
  localparam FO_VID = FO_SA + 48;
  localparam FO_PCP = FO_VID + 12;
  localparam FO_DEI = FO_PCP + 3;
  localparam FO_EXPRESS = FO_DEI + 1;
  localparam FO_SHORT = FO_EXPRESS + 1;
  localparam FO_TS = FO_SHORT + 1;
  localparam FO_TSNS = FO_TS + `ALK_TIME_W;
  localparam FO_EPOCH = FO_TSNS + `ALK_STIME_W;
  localparam FRAME_W = FO_EPOCH + `ALK_EPOCH_W;


  genvar b;
  integer              p;
  integer              w;

  // init sweep
  reg                  init_active_reg;
  reg     [      11:0] init_count_reg;
  wire                 bank_init_valid;
  wire    [VLAN_W-1:0] vlan_default;

  always @(posedge clk) begin
    if (rst_local) begin
      init_active_reg <= 1'b1;
      init_count_reg <= 12'd0;
      init_done <= 1'b0;
    end else if (init_active_reg) begin
      init_count_reg <= init_count_reg + 12'd1;
      if (init_count_reg == 12'hFFF) begin
        init_active_reg <= 1'b0;
        init_done <= 1'b1;
      end
    end
  end

  assign bank_init_valid = init_active_reg && (init_count_reg[11:SET_W] == 2'd0);

  assign vlan_default[`ALK_VLANE_MEMBERS] = PORT_MASK;
  assign vlan_default[`ALK_VLANE_LEARN] = 1'b1;
  assign vlan_default[`ALK_VLANE_VALID] = 1'b1;

  // intake
  reg                  s1_valid_reg;
  reg  [  FRAME_W-1:0] s1_frame_reg;
  reg                  s2_valid_reg;
  reg  [  FRAME_W-1:0] s2_frame_reg;
  reg                  s2_phase_reg;
  reg                  s2_da_bank_reg;
  reg  [    SET_W-1:0] s2_da_set_reg;
  reg                  s2_sa_bank_reg;
  reg  [    SET_W-1:0] s2_sa_set_reg;
  reg                  s2_two_cycle_reg;
  wire                 stall;
  wire                 last_issue;
  wire                 take;
  wire [NUM_PORTS-1:0] grant;
  wire [   PORT_W-1:0] grant_idx;
  wire                 grant_any;
  reg  [    HDR_W-1:0] hdr_pick;
  wire [  FRAME_W-1:0] hdr_frame;

  assign stall = s2_valid_reg && s2_two_cycle_reg && !s2_phase_reg;
  assign last_issue = s2_valid_reg && !stall;
  assign take = init_done && !rst_local && !stall;

  alk_rr_arb #(
      .N    (NUM_PORTS),
      .IDX_W(PORT_W)
  ) u_intake_arb (
      .clk      (clk),
      .rst      (rst_local),
      .req      (s_hdr_valid & {NUM_PORTS{init_done}}),
      .advance  (take),
      .grant    (grant),
      .grant_idx(grant_idx),
      .grant_any(grant_any)
  );

  assign s_hdr_ready = grant & {NUM_PORTS{take}};

  always @(*) begin
    hdr_pick = {HDR_W{1'b0}};
    for (p = 0; p < NUM_PORTS; p = p + 1) begin
      hdr_pick = hdr_pick | (s_hdr_data[p*HDR_W+:HDR_W] & {HDR_W{grant[p]}});
    end
  end

  assign hdr_frame = {
    hdr_pick[`ALK_HDR_EPOCH],
    hdr_pick[`ALK_HDR_TSNS],
    hdr_pick[`ALK_HDR_TS],
    hdr_pick[`ALK_HDR_SHORT],
    hdr_pick[`ALK_HDR_EXPRESS],
    hdr_pick[`ALK_HDR_DEI],
    hdr_pick[`ALK_HDR_PCP],
    hdr_pick[`ALK_HDR_VID],
    hdr_pick[`ALK_HDR_SA],
    hdr_pick[`ALK_HDR_DA],
    grant_idx
  };

  // hash step
  wire             da_bank;
  wire [SET_W-1:0] da_set;
  wire             sa_bank;
  wire [SET_W-1:0] sa_set;

  alk_fdb_hash u_da_hash (
      .mac (s1_frame_reg[FO_DA+:48]),
      .vid (s1_frame_reg[FO_VID+:12]),
      .bank(da_bank),
      .set (da_set)
  );

  alk_fdb_hash u_sa_hash (
      .mac (s1_frame_reg[FO_SA+:48]),
      .vid (s1_frame_reg[FO_VID+:12]),
      .bank(sa_bank),
      .set (sa_set)
  );

  always @(posedge clk) begin
    if (rst_local) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s2_phase_reg <= 1'b0;
    end else begin
      s2_phase_reg <= stall;
      if (!stall) begin
        s1_valid_reg <= take && grant_any;
        s2_valid_reg <= s1_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!stall) begin
      s1_frame_reg <= hdr_frame;
      s2_frame_reg <= s1_frame_reg;
      s2_da_bank_reg <= da_bank;
      s2_da_set_reg <= da_set;
      s2_sa_bank_reg <= sa_bank;
      s2_sa_set_reg <= sa_set;
      // sets compared a stage early, so the stall and the table enables come from flops
      s2_two_cycle_reg <= (da_bank == sa_bank) && (da_set != sa_set);
    end
  end

  // bank reads, DA first when both fall in one bank
  wire [         1:0] lk_en;
  wire [ 2*SET_W-1:0] lk_set;
  wire [2*WORD_W-1:0] rd_word;
  reg  [  WORD_W-1:0] hold_word_reg;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_lookup
      assign lk_en[b] = s2_valid_reg && (s2_phase_reg ? (s2_sa_bank_reg == b) :
          ((s2_da_bank_reg == b) || (!s2_two_cycle_reg && s2_sa_bank_reg == b)));
      assign lk_set[b*SET_W+:SET_W] = (!s2_phase_reg && s2_da_bank_reg == b) ? s2_da_set_reg :
          s2_sa_set_reg;
    end
  endgenerate

  // read return
  reg                s3_valid_reg;
  reg  [FRAME_W-1:0] s3_frame_reg;
  reg                s3_two_cycle_reg;
  reg                s3_da_bank_reg;
  reg  [  SET_W-1:0] s3_da_set_reg;
  reg                s3_sa_bank_reg;
  reg  [  SET_W-1:0] s3_sa_set_reg;
  wire [ VLAN_W-1:0] vlan_rdata;

  always @(posedge clk) begin
    if (rst_local) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= last_issue;
    end
  end

  always @(posedge clk) begin
    s3_frame_reg <= s2_frame_reg;
    s3_two_cycle_reg <= s2_two_cycle_reg;
    s3_da_bank_reg <= s2_da_bank_reg;
    s3_da_set_reg <= s2_da_set_reg;
    s3_sa_bank_reg <= s2_sa_bank_reg;
    s3_sa_set_reg <= s2_sa_set_reg;
  end

  // The table answers two cycles after the read, so the DA word of a frame that read one bank
  // twice is here while its SA read is still in flight.
  reg               s4_valid_reg;
  reg [FRAME_W-1:0] s4_frame_reg;
  reg               s4_two_cycle_reg;
  reg               s4_da_bank_reg;
  reg [  SET_W-1:0] s4_da_set_reg;
  reg               s4_sa_bank_reg;
  reg [  SET_W-1:0] s4_sa_set_reg;

  always @(posedge clk) begin
    if (s3_valid_reg && s3_two_cycle_reg) begin
      hold_word_reg <= rd_word[s3_da_bank_reg*WORD_W+:WORD_W];
    end
  end

  always @(posedge clk) begin
    if (rst_local) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    s4_frame_reg <= s3_frame_reg;
    s4_two_cycle_reg <= s3_two_cycle_reg;
    s4_da_bank_reg <= s3_da_bank_reg;
    s4_da_set_reg <= s3_da_set_reg;
    s4_sa_bank_reg <= s3_sa_bank_reg;
    s4_sa_set_reg <= s3_sa_set_reg;
  end

  // compare inputs
  reg               s5_valid_reg;
  reg [FRAME_W-1:0] s5_frame_reg;
  reg [ WORD_W-1:0] s5_da_word_reg;
  reg [ WORD_W-1:0] s5_sa_word_reg;
  reg [ VLAN_W-1:0] s5_vlan_reg;
  reg               s5_da_bank_reg;
  reg [  SET_W-1:0] s5_da_set_reg;
  reg               s5_sa_bank_reg;
  reg [  SET_W-1:0] s5_sa_set_reg;

  always @(posedge clk) begin
    if (rst_local) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    s5_frame_reg <= s4_frame_reg;
    s5_da_word_reg <= s4_two_cycle_reg ? hold_word_reg : rd_word[s4_da_bank_reg*WORD_W+:WORD_W];
    s5_sa_word_reg <= rd_word[s4_sa_bank_reg*WORD_W+:WORD_W];
    s5_vlan_reg <= vlan_rdata;
    s5_da_bank_reg <= s4_da_bank_reg;
    s5_da_set_reg <= s4_da_set_reg;
    s5_sa_bank_reg <= s4_sa_bank_reg;
    s5_sa_set_reg <= s4_sa_set_reg;
  end

  // four-way compare
  reg  [        3:0] da_match;
  reg  [        3:0] sa_match;
  reg  [ MASK_W-1:0] da_mask;
  reg  [        1:0] da_way;
  reg  [        1:0] sa_way;
  reg  [        3:0] sa_stays;
  wire [ MASK_W-1:0] sa_source;
  /* verilator lint_off UNUSEDSIGNAL */
  // the SA side needs only the key, the DA side also the mask
  wire [ENTRY_W-1:0] da_entry  [0:3];
  wire [ENTRY_W-1:0] sa_entry  [0:3];
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (b = 0; b < 4; b = b + 1) begin : g_way
      assign da_entry[b] = s5_da_word_reg[b*ENTRY_W+:ENTRY_W];
      assign sa_entry[b] = s5_sa_word_reg[b*ENTRY_W+:ENTRY_W];
    end
  endgenerate

  // a station already known on this port, or a static one, needs no learn
  assign sa_source = {{(MASK_W - 1) {1'b0}}, 1'b1} << s5_frame_reg[FO_PORT+:PORT_W];

  always @(*) begin
    da_mask = {MASK_W{1'b0}};
    for (w = 0; w < 4; w = w + 1) begin
      da_match[w] = da_entry[w][`ALK_MACE_VALID] &&
          (da_entry[w][`ALK_MACE_MAC] == s5_frame_reg[FO_DA+:48]) &&
          (da_entry[w][`ALK_MACE_VID] == s5_frame_reg[FO_VID+:12]);
      sa_match[w] = sa_entry[w][`ALK_MACE_VALID] &&
          (sa_entry[w][`ALK_MACE_MAC] == s5_frame_reg[FO_SA+:48]) &&
          (sa_entry[w][`ALK_MACE_VID] == s5_frame_reg[FO_VID+:12]);
      sa_stays[w] = sa_match[w] &&
          (sa_entry[w][`ALK_MACE_STATIC] || (sa_entry[w][`ALK_MACE_MASK] == sa_source));
      da_mask = da_mask | (da_entry[w][`ALK_MACE_MASK] & {MASK_W{da_match[w]}});
    end
    da_way = da_match[0] ? 2'd0 : (da_match[1] ? 2'd1 : (da_match[2] ? 2'd2 : 2'd3));
    sa_way = sa_match[0] ? 2'd0 : (sa_match[1] ? 2'd1 : (sa_match[2] ? 2'd2 : 2'd3));
  end

  reg               s6_valid_reg;
  reg [FRAME_W-1:0] s6_frame_reg;
  reg               s6_da_hit_reg;
  reg [        1:0] s6_da_way_reg;
  reg [ MASK_W-1:0] s6_da_mask_reg;
  reg               s6_sa_hit_reg;
  reg               s6_sa_known_reg;
  reg [        1:0] s6_sa_way_reg;
  reg [ VLAN_W-1:0] s6_vlan_reg;
  reg               s6_link_local_reg;
  reg               s6_da_bank_reg;
  reg [  SET_W-1:0] s6_da_set_reg;
  reg               s6_sa_bank_reg;
  reg [  SET_W-1:0] s6_sa_set_reg;

  always @(posedge clk) begin
    if (rst_local) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    s6_frame_reg <= s5_frame_reg;
    s6_da_hit_reg <= |da_match;
    s6_da_way_reg <= da_way;
    s6_da_mask_reg <= da_mask;
    s6_sa_hit_reg <= |sa_match;
    s6_sa_known_reg <= |sa_stays;
    s6_sa_way_reg <= sa_way;
    s6_vlan_reg <= s5_vlan_reg;
    s6_link_local_reg <= s5_frame_reg[FO_DA+4+:44] == 44'h0180C200000;
    s6_da_bank_reg <= s5_da_bank_reg;
    s6_da_set_reg <= s5_da_set_reg;
    s6_sa_bank_reg <= s5_sa_bank_reg;
    s6_sa_set_reg <= s5_sa_set_reg;
  end

  // forwarding result
  wire [       PORT_W-1:0] res_port;
  wire [       MASK_W-1:0] res_source;
  wire [       MASK_W-1:0] res_members;
  wire [       MASK_W-1:0] res_limit;
  wire [       MASK_W-1:0] res_base;
  wire [       MASK_W-1:0] res_mask;
  wire                     res_short;
  reg                      res_drop;
  reg  [`ALK_REASON_W-1:0] res_reason;

  assign res_port = s6_frame_reg[FO_PORT+:PORT_W];
  assign res_source = {{(MASK_W - 1) {1'b0}}, 1'b1} << res_port;
  assign res_members = s6_vlan_reg[`ALK_VLANE_MEMBERS];
  assign res_limit = res_members & PORT_MASK & ~res_source;
  assign res_base = s6_link_local_reg ? cfg_mgmt_mask : (s6_da_hit_reg ? s6_da_mask_reg : res_members);
  assign res_mask = res_base & res_limit;
  assign res_short = s6_frame_reg[FO_SHORT];

  always @(*) begin
    res_drop = 1'b1;
    if (!s6_vlan_reg[`ALK_VLANE_VALID]) begin
      res_reason = `ALK_DROP_VLAN_UNK;
    end else if ((res_members & res_source) == {MASK_W{1'b0}}) begin
      res_reason = `ALK_DROP_NOT_MEMBER;
    end else if (res_mask == {MASK_W{1'b0}}) begin
      res_reason = `ALK_DROP_EMPTY_MASK;
    end else begin
      res_drop   = 1'b0;
      res_reason = `ALK_DROP_NONE;
    end
  end

  always @(posedge clk) begin
    if (rst_local) begin
      m_res_valid <= 1'b0;
    end else begin
      m_res_valid <= s6_valid_reg;
    end
  end

  always @(posedge clk) begin
    m_res_data <= {`ALK_RES_W{1'b0}};
    m_res_data[`ALK_RES_PORT] <= res_port;
    m_res_data[`ALK_RES_DROP] <= res_drop;
    m_res_data[`ALK_RES_REASON] <= res_reason;
    m_res_data[`ALK_RES_MASK] <= res_drop ? {MASK_W{1'b0}} : res_mask;
    m_res_data[`ALK_RES_LEARN] <= s6_vlan_reg[`ALK_VLANE_VALID] && s6_vlan_reg[`ALK_VLANE_LEARN] &&
        !s6_frame_reg[FO_SA+40] && !res_short && !s6_sa_known_reg;
    m_res_data[`ALK_RES_DA] <= s6_frame_reg[FO_DA+:48];
    m_res_data[`ALK_RES_SA] <= s6_frame_reg[FO_SA+:48];
    m_res_data[`ALK_RES_VID] <= s6_frame_reg[FO_VID+:12];
    m_res_data[`ALK_RES_PCP] <= s6_frame_reg[FO_PCP+:3];
    m_res_data[`ALK_RES_DEI] <= s6_frame_reg[FO_DEI];
    m_res_data[`ALK_RES_EXPRESS] <= s6_frame_reg[FO_EXPRESS];
    m_res_data[`ALK_RES_TS] <= s6_frame_reg[FO_TS+:`ALK_TIME_W];
    m_res_data[`ALK_RES_TSNS] <= s6_frame_reg[FO_TSNS+:`ALK_STIME_W];
    m_res_data[`ALK_RES_EPOCH] <= s6_frame_reg[FO_EPOCH+:`ALK_EPOCH_W];
  end

  // learn intake
  reg                     lin_valid_reg;
  reg  [`ALK_LEARN_W-1:0] lin_data_reg;
  wire                    lin_bank;
  wire [       SET_W-1:0] lin_set;
  wire [             1:0] learn_push;
  wire [             1:0] learn_space;
  wire                    queue_drop;

  assign s_learn_ready = init_done && !rst_local;

  always @(posedge clk) begin
    if (rst_local) begin
      lin_valid_reg <= 1'b0;
    end else begin
      lin_valid_reg <= s_learn_valid && init_done;
    end
  end

  always @(posedge clk) begin
    lin_data_reg <= s_learn_data;
  end

  alk_fdb_hash u_learn_hash (
      .mac (lin_data_reg[`ALK_LEARN_MAC]),
      .vid (lin_data_reg[`ALK_LEARN_VID]),
      .bank(lin_bank),
      .set (lin_set)
  );

  assign learn_push = {lin_valid_reg && lin_bank, lin_valid_reg && !lin_bank};
  assign queue_drop = lin_valid_reg && !learn_space[lin_bank];

  // aging sweep
  localparam [2:0] VISITS_OWED_MAX = 3'd7;

  reg  [     21:0] age_limit_reg;
  reg  [     21:0] age_timer_reg;
  reg  [      2:0] visits_owed_reg;
  reg  [      1:0] visit_pending_reg;
  reg  [SET_W-1:0] visit_set_reg;
  reg  [SET_W-1:0] next_set_reg;
  wire             age_tick;
  wire             visit_start;
  wire [      1:0] sweep_ready;

  assign age_tick = init_done && cfg_age_enable && (age_timer_reg >= age_limit_reg);
  assign visit_start = (visits_owed_reg != 3'd0) && (visit_pending_reg == 2'd0);

  always @(posedge clk) begin
    if (rst_local) begin
      age_limit_reg <= 22'd0;
      age_timer_reg <= 22'd0;
      visits_owed_reg <= 3'd0;
      visit_pending_reg <= 2'd0;
      visit_set_reg <= {SET_W{1'b0}};
      next_set_reg <= {SET_W{1'b0}};
    end else begin
      age_limit_reg <= (cfg_age_period[31:10] == 22'd0) ? 22'd0 : cfg_age_period[31:10] - 22'd1;
      if (init_done && cfg_age_enable) begin
        age_timer_reg <= age_tick ? 22'd0 : age_timer_reg + 22'd1;
      end

      // Ticks that arrive while a visit waits for a busy bank are owed, so the sweep catches up
      // afterwards. Past seven owed visits a tick is lost.
      if (age_tick && !visit_start && visits_owed_reg != VISITS_OWED_MAX) begin
        visits_owed_reg <= visits_owed_reg + 3'd1;
      end else if (visit_start && !age_tick) begin
        visits_owed_reg <= visits_owed_reg - 3'd1;
      end

      if (visit_start) begin
        visit_pending_reg <= 2'b11;
        visit_set_reg <= next_set_reg;
        next_set_reg <= next_set_reg + 1'b1;
      end else begin
        visit_pending_reg <= visit_pending_reg & ~sweep_ready;
      end
    end
  end

  // table access
  wire                       vlan_free;
  wire                       vlan_access;
  wire                       vlan_csr_write;
  wire [               11:0] vlan_csr_addr;
  wire [         VLAN_W-1:0] vlan_csr_wdata;
  wire [                1:0] csr_valid;
  wire [                1:0] csr_ready;
  wire [  `ALK_TBL_OP_W-1:0] csr_op;
  wire [          SET_W-1:0] csr_set;
  wire [                1:0] csr_way;
  wire [          ENTRY_W:0] csr_entry;
  wire [                1:0] csr_done;
  wire [2*`ALK_TBL_ST_W-1:0] csr_status;
  wire [                3:0] csr_way_out;
  wire [  2*(ENTRY_W+1)-1:0] csr_entry_out;

  assign vlan_free = init_done && !last_issue;

  alk_fdb_access #(
      .SET_W(SET_W)
  ) u_access (
      .clk           (clk),
      .rst           (rst_local),
      .tbl_cmd_valid (tbl_cmd_valid),
      .tbl_cmd_table (tbl_cmd_table),
      .tbl_cmd_op    (tbl_cmd_op),
      .tbl_cmd_index (tbl_cmd_index),
      .tbl_cmd_data  (tbl_cmd_data[ENTRY_W:0]),
      .tbl_done      (tbl_done),
      .tbl_status    (tbl_status),
      .tbl_index     (tbl_index),
      .tbl_rdata     (tbl_rdata),
      .vlan_free     (vlan_free),
      .vlan_access   (vlan_access),
      .vlan_write    (vlan_csr_write),
      .vlan_addr     (vlan_csr_addr),
      .vlan_wdata    (vlan_csr_wdata),
      .vlan_rdata    (vlan_rdata),
      .bank_valid    (csr_valid),
      .bank_ready    (csr_ready),
      .bank_op       (csr_op),
      .bank_set      (csr_set),
      .bank_way      (csr_way),
      .bank_entry    (csr_entry),
      .bank_done     (csr_done),
      .bank_status   (csr_status),
      .bank_way_out  (csr_way_out),
      .bank_entry_out(csr_entry_out)
  );

  // VLAN table, lookups before table access
  wire              vlan_en;
  wire              vlan_we;
  wire [      11:0] vlan_addr;
  wire [VLAN_W-1:0] vlan_wdata;

  assign vlan_en = init_active_reg || last_issue || vlan_access;
  assign vlan_we = init_active_reg || (!last_issue && vlan_access && vlan_csr_write);
  assign vlan_addr = init_active_reg ? init_count_reg :
      (last_issue ? s2_frame_reg[FO_VID+:12] : vlan_csr_addr);
  assign vlan_wdata = init_active_reg ? ((init_count_reg == 12'd1) ? vlan_default : {VLAN_W{1'b0}}) :
      vlan_csr_wdata;

  // registered in front of the macros like the MAC table, so it answers with the MAC table
  alk_ram_sp #(
      .DEPTH    (4096),
      .WIDTH    (VLAN_W),
      .ADDR_W   (12),
      .INPUT_REG(1)
  ) u_vlan_table (
      .clk  (clk),
      .en   (vlan_en),
      .we   (vlan_we),
      .addr (vlan_addr),
      .wdata(vlan_wdata),
      .rdata(vlan_rdata)
  );

  // lookups in flight, DA and SA of stages 2 to 5, whose hits an aging visit must keep
  wire [8*SET_W-1:0] flight_set;
  wire [   8*60-1:0] flight_key;
  wire [    2*8-1:0] flight_valid;
  wire [        3:0] flight_stage_valid;

  assign flight_stage_valid = {
    s5_valid_reg && !s5_frame_reg[FO_SHORT],
    s4_valid_reg && !s4_frame_reg[FO_SHORT],
    s3_valid_reg && !s3_frame_reg[FO_SHORT],
    s2_valid_reg && !s2_frame_reg[FO_SHORT]
  };
  assign flight_set = {
    s5_sa_set_reg,
    s5_da_set_reg,
    s4_sa_set_reg,
    s4_da_set_reg,
    s3_sa_set_reg,
    s3_da_set_reg,
    s2_sa_set_reg,
    s2_da_set_reg
  };
  assign flight_key = {
    s5_frame_reg[FO_VID+:12],
    s5_frame_reg[FO_SA+:48],
    s5_frame_reg[FO_VID+:12],
    s5_frame_reg[FO_DA+:48],
    s4_frame_reg[FO_VID+:12],
    s4_frame_reg[FO_SA+:48],
    s4_frame_reg[FO_VID+:12],
    s4_frame_reg[FO_DA+:48],
    s3_frame_reg[FO_VID+:12],
    s3_frame_reg[FO_SA+:48],
    s3_frame_reg[FO_VID+:12],
    s3_frame_reg[FO_DA+:48],
    s2_frame_reg[FO_VID+:12],
    s2_frame_reg[FO_SA+:48],
    s2_frame_reg[FO_VID+:12],
    s2_frame_reg[FO_DA+:48]
  };

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_flight
      assign flight_valid[b*8+:8] = {
        flight_stage_valid[3] && (s5_sa_bank_reg == b),
        flight_stage_valid[3] && (s5_da_bank_reg == b),
        flight_stage_valid[2] && (s4_sa_bank_reg == b),
        flight_stage_valid[2] && (s4_da_bank_reg == b),
        flight_stage_valid[1] && (s3_sa_bank_reg == b),
        flight_stage_valid[1] && (s3_da_bank_reg == b),
        flight_stage_valid[0] && (s2_sa_bank_reg == b),
        flight_stage_valid[0] && (s2_da_bank_reg == b)
      };
    end
  endgenerate

  // banks
  wire [1:0] learn_pend;
  wire [1:0] drop_pend;
  wire [1:0] age_pend;
  wire [1:0] learn_ack;
  wire [1:0] drop_ack;
  wire [1:0] age_ack;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      alk_fdb_bank #(
          .SETS (SETS),
          .SET_W(SET_W)
      ) u_bank (
          .clk              (clk),
          .rst              (rst_local),
          .enable           (init_done),
          .init_valid       (bank_init_valid),
          .init_set         (init_count_reg[SET_W-1:0]),
          .lk_en            (lk_en[b]),
          .lk_set           (lk_set[b*SET_W+:SET_W]),
          .rd_word          (rd_word[b*WORD_W+:WORD_W]),
          .hit_a_valid      (s6_valid_reg && s6_da_hit_reg && !res_short && s6_da_bank_reg == b),
          .hit_a_set        (s6_da_set_reg),
          .hit_a_way        (s6_da_way_reg),
          .hit_b_valid      (s6_valid_reg && s6_sa_hit_reg && !res_short && s6_sa_bank_reg == b),
          .hit_b_set        (s6_sa_set_reg),
          .hit_b_way        (s6_sa_way_reg),
          .flight_valid     (flight_valid[b*8+:8]),
          .flight_set       (flight_set),
          .flight_key       (flight_key),
          .learn_valid      (learn_push[b]),
          .learn_ready      (learn_space[b]),
          .learn_data       ({lin_set, lin_data_reg}),
          .sweep_valid      (visit_pending_reg[b]),
          .sweep_ready      (sweep_ready[b]),
          .sweep_set        (visit_set_reg),
          .csr_valid        (csr_valid[b]),
          .csr_ready        (csr_ready[b]),
          .csr_op           (csr_op),
          .csr_set          (csr_set),
          .csr_way          (csr_way),
          .csr_entry        (csr_entry),
          .csr_done         (csr_done[b]),
          .csr_status       (csr_status[b*`ALK_TBL_ST_W+:`ALK_TBL_ST_W]),
          .csr_way_out      (csr_way_out[b*2+:2]),
          .csr_entry_out    (csr_entry_out[b*(ENTRY_W+1)+:ENTRY_W+1]),
          .evt_learn_pending(learn_pend[b]),
          .evt_learn_ack    (learn_ack[b]),
          .evt_drop_pending (drop_pend[b]),
          .evt_drop_ack     (drop_ack[b]),
          .evt_age_pending  (age_pend[b]),
          .evt_age_ack      (age_ack[b])
      );
    end
  endgenerate

  // event merge, a queue drop cannot wait so it goes first
  assign learn_ack = {learn_pend[1] && !learn_pend[0], learn_pend[0]};
  assign drop_ack  = {drop_pend[1] && !drop_pend[0] && !queue_drop, drop_pend[0] && !queue_drop};
  assign age_ack   = {age_pend[1] && !age_pend[0], age_pend[0]};

  always @(posedge clk) begin
    if (rst_local) begin
      evt_learn <= 1'b0;
      evt_learn_drop <= 1'b0;
      evt_age <= 1'b0;
    end else begin
      evt_learn <= |learn_pend;
      evt_learn_drop <= queue_drop || (|drop_pend);
      evt_age <= |age_pend;
    end
  end

endmodule
