`include "alk_defs.vh"

module alk_psfp #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire                                               s_res_valid,
    input  wire [                             `ALK_RES_W-1:0] s_res_data,
    input  wire [                              NUM_PORTS-1:0] s_tail_valid,
    output wire [                              NUM_PORTS-1:0] s_tail_ready,
    input  wire [                  NUM_PORTS*`ALK_TAIL_W-1:0] s_tail_data,
    output wire [                              NUM_PORTS-1:0] m_verdict_valid,
    output wire [                   NUM_PORTS*`ALK_VER_W-1:0] m_verdict_data,
    output wire                                               m_learn_valid,
    input  wire                                               m_learn_ready,
    output wire [                           `ALK_LEARN_W-1:0] m_learn_data,
    input  wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    input  wire                                               tbl_cmd_valid,
    input  wire [                          `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [                          `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                                               tbl_done,
    output wire [                          `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [                       `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [                        `ALK_TBL_DATA_W-1:0] tbl_rdata,
    output wire                                               init_done
);

  localparam N = NUM_PORTS;
  localparam PW = `ALK_PORT_W;
  localparam LW = `ALK_LEN_W;
  localparam RW = `ALK_REASON_W;
  localparam CW = `ALK_CLASS_W;

  localparam SID_ENTRY_W = 71;
  localparam SID_WAYS = 4;
  localparam SID_SETS = 512;
  localparam SID_SET_W = 9;
  localparam SID_SET_BITS = SID_WAYS * SID_ENTRY_W;
  localparam FILTERS = 1024;
  localparam FILTER_W = 36;
  localparam HANDLE_W = 10;
  localparam SWEEP_W = HANDLE_W + 1;

  // header result queue entry
  localparam QUEUE_DROP = 0;
  localparam QUEUE_REASON = 1;
  localparam QUEUE_MASK = QUEUE_REASON + RW;
  localparam QUEUE_LEARN = QUEUE_MASK + 16;
  localparam QUEUE_SA = QUEUE_LEARN + 1;
  localparam QUEUE_VID = QUEUE_SA + 48;
  localparam QUEUE_PCP = QUEUE_VID + 12;
  localparam QUEUE_DEI = QUEUE_PCP + 3;
  localparam QUEUE_APPLY = QUEUE_DEI + 1;
  localparam QUEUE_HANDLE = QUEUE_APPLY + 1;
  localparam QUEUE_SDU = QUEUE_HANDLE + HANDLE_W;
  localparam QUEUE_BLOCK_EN = QUEUE_SDU + LW;
  localparam QUEUE_W = QUEUE_BLOCK_EN + 1;
  localparam QUEUE_ADDR_W = 3;

  // init sweep
  reg [SWEEP_W-1:0] sweep_reg;
  reg               init_done_reg;

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg     <= {SWEEP_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == FILTERS - 1) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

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
    end
  end

  // express and time stamp wait for stream gates
  wire unused_res = &{1'b0, s_res_data[`ALK_RES_EXPRESS], s_res_data[`ALK_RES_TS]};

  alk_psfp_hash u_hash (
      .da (h1_da_reg),
      .vid(h1_vid_reg),
      .set(h1_set)
  );

  // stream identification memory
  wire                    tbl_sid_en;
  wire                    tbl_sid_we;
  wire [   SID_SET_W-1:0] tbl_sid_addr;
  wire [SID_SET_BITS-1:0] tbl_sid_wdata;
  wire                    sid_en;
  wire                    sid_we;
  wire [   SID_SET_W-1:0] sid_addr;
  wire [SID_SET_BITS-1:0] sid_wdata;
  wire [SID_SET_BITS-1:0] sid_rdata;
  wire                    sid_free = init_done_reg && !h1_valid_reg;

  assign sid_en = !init_done_reg || h1_valid_reg || tbl_sid_en;
  assign sid_we = !init_done_reg || (!h1_valid_reg && tbl_sid_we);
  assign sid_addr  = !init_done_reg ? sweep_reg[SID_SET_W-1:0] : (h1_valid_reg ? h1_set : tbl_sid_addr);
  assign sid_wdata = !init_done_reg ? {SID_SET_BITS{1'b0}} : tbl_sid_wdata;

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

  always @(posedge clk) begin
    if (rst) begin
      h3_valid_reg <= 1'b0;
    end else begin
      h3_valid_reg <= h2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (h2_valid_reg) begin
      h3_hit_reg                           <= h2_hit;
      h3_handle_reg                        <= h2_handle;
      h3_port_reg                          <= h2_port_reg;
      h3_entry_reg                         <= {QUEUE_W{1'b0}};
      h3_entry_reg[QUEUE_DROP]             <= h2_drop_reg;
      h3_entry_reg[QUEUE_REASON+:RW]       <= h2_reason_reg;
      h3_entry_reg[QUEUE_MASK+:16]         <= h2_mask_reg;
      h3_entry_reg[QUEUE_LEARN]            <= h2_learn_reg;
      h3_entry_reg[QUEUE_SA+:48]           <= h2_sa_reg;
      h3_entry_reg[QUEUE_VID+:12]          <= h2_vid_reg;
      h3_entry_reg[QUEUE_PCP+:3]           <= h2_pcp_reg;
      h3_entry_reg[QUEUE_DEI]              <= h2_dei_reg;
      h3_entry_reg[QUEUE_HANDLE+:HANDLE_W] <= h2_handle;
    end
  end

  // filter memory
  wire                tbl_filter_en;
  wire                tbl_filter_we;
  wire [HANDLE_W-1:0] tbl_filter_addr;
  wire [FILTER_W-1:0] tbl_filter_wdata;
  wire                filter_en;
  wire                filter_we;
  wire [HANDLE_W-1:0] filter_addr;
  wire [FILTER_W-1:0] filter_wdata;
  wire [FILTER_W-1:0] filter_rdata;
  wire                filter_free = init_done_reg && !h3_valid_reg;

  assign filter_en = !init_done_reg || h3_valid_reg || tbl_filter_en;
  assign filter_we = !init_done_reg || (!h3_valid_reg && tbl_filter_we);
  assign filter_addr  = !init_done_reg ? sweep_reg[HANDLE_W-1:0] : (h3_valid_reg ? h3_handle_reg : tbl_filter_addr);
  assign filter_wdata = !init_done_reg ? {FILTER_W{1'b0}} : tbl_filter_wdata;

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

  // stage 4, filter fields join the queue of the ingress port
  reg                h4_valid_reg;
  reg                h4_hit_reg;
  reg  [     PW-1:0] h4_port_reg;
  reg  [QUEUE_W-1:0] h4_entry_reg;
  reg  [QUEUE_W-1:0] queue_wr_data;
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
    end
  end

  // Gate and meter fields are read but not acted on, so a filter that enables them polices
  // only by priority match, maximum SDU and blocking.
  assign filter_apply = h4_hit_reg && filter_rdata[`ALK_SFE_VALID] &&
      (!filter_rdata[`ALK_SFE_PRIO_EN] || (filter_rdata[`ALK_SFE_PRIO] == h4_entry_reg[QUEUE_PCP+:3]));

  wire unused_filter = &{
    1'b0,
    filter_rdata[`ALK_SFE_GATE_EN],
    filter_rdata[`ALK_SFE_GATE],
    filter_rdata[`ALK_SFE_METER_EN],
    filter_rdata[`ALK_SFE_METER],
    filter_rdata[`ALK_SFE_BLOCKED]
  };

  always @(*) begin
    queue_wr_data                 = h4_entry_reg;
    queue_wr_data[QUEUE_APPLY]    = filter_apply;
    queue_wr_data[QUEUE_SDU+:LW]  = filter_rdata[`ALK_SFE_SDU];
    queue_wr_data[QUEUE_BLOCK_EN] = filter_rdata[`ALK_SFE_BLOCK_EN];
  end

  // per-port queues
  wire [                 N-1:0] queue_wr_valid;
  wire [                 N-1:0] queue_wr_ready;
  wire [                 N-1:0] queue_rd_valid;
  wire [                 N-1:0] queue_rd_ready;
  wire [         N*QUEUE_W-1:0] queue_rd_data;
  wire [N*(QUEUE_ADDR_W+1)-1:0] queue_count;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_queue
      assign queue_wr_valid[p] = h4_valid_reg && (h4_port_reg == p);

      alk_fifo #(
          .WIDTH (QUEUE_W),
          .ADDR_W(QUEUE_ADDR_W)
      ) u_queue (
          .clk     (clk),
          .rst     (rst),
          .wr_valid(queue_wr_valid[p]),
          .wr_ready(queue_wr_ready[p]),
          .wr_data (queue_wr_data),
          .rd_valid(queue_rd_valid[p]),
          .rd_ready(queue_rd_ready[p]),
          .rd_data (queue_rd_data[p*QUEUE_W+:QUEUE_W]),
          .count   (queue_count[p*(QUEUE_ADDR_W+1)+:QUEUE_ADDR_W+1])
      );
    end
  endgenerate

  // queue status is watched by the bound checker only
  wire                      unused_queue = &{1'b0, queue_wr_ready, queue_count};

  // join of tail and header result, round robin over ready ports
  wire    [          N-1:0] join_req = s_tail_valid & queue_rd_valid;
  wire    [          N-1:0] join_grant;
  wire    [         PW-1:0] join_idx;
  wire                      join_grant_any;
  reg     [`ALK_TAIL_W-1:0] join_tail;
  reg     [    QUEUE_W-1:0] join_queue;
  integer                   i;

  alk_rr_arb #(
      .N    (N),
      .IDX_W(PW)
  ) u_join_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (join_req),
      .advance  (join_grant_any),
      .grant    (join_grant),
      .grant_idx(join_idx),
      .grant_any(join_grant_any)
  );

  assign s_tail_ready   = join_grant;
  assign queue_rd_ready = join_grant;

  always @(*) begin
    join_tail  = {`ALK_TAIL_W{1'b0}};
    join_queue = {QUEUE_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      join_tail = join_tail | (s_tail_data[i*`ALK_TAIL_W+:`ALK_TAIL_W] & {`ALK_TAIL_W{join_grant[i]}});
      join_queue = join_queue | (queue_rd_data[i*QUEUE_W+:QUEUE_W] & {QUEUE_W{join_grant[i]}});
    end
  end

  // verdict stage
  reg                   decide_valid_reg;
  reg [         PW-1:0] decide_port_reg;
  reg [`ALK_TAIL_W-1:0] decide_tail_reg;
  reg [    QUEUE_W-1:0] decide_queue_reg;

  always @(posedge clk) begin
    if (rst) begin
      decide_valid_reg <= 1'b0;
    end else begin
      decide_valid_reg <= join_grant_any;
    end
  end

  always @(posedge clk) begin
    if (join_grant_any) begin
      decide_port_reg  <= join_idx;
      decide_tail_reg  <= join_tail;
      decide_queue_reg <= join_queue;
    end
  end

  wire [LW-1:0] decide_len = decide_tail_reg[`ALK_TAIL_LEN];
  wire decide_err = decide_tail_reg[`ALK_TAIL_ERR];
  wire decide_runt = decide_tail_reg[`ALK_TAIL_RUNT];
  wire decide_long = decide_tail_reg[`ALK_TAIL_LONG];
  wire decide_apply = decide_queue_reg[QUEUE_APPLY];
  wire [HANDLE_W-1:0] decide_handle = decide_queue_reg[QUEUE_HANDLE+:HANDLE_W];
  wire [LW-1:0] decide_sdu = decide_queue_reg[QUEUE_SDU+:LW];
  wire [2:0] decide_pcp = decide_queue_reg[QUEUE_PCP+:3];
  reg [FILTERS-1:0] blocked_reg;
  wire decide_blocked = decide_apply && blocked_reg[decide_handle];
  wire decide_sdu_over = decide_apply && (decide_sdu != {LW{1'b0}}) && (decide_len > decide_sdu);
  wire decide_rx_bad = decide_err || decide_runt || decide_long;
  reg [RW-1:0] decide_reason;
  wire decide_drop = decide_reason != `ALK_DROP_NONE;
  wire decide_set_block = decide_valid_reg && decide_sdu_over && decide_queue_reg[QUEUE_BLOCK_EN] && !decide_rx_bad;
  reg [CW-1:0] decide_class;

  // class map of the ingress port
  reg [`ALK_NUM_CLASSES*CW-1:0] decide_map;

  always @(*) begin
    decide_map = {(`ALK_NUM_CLASSES * CW) {1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      if (decide_port_reg == i[PW-1:0]) begin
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
    end else if (decide_queue_reg[QUEUE_DROP]) begin
      decide_reason = decide_queue_reg[QUEUE_REASON+:RW];
    end else if (decide_blocked) begin
      decide_reason = `ALK_DROP_BLOCKED;
    end else if (decide_sdu_over) begin
      decide_reason = `ALK_DROP_SDU;
    end else begin
      decide_reason = `ALK_DROP_NONE;
    end
  end

  // blocked flags
  wire [HANDLE_W-1:0] tbl_blocked_index;
  wire                tbl_blocked_we;
  wire                tbl_blocked_wvalue;

  // A frame that blocks its stream in the same cycle as a table write to that flag wins,
  // because it is the later event of the two.
  always @(posedge clk) begin
    if (rst) begin
      blocked_reg <= {FILTERS{1'b0}};
    end else begin
      if (tbl_blocked_we) begin
        blocked_reg[tbl_blocked_index] <= tbl_blocked_wvalue;
      end
      if (decide_set_block) begin
        blocked_reg[decide_handle] <= 1'b1;
      end
    end
  end

  // verdict
  reg [         N-1:0] verdict_valid_reg;
  reg [`ALK_VER_W-1:0] verdict_data_reg;

  always @(posedge clk) begin
    if (rst) begin
      verdict_valid_reg <= {N{1'b0}};
    end else begin
      for (i = 0; i < N; i = i + 1) begin
        verdict_valid_reg[i] <= decide_valid_reg && (decide_port_reg == i[PW-1:0]);
      end
    end
  end

  always @(posedge clk) begin
    if (decide_valid_reg) begin
      verdict_data_reg                  <= {`ALK_VER_W{1'b0}};
      verdict_data_reg[`ALK_VER_DROP]   <= decide_drop;
      verdict_data_reg[`ALK_VER_REASON] <= decide_reason;
      verdict_data_reg[`ALK_VER_MASK]   <= decide_queue_reg[QUEUE_MASK+:16];
      verdict_data_reg[`ALK_VER_CLASS]  <= decide_class;
      verdict_data_reg[`ALK_VER_DE]     <= decide_queue_reg[QUEUE_DEI];
      verdict_data_reg[`ALK_VER_PTP]    <= decide_tail_reg[`ALK_TAIL_PTP];
      verdict_data_reg[`ALK_VER_LEN]    <= decide_len;
    end
  end

  assign m_verdict_valid = verdict_valid_reg;
  assign m_verdict_data  = {N{verdict_data_reg}};

  wire unused_tail = &{1'b0, decide_tail_reg[`ALK_TAIL_MSGTYPE], decide_tail_reg[`ALK_TAIL_SEQID]};

  // learn request
  // A learn that arrives while one is held is dropped, so learning never stalls the verdicts.
  reg learn_valid_reg;
  reg [`ALK_LEARN_W-1:0] learn_data_reg;
  wire learn_want = decide_valid_reg && !decide_drop && decide_queue_reg[QUEUE_LEARN];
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
      learn_data_reg[`ALK_LEARN_MAC]  <= decide_queue_reg[QUEUE_SA+:48];
      learn_data_reg[`ALK_LEARN_VID]  <= decide_queue_reg[QUEUE_VID+:12];
      learn_data_reg[`ALK_LEARN_PORT] <= decide_port_reg;
    end
  end

  assign m_learn_valid = learn_valid_reg;
  assign m_learn_data  = learn_data_reg;

  // table access
  alk_psfp_tbl #(
      .SID_ENTRY_W(SID_ENTRY_W),
      .SID_WAYS   (SID_WAYS),
      .SID_SET_W  (SID_SET_W),
      .FILTER_W   (FILTER_W),
      .HANDLE_W   (HANDLE_W)
  ) u_tbl (
      .clk           (clk),
      .rst           (rst),
      .tbl_cmd_valid (tbl_cmd_valid),
      .tbl_cmd_table (tbl_cmd_table),
      .tbl_cmd_op    (tbl_cmd_op),
      .tbl_cmd_index (tbl_cmd_index),
      .tbl_cmd_data  (tbl_cmd_data),
      .tbl_done      (tbl_done),
      .tbl_status    (tbl_status),
      .tbl_index     (tbl_index),
      .tbl_rdata     (tbl_rdata),
      .sid_free      (sid_free),
      .sid_en        (tbl_sid_en),
      .sid_we        (tbl_sid_we),
      .sid_addr      (tbl_sid_addr),
      .sid_wdata     (tbl_sid_wdata),
      .sid_rdata     (sid_rdata),
      .filter_free   (filter_free),
      .filter_en     (tbl_filter_en),
      .filter_we     (tbl_filter_we),
      .filter_addr   (tbl_filter_addr),
      .filter_wdata  (tbl_filter_wdata),
      .filter_rdata  (filter_rdata),
      .blocked_index (tbl_blocked_index),
      .blocked_value (blocked_reg[tbl_blocked_index]),
      .blocked_we    (tbl_blocked_we),
      .blocked_wvalue(tbl_blocked_wvalue)
  );

endmodule
