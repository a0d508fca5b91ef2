`include "alk_defs.vh"

module alk_fdb #(
    parameter NUM_PORTS = 16
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire [           NUM_PORTS-1:0] s_hdr_valid,
    output wire [           NUM_PORTS-1:0] s_hdr_ready,
    input  wire [NUM_PORTS*`ALK_HDR_W-1:0] s_hdr_data,
    output wire                            m_res_valid,
    output wire [          `ALK_RES_W-1:0] m_res_data,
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

  localparam MASK_W = `ALK_MAX_PORTS;
  localparam SETS = 1024;
  localparam SET_W = 10;
  localparam ENTRY_W = `ALK_MACE_VALID + 1;
  localparam WORD_W = 4 * ENTRY_W;
  localparam VLAN_W = `ALK_VLANE_VALID + 1;
  localparam [MASK_W-1:0] PORT_MASK = (NUM_PORTS >= MASK_W) ? {MASK_W{1'b1}} :
      ((16'd1 << NUM_PORTS) - 16'd1);

  genvar b;

  // init sweep
  reg               init_active_reg;
  reg  [      11:0] init_count_reg;
  wire              bank_init_valid;
  wire [VLAN_W-1:0] vlan_default;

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

  // lookup pipeline
  wire                last_issue;
  wire [         1:0] lk_en;
  wire [ 2*SET_W-1:0] lk_set;
  wire [2*WORD_W-1:0] rd_word;
  wire [        11:0] vlan_vid;
  wire [  VLAN_W-1:0] vlan_rdata;
  wire                hit_da_valid;
  wire                hit_da_bank;
  wire [   SET_W-1:0] hit_da_set;
  wire [         1:0] hit_da_way;
  wire                hit_sa_valid;
  wire                hit_sa_bank;
  wire [   SET_W-1:0] hit_sa_set;
  wire [         1:0] hit_sa_way;
  wire [        15:0] flight_valid;
  wire [ 8*SET_W-1:0] flight_set;
  wire [    8*60-1:0] flight_key;

  alk_fdb_lookup #(
      .NUM_PORTS(NUM_PORTS),
      .SET_W    (SET_W)
  ) u_lookup (
      .clk          (clk),
      .rst          (rst_local),
      .init_done    (init_done),
      .s_hdr_valid  (s_hdr_valid),
      .s_hdr_ready  (s_hdr_ready),
      .s_hdr_data   (s_hdr_data),
      .m_res_valid  (m_res_valid),
      .m_res_data   (m_res_data),
      .cfg_mgmt_mask(cfg_mgmt_mask),
      .last_issue   (last_issue),
      .lk_en        (lk_en),
      .lk_set       (lk_set),
      .rd_word      (rd_word),
      .vlan_vid     (vlan_vid),
      .vlan_rdata   (vlan_rdata),
      .hit_da_valid (hit_da_valid),
      .hit_da_bank  (hit_da_bank),
      .hit_da_set   (hit_da_set),
      .hit_da_way   (hit_da_way),
      .hit_sa_valid (hit_sa_valid),
      .hit_sa_bank  (hit_sa_bank),
      .hit_sa_set   (hit_sa_set),
      .hit_sa_way   (hit_sa_way),
      .flight_valid (flight_valid),
      .flight_set   (flight_set),
      .flight_key   (flight_key)
  );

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
  assign vlan_addr = init_active_reg ? init_count_reg : (last_issue ? vlan_vid : vlan_csr_addr);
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
          .hit_a_valid      (hit_da_valid && hit_da_bank == b),
          .hit_a_set        (hit_da_set),
          .hit_a_way        (hit_da_way),
          .hit_b_valid      (hit_sa_valid && hit_sa_bank == b),
          .hit_b_set        (hit_sa_set),
          .hit_b_way        (hit_sa_way),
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
