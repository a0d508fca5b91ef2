`include "alk_defs.vh"

module alk_fdb_access_equiv #(
    parameter SET_W = 10
) (
    input wire                         clk,
    input wire                         rst,
    input wire                         tbl_cmd_valid,
    input wire [    `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input wire [    `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input wire [ `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input wire [  `ALK_MACE_VALID+1:0] tbl_cmd_data,
    input wire                         vlan_free,
    input wire [   `ALK_VLANE_VALID:0] vlan_rdata,
    input wire [                  1:0] bank_ready,
    input wire [                  1:0] bank_done,
    input wire [  2*`ALK_TBL_ST_W-1:0] bank_status,
    input wire [                  3:0] bank_way_out,
    input wire [2*`ALK_MACE_VALID+3:0] bank_entry_out
);

  localparam OUT_W = 1 + `ALK_TBL_ST_W + `ALK_TBL_INDEX_W + 2 + 12 + `ALK_VLANE_VALID + 1 + 2 +
      `ALK_TBL_OP_W + SET_W + 2 + `ALK_MACE_VALID + 2;

  wire                        gold_done;
  wire [   `ALK_TBL_ST_W-1:0] gold_status;
  wire [`ALK_TBL_INDEX_W-1:0] gold_index;
  wire [ `ALK_TBL_DATA_W-1:0] gold_rdata;
  wire                        gold_vlan_access;
  wire                        gold_vlan_write;
  wire [                11:0] gold_vlan_addr;
  wire [  `ALK_VLANE_VALID:0] gold_vlan_wdata;
  wire [                 1:0] gold_bank_valid;
  wire [   `ALK_TBL_OP_W-1:0] gold_bank_op;
  wire [           SET_W-1:0] gold_bank_set;
  wire [                 1:0] gold_bank_way;
  wire [ `ALK_MACE_VALID+1:0] gold_bank_entry;

  wire                        mutant_done;
  wire [   `ALK_TBL_ST_W-1:0] mutant_status;
  wire [`ALK_TBL_INDEX_W-1:0] mutant_index;
  wire [ `ALK_TBL_DATA_W-1:0] mutant_rdata;
  wire                        mutant_vlan_access;
  wire                        mutant_vlan_write;
  wire [                11:0] mutant_vlan_addr;
  wire [  `ALK_VLANE_VALID:0] mutant_vlan_wdata;
  wire [                 1:0] mutant_bank_valid;
  wire [   `ALK_TBL_OP_W-1:0] mutant_bank_op;
  wire [           SET_W-1:0] mutant_bank_set;
  wire [                 1:0] mutant_bank_way;
  wire [ `ALK_MACE_VALID+1:0] mutant_bank_entry;

  wire [           OUT_W-1:0] gold_other;
  wire [           OUT_W-1:0] mutant_other;
  reg  [   `ALK_TBL_OP_W-1:0] op_reg;
  reg                         busy_reg;
  reg                         init_reg = 1'b1;

  alk_fdb_access #(
      .SET_W(SET_W)
  ) gold (
      .tbl_done   (gold_done),
      .tbl_status (gold_status),
      .tbl_index  (gold_index),
      .tbl_rdata  (gold_rdata),
      .vlan_access(gold_vlan_access),
      .vlan_write (gold_vlan_write),
      .vlan_addr  (gold_vlan_addr),
      .vlan_wdata (gold_vlan_wdata),
      .bank_valid (gold_bank_valid),
      .bank_op    (gold_bank_op),
      .bank_set   (gold_bank_set),
      .bank_way   (gold_bank_way),
      .bank_entry (gold_bank_entry),
      .*
  );

  alk_fdb_access_mutant #(
      .SET_W(SET_W)
  ) mutant (
      .tbl_done   (mutant_done),
      .tbl_status (mutant_status),
      .tbl_index  (mutant_index),
      .tbl_rdata  (mutant_rdata),
      .vlan_access(mutant_vlan_access),
      .vlan_write (mutant_vlan_write),
      .vlan_addr  (mutant_vlan_addr),
      .vlan_wdata (mutant_vlan_wdata),
      .bank_valid (mutant_bank_valid),
      .bank_op    (mutant_bank_op),
      .bank_set   (mutant_bank_set),
      .bank_way   (mutant_bank_way),
      .bank_entry (mutant_bank_entry),
      .*
  );

  assign gold_other = {
    gold_done,
    gold_status,
    gold_index,
    gold_vlan_access,
    gold_vlan_write,
    gold_vlan_addr,
    gold_vlan_wdata,
    gold_bank_valid,
    gold_bank_op,
    gold_bank_set,
    gold_bank_way,
    gold_bank_entry
  };
  assign mutant_other = {
    mutant_done,
    mutant_status,
    mutant_index,
    mutant_vlan_access,
    mutant_vlan_write,
    mutant_vlan_addr,
    mutant_vlan_wdata,
    mutant_bank_valid,
    mutant_bank_op,
    mutant_bank_set,
    mutant_bank_way,
    mutant_bank_entry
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
