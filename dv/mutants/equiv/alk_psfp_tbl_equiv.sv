`include "alk_defs.vh"

module alk_psfp_tbl_equiv #(
    parameter SID_ENTRY_W = 71,
    parameter SID_WAYS    = 4,
    parameter SID_SET_W   = 9,
    parameter FILTER_W    = 36,
    parameter HANDLE_W    = 10
) (
    input wire                            clk,
    input wire                            rst,
    input wire                            tbl_cmd_valid,
    input wire [       `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input wire [       `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input wire [    `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input wire [     `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input wire                            sid_free,
    input wire [SID_WAYS*SID_ENTRY_W-1:0] sid_rdata,
    input wire                            filter_free,
    input wire [            FILTER_W-1:0] filter_rdata,
    input wire                            blocked_value
);

  localparam OUT_W = 1 + `ALK_TBL_ST_W + `ALK_TBL_INDEX_W + 3 + SID_SET_W + SID_WAYS * SID_ENTRY_W + 2 +
      2 * HANDLE_W + FILTER_W + 2;

  wire                            gold_done;
  wire [       `ALK_TBL_ST_W-1:0] gold_status;
  wire [    `ALK_TBL_INDEX_W-1:0] gold_index;
  wire [     `ALK_TBL_DATA_W-1:0] gold_rdata;
  wire                            gold_sid_en;
  wire                            gold_sid_we;
  wire [           SID_SET_W-1:0] gold_sid_addr;
  wire [SID_WAYS*SID_ENTRY_W-1:0] gold_sid_wdata;
  wire                            gold_filter_en;
  wire                            gold_filter_we;
  wire [            HANDLE_W-1:0] gold_filter_addr;
  wire [            FILTER_W-1:0] gold_filter_wdata;
  wire [            HANDLE_W-1:0] gold_blocked_index;
  wire                            gold_blocked_we;
  wire                            gold_blocked_wvalue;

  wire                            mutant_done;
  wire [       `ALK_TBL_ST_W-1:0] mutant_status;
  wire [    `ALK_TBL_INDEX_W-1:0] mutant_index;
  wire [     `ALK_TBL_DATA_W-1:0] mutant_rdata;
  wire                            mutant_sid_en;
  wire                            mutant_sid_we;
  wire [           SID_SET_W-1:0] mutant_sid_addr;
  wire [SID_WAYS*SID_ENTRY_W-1:0] mutant_sid_wdata;
  wire                            mutant_filter_en;
  wire                            mutant_filter_we;
  wire [            HANDLE_W-1:0] mutant_filter_addr;
  wire [            FILTER_W-1:0] mutant_filter_wdata;
  wire [            HANDLE_W-1:0] mutant_blocked_index;
  wire                            mutant_blocked_we;
  wire                            mutant_blocked_wvalue;

  wire [               OUT_W-1:0] gold_other;
  wire [               OUT_W-1:0] mutant_other;
  reg  [       `ALK_TBL_OP_W-1:0] op_reg;
  reg                             busy_reg;
  reg                             init_reg = 1'b1;

  alk_psfp_tbl #(
      .SID_ENTRY_W(SID_ENTRY_W),
      .SID_WAYS   (SID_WAYS),
      .SID_SET_W  (SID_SET_W),
      .FILTER_W   (FILTER_W),
      .HANDLE_W   (HANDLE_W)
  ) gold (
      .tbl_done      (gold_done),
      .tbl_status    (gold_status),
      .tbl_index     (gold_index),
      .tbl_rdata     (gold_rdata),
      .sid_en        (gold_sid_en),
      .sid_we        (gold_sid_we),
      .sid_addr      (gold_sid_addr),
      .sid_wdata     (gold_sid_wdata),
      .filter_en     (gold_filter_en),
      .filter_we     (gold_filter_we),
      .filter_addr   (gold_filter_addr),
      .filter_wdata  (gold_filter_wdata),
      .blocked_index (gold_blocked_index),
      .blocked_we    (gold_blocked_we),
      .blocked_wvalue(gold_blocked_wvalue),
      .*
  );

  alk_psfp_tbl_mutant #(
      .SID_ENTRY_W(SID_ENTRY_W),
      .SID_WAYS   (SID_WAYS),
      .SID_SET_W  (SID_SET_W),
      .FILTER_W   (FILTER_W),
      .HANDLE_W   (HANDLE_W)
  ) mutant (
      .tbl_done      (mutant_done),
      .tbl_status    (mutant_status),
      .tbl_index     (mutant_index),
      .tbl_rdata     (mutant_rdata),
      .sid_en        (mutant_sid_en),
      .sid_we        (mutant_sid_we),
      .sid_addr      (mutant_sid_addr),
      .sid_wdata     (mutant_sid_wdata),
      .filter_en     (mutant_filter_en),
      .filter_we     (mutant_filter_we),
      .filter_addr   (mutant_filter_addr),
      .filter_wdata  (mutant_filter_wdata),
      .blocked_index (mutant_blocked_index),
      .blocked_we    (mutant_blocked_we),
      .blocked_wvalue(mutant_blocked_wvalue),
      .*
  );

  assign gold_other = {
    gold_done,
    gold_status,
    gold_index,
    gold_sid_en,
    gold_sid_we,
    gold_filter_en,
    gold_sid_addr,
    gold_sid_wdata,
    gold_filter_we,
    gold_blocked_we,
    gold_filter_addr,
    gold_blocked_index,
    gold_filter_wdata,
    gold_blocked_wvalue,
    1'b0
  };
  assign mutant_other = {
    mutant_done,
    mutant_status,
    mutant_index,
    mutant_sid_en,
    mutant_sid_we,
    mutant_filter_en,
    mutant_sid_addr,
    mutant_sid_wdata,
    mutant_filter_we,
    mutant_blocked_we,
    mutant_filter_addr,
    mutant_blocked_index,
    mutant_filter_wdata,
    mutant_blocked_wvalue,
    1'b0
  };

  // the register block sends one command at a time
  always @(posedge clk) begin
    init_reg <= 1'b0;
    if (rst) begin
      busy_reg <= 1'b0;
    end else if (tbl_cmd_valid) begin
      busy_reg <= 1'b1;
      op_reg   <= tbl_cmd_op;
    end else if (gold_done) begin
      busy_reg <= 1'b0;
    end
  end

  always @(*) begin
    if (init_reg) begin
      assume (rst);
    end
    if (busy_reg && !rst) begin
      assume (!tbl_cmd_valid);
    end
  end

  // every port but the answer data, and the data wherever the register block loads it
  always @(*) begin
    if (!init_reg) begin
      a_ports : assert (gold_other == mutant_other);
      if (gold_done && gold_status == `ALK_TBL_ST_OK &&
          (op_reg == `ALK_TBL_OP_READ || op_reg == `ALK_TBL_OP_LOOKUP)) begin
        a_loaded_data : assert (gold_rdata == mutant_rdata);
      end
    end
  end

endmodule
