`include "alk_defs.vh"

module alk_fdb_access #(
    parameter SET_W = 10
) (
    input  wire                         clk,
    input  wire                         rst,
    input  wire                         tbl_cmd_valid,
    input  wire [    `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [    `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [ `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [  `ALK_MACE_VALID+1:0] tbl_cmd_data,
    output reg                          tbl_done,
    output reg  [    `ALK_TBL_ST_W-1:0] tbl_status,
    output reg  [ `ALK_TBL_INDEX_W-1:0] tbl_index,
    output reg  [  `ALK_TBL_DATA_W-1:0] tbl_rdata,
    input  wire                         vlan_free,
    output wire                         vlan_access,
    output wire                         vlan_write,
    output wire [                 11:0] vlan_addr,
    output wire [   `ALK_VLANE_VALID:0] vlan_wdata,
    input  wire [   `ALK_VLANE_VALID:0] vlan_rdata,
    output wire [                  1:0] bank_valid,
    input  wire [                  1:0] bank_ready,
    output wire [    `ALK_TBL_OP_W-1:0] bank_op,
    output wire [            SET_W-1:0] bank_set,
    output wire [                  1:0] bank_way,
    output wire [  `ALK_MACE_VALID+1:0] bank_entry,
    input  wire [                  1:0] bank_done,
    input  wire [  2*`ALK_TBL_ST_W-1:0] bank_status,
    input  wire [                  3:0] bank_way_out,
    input  wire [2*`ALK_MACE_VALID+3:0] bank_entry_out
);

  localparam ENTRY_W = `ALK_MACE_VALID + 1;
  localparam VLAN_W = `ALK_VLANE_VALID + 1;

  localparam C_IDLE = 3'd0;
  localparam C_DECODE = 3'd1;
  localparam C_BANK = 3'd2;
  localparam C_WAIT = 3'd3;
  localparam C_VLAN = 3'd4;
  localparam C_VLAN_READ = 3'd5;
  localparam C_VLAN_WAIT = 3'd6;

  reg  [                 2:0] csr_state_reg;
  reg  [   `ALK_TBL_ID_W-1:0] csr_table_reg;
  reg  [   `ALK_TBL_OP_W-1:0] csr_op_reg;
  reg  [`ALK_TBL_INDEX_W-1:0] csr_index_reg;
  reg  [           ENTRY_W:0] csr_data_reg;
  reg                         csr_bank_reg;
  reg  [           SET_W-1:0] csr_set_reg;
  wire                        csr_key_bank;
  wire [           SET_W-1:0] csr_key_set;
  wire                        csr_index_op;
  wire                        csr_key_op;

  alk_fdb_hash u_csr_hash (
      .mac (csr_data_reg[`ALK_MACE_MAC]),
      .vid (csr_data_reg[`ALK_MACE_VID]),
      .bank(csr_key_bank),
      .set (csr_key_set)
  );

  assign csr_index_op = (csr_op_reg == `ALK_TBL_OP_READ) || (csr_op_reg == `ALK_TBL_OP_WRITE);
  assign csr_key_op = (csr_op_reg == `ALK_TBL_OP_LOOKUP) || (csr_op_reg == `ALK_TBL_OP_INSERT) ||
      (csr_op_reg == `ALK_TBL_OP_DELETE);
  assign vlan_access = (csr_state_reg == C_VLAN) && vlan_free;
  assign bank_valid = {
    csr_state_reg == C_BANK && csr_bank_reg, csr_state_reg == C_BANK && !csr_bank_reg
  };

  always @(posedge clk) begin
    if (rst) begin
      csr_state_reg <= C_IDLE;
      tbl_done <= 1'b0;
    end else begin
      tbl_done <= 1'b0;
      case (csr_state_reg)
        C_IDLE: begin
          if (tbl_cmd_valid && (tbl_cmd_table == `ALK_TBL_MAC || tbl_cmd_table == `ALK_TBL_VLAN)) begin
            csr_state_reg <= C_DECODE;
          end
        end
        C_DECODE: begin
          if (csr_table_reg == `ALK_TBL_MAC) begin
            if ((csr_index_op && csr_index_reg[15:13] == 3'd0) || csr_key_op) begin
              csr_state_reg <= C_BANK;
            end else begin
              csr_state_reg <= C_IDLE;
              tbl_done <= 1'b1;
            end
          end else if (csr_index_op && csr_index_reg[15:12] == 4'd0) begin
            csr_state_reg <= C_VLAN;
          end else begin
            csr_state_reg <= C_IDLE;
            tbl_done <= 1'b1;
          end
        end
        C_BANK: begin
          if (bank_ready[csr_bank_reg]) begin
            csr_state_reg <= C_WAIT;
          end
        end
        C_WAIT: begin
          if (bank_done[csr_bank_reg]) begin
            csr_state_reg <= C_IDLE;
            tbl_done <= 1'b1;
          end
        end
        C_VLAN: begin
          if (vlan_access) begin
            if (csr_op_reg == `ALK_TBL_OP_WRITE) begin
              csr_state_reg <= C_IDLE;
              tbl_done <= 1'b1;
            end else begin
              csr_state_reg <= C_VLAN_WAIT;
            end
          end
        end
        // the VLAN table answers two cycles after the read
        C_VLAN_WAIT: begin
          csr_state_reg <= C_VLAN_READ;
        end
        default: begin
          csr_state_reg <= C_IDLE;
          tbl_done <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (csr_state_reg == C_IDLE && tbl_cmd_valid) begin
      csr_table_reg <= tbl_cmd_table;
      csr_op_reg <= tbl_cmd_op;
      csr_index_reg <= tbl_cmd_index;
      csr_data_reg <= tbl_cmd_data;
    end
    if (csr_state_reg == C_DECODE) begin
      csr_bank_reg <= csr_key_op ? csr_key_bank : csr_index_reg[SET_W+2];
      csr_set_reg  <= csr_key_op ? csr_key_set : csr_index_reg[2+:SET_W];
    end
  end

  always @(posedge clk) begin
    case (csr_state_reg)
      C_DECODE: begin
        tbl_status <= `ALK_TBL_ST_REFUSED;
        tbl_index  <= csr_index_reg;
        tbl_rdata  <= {`ALK_TBL_DATA_W{1'b0}};
      end
      C_WAIT: begin
        tbl_status <= bank_status[csr_bank_reg*`ALK_TBL_ST_W+:`ALK_TBL_ST_W];
        tbl_index <= {
          {(`ALK_TBL_INDEX_W - SET_W - 3) {1'b0}},
          csr_bank_reg,
          csr_set_reg,
          bank_way_out[csr_bank_reg*2+:2]
        };
        tbl_rdata <= {
          {(`ALK_TBL_DATA_W - ENTRY_W - 1) {1'b0}},
          bank_entry_out[csr_bank_reg*(ENTRY_W+1)+:ENTRY_W+1]
        };
      end
      C_VLAN: begin
        tbl_status <= `ALK_TBL_ST_OK;
        tbl_index  <= csr_index_reg;
        tbl_rdata  <= {{(`ALK_TBL_DATA_W - VLAN_W) {1'b0}}, csr_data_reg[VLAN_W-1:0]};
      end
      C_VLAN_READ: begin
        tbl_rdata <= {{(`ALK_TBL_DATA_W - VLAN_W) {1'b0}}, vlan_rdata};
      end
      default: begin
      end
    endcase
  end


  // bank and VLAN table requests
  assign bank_op = csr_op_reg;
  assign bank_set = csr_set_reg;
  assign bank_way = csr_index_reg[1:0];
  assign bank_entry = csr_data_reg;
  assign vlan_write = csr_op_reg == `ALK_TBL_OP_WRITE;
  assign vlan_addr = csr_index_reg[11:0];
  assign vlan_wdata = csr_data_reg[VLAN_W-1:0];

endmodule
