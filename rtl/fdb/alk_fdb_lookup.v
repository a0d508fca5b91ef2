`include "alk_defs.vh"

module alk_fdb_lookup #(
    parameter NUM_PORTS = 16,
    parameter SET_W     = 10
) (
    input  wire                               clk,
    input  wire                               rst,
    input  wire                               init_done,
    input  wire [              NUM_PORTS-1:0] s_hdr_valid,
    output wire [              NUM_PORTS-1:0] s_hdr_ready,
    input  wire [   NUM_PORTS*`ALK_HDR_W-1:0] s_hdr_data,
    output reg                                m_res_valid,
    output reg  [             `ALK_RES_W-1:0] m_res_data,
    input  wire [         `ALK_MAX_PORTS-1:0] cfg_mgmt_mask,
    output wire                               last_issue,
    output wire [                        1:0] lk_en,
    output wire [                2*SET_W-1:0] lk_set,
    input  wire [2*(4*`ALK_MACE_VALID+4)-1:0] rd_word,
    output wire [                       11:0] vlan_vid,
    input  wire [         `ALK_VLANE_VALID:0] vlan_rdata,
    output wire                               hit_da_valid,
    output wire                               hit_da_bank,
    output wire [                  SET_W-1:0] hit_da_set,
    output wire [                        1:0] hit_da_way,
    output wire                               hit_sa_valid,
    output wire                               hit_sa_bank,
    output wire [                  SET_W-1:0] hit_sa_set,
    output wire [                        1:0] hit_sa_way,
    output wire [                       15:0] flight_valid,
    output wire [                8*SET_W-1:0] flight_set,
    output wire [                   8*60-1:0] flight_key
);

  localparam HDR_W = `ALK_HDR_W;
  localparam PORT_W = `ALK_PORT_W;
  localparam MASK_W = `ALK_MAX_PORTS;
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
  integer                 p;
  integer                 w;

  // intake
  reg                     s1_valid_reg;
  reg     [  FRAME_W-1:0] s1_frame_reg;
  reg                     s2_valid_reg;
  reg     [  FRAME_W-1:0] s2_frame_reg;
  reg                     s2_phase_reg;
  reg                     s2_da_bank_reg;
  reg     [    SET_W-1:0] s2_da_set_reg;
  reg                     s2_sa_bank_reg;
  reg     [    SET_W-1:0] s2_sa_set_reg;
  reg                     s2_two_cycle_reg;
  wire                    stall;
  wire                    take;
  wire    [NUM_PORTS-1:0] grant;
  wire    [   PORT_W-1:0] grant_idx;
  wire                    grant_any;
  reg     [    HDR_W-1:0] hdr_pick;
  wire    [  FRAME_W-1:0] hdr_frame;

  assign stall = s2_valid_reg && s2_two_cycle_reg && !s2_phase_reg;
  assign last_issue = s2_valid_reg && !stall;
  assign take = init_done && !rst && !stall;

  alk_rr_arb #(
      .N    (NUM_PORTS),
      .IDX_W(PORT_W)
  ) u_intake_arb (
      .clk      (clk),
      .rst      (rst),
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
    if (rst) begin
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
  reg [WORD_W-1:0] hold_word_reg;

  generate
    for (b = 0; b < 2; b = b + 1) begin : g_lookup
      assign lk_en[b] = s2_valid_reg && (s2_phase_reg ? (s2_sa_bank_reg == b) :
          ((s2_da_bank_reg == b) || (!s2_two_cycle_reg && s2_sa_bank_reg == b)));
      assign lk_set[b*SET_W+:SET_W] = (!s2_phase_reg && s2_da_bank_reg == b) ? s2_da_set_reg :
          s2_sa_set_reg;
    end
  endgenerate

  // read return
  reg               s3_valid_reg;
  reg [FRAME_W-1:0] s3_frame_reg;
  reg               s3_two_cycle_reg;
  reg               s3_da_bank_reg;
  reg [  SET_W-1:0] s3_da_set_reg;
  reg               s3_sa_bank_reg;
  reg [  SET_W-1:0] s3_sa_set_reg;

  always @(posedge clk) begin
    if (rst) begin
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
    if (rst) begin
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
    if (rst) begin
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
    if (rst) begin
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
    if (rst) begin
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

  // lookups in flight, DA and SA of stages 2 to 5, whose hits an aging visit must keep
  wire [3:0] flight_stage_valid;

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

  // hits for the activity bits
  assign hit_da_valid = s6_valid_reg && s6_da_hit_reg && !res_short;
  assign hit_da_bank = s6_da_bank_reg;
  assign hit_da_set = s6_da_set_reg;
  assign hit_da_way = s6_da_way_reg;
  assign hit_sa_valid = s6_valid_reg && s6_sa_hit_reg && !res_short;
  assign hit_sa_bank = s6_sa_bank_reg;
  assign hit_sa_set = s6_sa_set_reg;
  assign hit_sa_way = s6_sa_way_reg;

  assign vlan_vid = s2_frame_reg[FO_VID+:12];

endmodule
