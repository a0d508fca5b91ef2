`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_head #(
    parameter NUM_PORTS = 16,
    parameter SID_ENTRY_W = 71,
    parameter SID_WAYS = 4,
    parameter SID_SET_W = 9,
    parameter FILTER_W = 36,
    parameter SWEEP_W = 10
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            sweep_active,
    input  wire [             SWEEP_W-1:0] sweep_index,
    input  wire                            s_res_valid,
    input  wire [          `ALK_RES_W-1:0] s_res_data,
    input  wire                            tbl_sid_en,
    input  wire                            tbl_sid_we,
    input  wire [           SID_SET_W-1:0] tbl_sid_addr,
    input  wire [SID_WAYS*SID_ENTRY_W-1:0] tbl_sid_wdata,
    output wire                            sid_free,
    output wire [SID_WAYS*SID_ENTRY_W-1:0] sid_rdata,
    input  wire                            tbl_filter_en,
    input  wire                            tbl_filter_we,
    input  wire [   `ALK_PSQ_HANDLE_W-1:0] tbl_filter_addr,
    input  wire [            FILTER_W-1:0] tbl_filter_wdata,
    output wire                            filter_free,
    output wire [            FILTER_W-1:0] filter_rdata,
    output wire                            look_valid,
    output wire [      `ALK_SG_GATE_W-1:0] look_gate,
    output wire [    4*`ALK_SG_GATE_W-1:0] look_gate_copies,
    output wire [                    63:0] look_time,
    output wire [        `ALK_EPOCH_W-1:0] look_epoch,
    input  wire [          `ALK_SGS_W-1:0] look_state,
    output wire [           NUM_PORTS-1:0] m_queue_valid,
    output wire [          `ALK_PSQ_W-1:0] m_queue_data
);

  localparam PW = `ALK_PORT_W;
  localparam LW = `ALK_LEN_W;
  localparam RW = `ALK_REASON_W;
  localparam EW = `ALK_EPOCH_W;
  localparam SID_SETS = 1 << SID_SET_W;
  localparam SID_SET_BITS = SID_WAYS * SID_ENTRY_W;
  localparam HANDLE_W = `ALK_PSQ_HANDLE_W;
  localparam FILTERS = 1 << HANDLE_W;
  localparam GW = `ALK_SG_GATE_W;
  localparam MW = `ALK_MTR_W;
  localparam SGS_W = `ALK_SGS_W;
  localparam QUEUE_W = `ALK_PSQ_W;

  // stage 1, stream identification read
  reg                  h1_valid_reg;
  reg  [       PW-1:0] h1_port_reg;
  reg                  h1_drop_reg;
  reg  [       RW-1:0] h1_reason_reg;
  reg  [         15:0] h1_mask_reg;
  reg                  h1_learn_reg;
  reg  [         47:0] h1_da_reg;
  reg  [         47:0] h1_sa_reg;
  reg  [         11:0] h1_vid_reg;
  reg  [          2:0] h1_pcp_reg;
  reg                  h1_dei_reg;
  reg  [         63:0] h1_time_reg;
  reg  [       EW-1:0] h1_epoch_reg;
  wire [SID_SET_W-1:0] h1_set;

  always @(posedge clk) begin
    if (rst) begin
      h1_valid_reg <= 1'b0;
    end else begin
      h1_valid_reg <= s_res_valid;
    end
  end

  always @(posedge clk) begin
    if (s_res_valid) begin
      h1_port_reg   <= s_res_data[`ALK_RES_PORT];
      h1_drop_reg   <= s_res_data[`ALK_RES_DROP];
      h1_reason_reg <= s_res_data[`ALK_RES_REASON];
      h1_mask_reg   <= s_res_data[`ALK_RES_MASK];
      h1_learn_reg  <= s_res_data[`ALK_RES_LEARN];
      h1_da_reg     <= s_res_data[`ALK_RES_DA];
      h1_sa_reg     <= s_res_data[`ALK_RES_SA];
      h1_vid_reg    <= s_res_data[`ALK_RES_VID];
      h1_pcp_reg    <= s_res_data[`ALK_RES_PCP];
      h1_dei_reg    <= s_res_data[`ALK_RES_DEI];
      h1_time_reg   <= s_res_data[`ALK_RES_TSNS];
      h1_epoch_reg  <= s_res_data[`ALK_RES_EPOCH];
    end
  end

  // gates use the flat schedule time of the stamp
  wire unused_res = &{1'b0, s_res_data[`ALK_RES_EXPRESS], s_res_data[`ALK_RES_TS]};

  alk_psfp_hash u_hash (
      .da (h1_da_reg),
      .vid(h1_vid_reg),
      .set(h1_set)
  );

  // stream identification memory
  wire                    sid_en;
  wire                    sid_we;
  wire [   SID_SET_W-1:0] sid_addr;
  wire [SID_SET_BITS-1:0] sid_wdata;

  assign sid_free = !sweep_active && !h1_valid_reg;
  assign sid_en = sweep_active || h1_valid_reg || tbl_sid_en;
  assign sid_we = sweep_active || (!h1_valid_reg && tbl_sid_we);
  assign sid_addr  = sweep_active ? sweep_index[SID_SET_W-1:0] : (h1_valid_reg ? h1_set : tbl_sid_addr);
  assign sid_wdata = sweep_active ? {SID_SET_BITS{1'b0}} : tbl_sid_wdata;

  alk_ram_sp #(
      .DEPTH (SID_SETS),
      .WIDTH (SID_SET_BITS),
      .ADDR_W(SID_SET_W)
  ) u_sid_ram (
      .clk  (clk),
      .en   (sid_en),
      .we   (sid_we),
      .addr (sid_addr),
      .wdata(sid_wdata),
      .rdata(sid_rdata)
  );

  // stage 2, key compare
  reg                       h2_valid_reg;
  reg     [         PW-1:0] h2_port_reg;
  reg                       h2_drop_reg;
  reg     [         RW-1:0] h2_reason_reg;
  reg     [           15:0] h2_mask_reg;
  reg                       h2_learn_reg;
  reg     [           47:0] h2_da_reg;
  reg     [           47:0] h2_sa_reg;
  reg     [           11:0] h2_vid_reg;
  reg     [            2:0] h2_pcp_reg;
  reg                       h2_dei_reg;
  reg     [           63:0] h2_time_reg;
  reg     [         EW-1:0] h2_epoch_reg;
  reg                       h2_hit;
  reg     [   HANDLE_W-1:0] h2_handle;
  reg     [SID_ENTRY_W-1:0] h2_entry;
  integer                   w;

  always @(posedge clk) begin
    if (rst) begin
      h2_valid_reg <= 1'b0;
    end else begin
      h2_valid_reg <= h1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (h1_valid_reg) begin
      h2_port_reg   <= h1_port_reg;
      h2_drop_reg   <= h1_drop_reg;
      h2_reason_reg <= h1_reason_reg;
      h2_mask_reg   <= h1_mask_reg;
      h2_learn_reg  <= h1_learn_reg;
      h2_da_reg     <= h1_da_reg;
      h2_sa_reg     <= h1_sa_reg;
      h2_vid_reg    <= h1_vid_reg;
      h2_pcp_reg    <= h1_pcp_reg;
      h2_dei_reg    <= h1_dei_reg;
      h2_time_reg   <= h1_time_reg;
      h2_epoch_reg  <= h1_epoch_reg;
    end
  end

  // the lowest matching way wins
  always @(*) begin
    h2_hit    = 1'b0;
    h2_handle = {HANDLE_W{1'b0}};
    for (w = SID_WAYS - 1; w >= 0; w = w - 1) begin
      h2_entry = sid_rdata[w*SID_ENTRY_W+:SID_ENTRY_W];
      if (h2_entry[`ALK_SIDE_VALID] && (h2_entry[`ALK_SIDE_DA] == h2_da_reg) &&
          (h2_entry[`ALK_SIDE_VID] == h2_vid_reg)) begin
        h2_hit    = 1'b1;
        h2_handle = h2_entry[`ALK_SIDE_HANDLE];
      end
    end
  end

  // stage 3, filter read
  reg                h3_valid_reg;
  reg                h3_hit_reg;
  reg [HANDLE_W-1:0] h3_handle_reg;
  reg [      PW-1:0] h3_port_reg;
  reg [ QUEUE_W-1:0] h3_entry_reg;
  reg [        63:0] h3_time_reg;
  reg [      EW-1:0] h3_epoch_reg;

  always @(posedge clk) begin
    if (rst) begin
      h3_valid_reg <= 1'b0;
    end else begin
      h3_valid_reg <= h2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (h2_valid_reg) begin
      h3_hit_reg                              <= h2_hit;
      h3_handle_reg                           <= h2_handle;
      h3_port_reg                             <= h2_port_reg;
      h3_time_reg                             <= h2_time_reg;
      h3_epoch_reg                            <= h2_epoch_reg;
      h3_entry_reg                            <= {QUEUE_W{1'b0}};
      h3_entry_reg[`ALK_PSQ_DROP]             <= h2_drop_reg;
      h3_entry_reg[`ALK_PSQ_REASON+:RW]       <= h2_reason_reg;
      h3_entry_reg[`ALK_PSQ_MASK+:16]         <= h2_mask_reg;
      h3_entry_reg[`ALK_PSQ_LEARN]            <= h2_learn_reg;
      h3_entry_reg[`ALK_PSQ_SA+:48]           <= h2_sa_reg;
      h3_entry_reg[`ALK_PSQ_VID+:12]          <= h2_vid_reg;
      h3_entry_reg[`ALK_PSQ_PCP+:3]           <= h2_pcp_reg;
      h3_entry_reg[`ALK_PSQ_DEI]              <= h2_dei_reg;
      h3_entry_reg[`ALK_PSQ_HANDLE+:HANDLE_W] <= h2_handle;
    end
  end

  // filter memory
  wire                filter_en;
  wire                filter_we;
  wire [HANDLE_W-1:0] filter_addr;
  wire [FILTER_W-1:0] filter_wdata;

  assign filter_free = !sweep_active && !h3_valid_reg;
  assign filter_en = sweep_active || h3_valid_reg || tbl_filter_en;
  assign filter_we = sweep_active || (!h3_valid_reg && tbl_filter_we);
  assign filter_addr  = sweep_active ? sweep_index[HANDLE_W-1:0] : (h3_valid_reg ? h3_handle_reg : tbl_filter_addr);
  assign filter_wdata = sweep_active ? {FILTER_W{1'b0}} : tbl_filter_wdata;

  alk_ram_sp #(
      .DEPTH (FILTERS),
      .WIDTH (FILTER_W),
      .ADDR_W(HANDLE_W)
  ) u_filter_ram (
      .clk  (clk),
      .en   (filter_en),
      .we   (filter_we),
      .addr (filter_addr),
      .wdata(filter_wdata),
      .rdata(filter_rdata)
  );

  // stage 4, filter fields join the entry
  reg                h4_valid_reg;
  reg                h4_hit_reg;
  reg  [     PW-1:0] h4_port_reg;
  reg  [QUEUE_W-1:0] h4_entry_reg;
  reg  [       63:0] h4_time_reg;
  reg  [     EW-1:0] h4_epoch_reg;
  reg  [QUEUE_W-1:0] h4_queue_data;
  wire               filter_apply;

  always @(posedge clk) begin
    if (rst) begin
      h4_valid_reg <= 1'b0;
    end else begin
      h4_valid_reg <= h3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (h3_valid_reg) begin
      h4_hit_reg   <= h3_hit_reg;
      h4_port_reg  <= h3_port_reg;
      h4_entry_reg <= h3_entry_reg;
      h4_time_reg  <= h3_time_reg;
      h4_epoch_reg <= h3_epoch_reg;
    end
  end

  assign filter_apply = h4_hit_reg && filter_rdata[`ALK_SFE_VALID] &&
      (!filter_rdata[`ALK_SFE_PRIO_EN] || (filter_rdata[`ALK_SFE_PRIO] == h4_entry_reg[`ALK_PSQ_PCP+:3]));

  wire unused_filter = filter_rdata[`ALK_SFE_BLOCKED];

  always @(*) begin
    h4_queue_data                     = h4_entry_reg;
    h4_queue_data[`ALK_PSQ_APPLY]     = filter_apply;
    h4_queue_data[`ALK_PSQ_SDU+:LW]   = filter_rdata[`ALK_SFE_SDU];
    h4_queue_data[`ALK_PSQ_BLOCK_EN]  = filter_rdata[`ALK_SFE_BLOCK_EN];
    h4_queue_data[`ALK_PSQ_GATE_EN]   = filter_apply && filter_rdata[`ALK_SFE_GATE_EN];
    h4_queue_data[`ALK_PSQ_GATE+:GW]  = filter_rdata[`ALK_SFE_GATE];
    h4_queue_data[`ALK_PSQ_METER_EN]  = filter_apply && filter_rdata[`ALK_SFE_METER_EN];
    h4_queue_data[`ALK_PSQ_METER+:MW] = filter_rdata[`ALK_SFE_METER];
  end

  // stages 5 to 8, gate state at the time stamp
  localparam LOOK_DEPTH = 4;

  reg     [LOOK_DEPTH-1:0] look_valid_reg;
  reg     [        PW-1:0] look_port_reg  [0:LOOK_DEPTH-1];
  reg     [   QUEUE_W-1:0] look_entry_reg [0:LOOK_DEPTH-1];
  reg     [          63:0] h5_time_reg;
  reg     [        EW-1:0] h5_epoch_reg;
  reg     [   QUEUE_W-1:0] queue_data;
  integer                  d;

  always @(posedge clk) begin
    if (rst) begin
      look_valid_reg <= {LOOK_DEPTH{1'b0}};
    end else begin
      look_valid_reg <= {look_valid_reg[LOOK_DEPTH-2:0], h4_valid_reg};
    end
  end

  always @(posedge clk) begin
    look_port_reg[0]  <= h4_port_reg;
    look_entry_reg[0] <= h4_queue_data;
    h5_time_reg       <= h4_time_reg;
    h5_epoch_reg      <= h4_epoch_reg;
    for (d = 1; d < LOOK_DEPTH; d = d + 1) begin
      look_port_reg[d]  <= look_port_reg[d-1];
      look_entry_reg[d] <= look_entry_reg[d-1];
    end
  end

  // The gate of stage 5 also drives the 256-way read of the slot heads, so that read gets copies
  // of its own, a quarter of the heads each. The keep attribute stops synthesis from joining them.
  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_gate_copy
      (* keep *) reg [GW-1:0] gate_copy_reg;

      always @(posedge clk) begin
        gate_copy_reg <= h4_queue_data[`ALK_PSQ_GATE+:GW];
      end

      assign look_gate_copies[c*GW+:GW] = gate_copy_reg;
    end
  endgenerate

  assign look_valid = look_valid_reg[0];
  assign look_gate  = look_entry_reg[0][`ALK_PSQ_GATE+:GW];
  assign look_time  = h5_time_reg;
  assign look_epoch = h5_epoch_reg;

  always @(*) begin
    queue_data                        = look_entry_reg[LOOK_DEPTH-1];
    queue_data[`ALK_PSQ_STATE+:SGS_W] = look_state;
  end

  // stage 8, into the queue of the ingress port
  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      assign m_queue_valid[p] = look_valid_reg[LOOK_DEPTH-1] && (look_port_reg[LOOK_DEPTH-1] == p);
    end
  endgenerate

  assign m_queue_data = queue_data;

endmodule
