`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_ram (
    input  wire                       clk,
    input  wire                       sweep_active,
    input  wire [ `ALK_SG_POOL_W-1:0] sweep_index,
    input  wire                       visit,
    input  wire [ `ALK_SG_GATE_W-1:0] visit_gate,
    input  wire                       commit_adm_read,
    input  wire                       commit_chg_write,
    input  wire [ `ALK_SG_GATE_W-1:0] commit_gate,
    input  wire [               63:0] commit_change,
    input  wire                       step_adm_grant,
    input  wire                       step_oper_grant,
    input  wire [ `ALK_SG_GATE_W-1:0] step_oper_gate,
    input  wire                       step_pool_grant,
    input  wire [ `ALK_SG_POOL_W-1:0] step_pool_addr,
    input  wire                       step_save_grant,
    input  wire [ `ALK_SG_GATE_W-1:0] step_save_gate,
    input  wire [ `ALK_SG_STEP_W-1:0] step_save_data,
    input  wire                       tbl_adm_grant,
    input  wire                       tbl_oper_grant,
    input  wire                       tbl_pool_grant,
    input  wire                       tbl_write,
    input  wire                       tbl_word1,
    input  wire [ `ALK_SG_GATE_W-1:0] tbl_gate,
    input  wire [ `ALK_SG_POOL_W-1:0] tbl_pool_index,
    input  wire [`ALK_TBL_DATA_W-1:0] tbl_data,
    input  wire                       sum_pool_grant,
    input  wire [ `ALK_SG_POOL_W-1:0] sum_pool_addr,
    input  wire                       engine_pool_read,
    input  wire [ `ALK_SG_POOL_W-1:0] engine_pool_addr,
    input  wire                       walk_write,
    input  wire [     `ALK_SGW_W-1:0] walk_wdata,
    input  wire [ `ALK_SG_GATE_W-1:0] out_gate,
    input  wire                       out_switch,
    input  wire [     `ALK_SGO_W-1:0] out_oper,
    output wire [              127:0] adm0_rdata,
    output wire [`ALK_SGP_CTRL_W-1:0] adm1_rdata,
    output wire [               63:0] chg_rdata,
    output wire [     `ALK_SGW_W-1:0] walk_rdata,
    output wire [     `ALK_SGO_W-1:0] oper_rdata,
    output wire [               68:0] pool_rdata,
    output wire [ `ALK_SG_STEP_W-1:0] step_rdata
);

  localparam GW = `ALK_SG_GATE_W;
  localparam GN = `ALK_SG_GATES;
  localparam PW = `ALK_SG_POOL_W;
  localparam CTRL_W = `ALK_SGP_CTRL_W;
  localparam ENTRY_W = 69;
  localparam WALK_W = `ALK_SGW_W;
  localparam OPER_W = `ALK_SGO_W;
  localparam STEP_W = `ALK_SG_STEP_W;
  localparam [ENTRY_W-1:0] CLEARED_ENTRY = {32'd0, 32'd`ALK_SG_MIN_NS, 5'd1};

  // ram port selection
  reg adm_en;
  reg adm0_we;
  reg adm1_we;
  reg [GW-1:0] adm_addr;
  reg chg_en;
  reg chg_we;
  reg [GW-1:0] chg_addr;
  reg walk_en;
  reg walk_we;
  reg [GW-1:0] walk_addr;
  reg oper_en;
  reg oper_we;
  reg [GW-1:0] oper_addr;
  reg pool_en;
  reg pool_we;
  reg [PW-1:0] pool_addr;

  always @(*) begin
    adm_en = sweep_active || visit || commit_adm_read || step_adm_grant || tbl_adm_grant;
    adm0_we = sweep_active || (tbl_adm_grant && tbl_write && !tbl_word1);
    adm1_we = sweep_active || (tbl_adm_grant && tbl_write && tbl_word1);
    adm_addr = visit_gate;
    chg_en = sweep_active || visit || commit_chg_write || step_adm_grant || (tbl_adm_grant && !tbl_write);
    chg_we = sweep_active || commit_chg_write;
    chg_addr = visit_gate;
    walk_en = sweep_active || visit || walk_write;
    walk_we = sweep_active || walk_write;
    walk_addr = walk_write ? out_gate : visit_gate;
    oper_en = sweep_active || out_switch || step_oper_grant || tbl_oper_grant;
    oper_we = sweep_active || out_switch;
    oper_addr = out_gate;
    pool_en   = sweep_active || engine_pool_read || step_pool_grant || tbl_pool_grant || sum_pool_grant;
    pool_we = sweep_active || (tbl_pool_grant && tbl_write);
    pool_addr = engine_pool_addr;
    if (sweep_active) begin
      adm_addr  = sweep_index[GW-1:0];
      chg_addr  = sweep_index[GW-1:0];
      walk_addr = sweep_index[GW-1:0];
      oper_addr = sweep_index[GW-1:0];
      pool_addr = sweep_index;
    end else begin
      if (commit_adm_read || commit_chg_write) begin
        adm_addr = commit_gate;
        chg_addr = commit_gate;
      end
      if (step_adm_grant) begin
        adm_addr = step_oper_gate;
        chg_addr = step_oper_gate;
      end
      if (tbl_adm_grant) begin
        adm_addr = tbl_gate;
        chg_addr = tbl_gate;
      end
      if (step_oper_grant) begin
        oper_addr = step_oper_gate;
      end
      if (tbl_oper_grant) begin
        oper_addr = tbl_gate;
      end
      if (step_pool_grant) begin
        pool_addr = step_pool_addr;
      end
      if (tbl_pool_grant) begin
        pool_addr = tbl_pool_index;
      end
      if (sum_pool_grant) begin
        pool_addr = sum_pool_addr;
      end
    end
  end

  wire [CTRL_W-1:0] adm1_wdata = sweep_active ? ({{(CTRL_W - 1) {1'b0}}, 1'b1} << `ALK_SGP_INIT_OPEN) :
      tbl_data[CTRL_W-1:0];
  wire [ENTRY_W-1:0] pool_wdata = sweep_active ? CLEARED_ENTRY :
      {tbl_data[`ALK_SGE_OCTET_MAX], tbl_data[`ALK_SGE_INTERVAL], tbl_data[4:0]};

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (128),
      .ADDR_W(GW)
  ) u_adm0 (
      .clk  (clk),
      .en   (adm_en),
      .we   (adm0_we),
      .addr (adm_addr),
      .wdata(sweep_active ? 128'd0 : tbl_data),
      .rdata(adm0_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (CTRL_W),
      .ADDR_W(GW)
  ) u_adm1 (
      .clk  (clk),
      .en   (adm_en),
      .we   (adm1_we),
      .addr (adm_addr),
      .wdata(adm1_wdata),
      .rdata(adm1_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (64),
      .ADDR_W(GW)
  ) u_chg (
      .clk  (clk),
      .en   (chg_en),
      .we   (chg_we),
      .addr (chg_addr),
      .wdata(sweep_active ? 64'd0 : commit_change),
      .rdata(chg_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (WALK_W),
      .ADDR_W(GW)
  ) u_walk_ram (
      .clk  (clk),
      .en   (walk_en),
      .we   (walk_we),
      .addr (walk_addr),
      .wdata(sweep_active ? {WALK_W{1'b0}} : walk_wdata),
      .rdata(walk_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (OPER_W),
      .ADDR_W(GW)
  ) u_oper (
      .clk  (clk),
      .en   (oper_en),
      .we   (oper_we),
      .addr (oper_addr),
      .wdata(sweep_active ? {OPER_W{1'b0}} : out_oper),
      .rdata(oper_rdata)
  );

  // the pool registers its requests, so its data arrive two cycles after them
  alk_ram_sp #(
      .DEPTH    (`ALK_SG_POOL),
      .WIDTH    (ENTRY_W),
      .ADDR_W   (PW),
      .INPUT_REG(1)
  ) u_pool (
      .clk  (clk),
      .en   (pool_en),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (STEP_W),
      .ADDR_W(GW)
  ) u_stepped (
      .clk  (clk),
      .en   (sweep_active || visit || step_save_grant),
      .we   (sweep_active || step_save_grant),
      .addr (sweep_active ? sweep_index[GW-1:0] : (visit ? visit_gate : step_save_gate)),
      .wdata(sweep_active ? {STEP_W{1'b0}} : step_save_data),
      .rdata(step_rdata)
  );

endmodule
