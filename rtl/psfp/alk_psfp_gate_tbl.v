`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_tbl (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        tbl_cmd_valid,
    input  wire [   `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [   `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                        tbl_done,
    output wire [   `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [`ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [ `ALK_TBL_DATA_W-1:0] tbl_rdata,
    input  wire                        sch_pending,
    input  wire                        step_pending,
    output wire                        want,
    input  wire                        grant,
    output wire                        for_pool,
    output wire                        for_oper,
    output wire                        write,
    output wire                        word1,
    output wire [  `ALK_SG_GATE_W-1:0] gate,
    output wire [  `ALK_SG_POOL_W-1:0] pool_index,
    output wire [ `ALK_TBL_DATA_W-1:0] data,
    input  wire [                68:0] pool_rdata,
    input  wire [      `ALK_SGO_W-1:0] oper_rdata,
    input  wire [               127:0] adm0_rdata,
    input  wire [ `ALK_SGP_CTRL_W-1:0] adm1_rdata,
    input  wire [                63:0] chg_rdata,
    input  wire                        gate_inv_rx,
    input  wire                        gate_octets,
    input  wire                        gate_pending,
    input  wire                        gate_run
);

  localparam GW = `ALK_SG_GATE_W;
  localparam PW = `ALK_SG_POOL_W;
  localparam LW = `ALK_SG_LEN_W;
  localparam CTRL_W = `ALK_SGP_CTRL_W;
  localparam [31:0] MIN_NS = `ALK_SG_MIN_NS;

  localparam [2:0] T_IDLE = 3'd0;
  localparam [2:0] T_WAIT = 3'd1;
  localparam [2:0] T_DATA = 3'd2;
  localparam [2:0] T_ANSWER = 3'd3;
  localparam [2:0] T_POOL = 3'd4;

  reg [2:0] state_reg;
  reg [`ALK_TBL_ID_W-1:0] table_reg;
  reg [`ALK_TBL_OP_W-1:0] op_reg;
  reg [`ALK_TBL_INDEX_W-1:0] index_reg;
  reg [`ALK_TBL_DATA_W-1:0] data_reg;
  reg done_reg;
  reg [`ALK_TBL_ST_W-1:0] status_reg;
  reg [`ALK_TBL_DATA_W-1:0] rdata_reg;

  // checks of a command; pool writes also wait out a step, whose sequencer reads the sums of
  // the pool
  wire cmd_pool = tbl_cmd_table == `ALK_TBL_SGATE;
  wire cmd_param = tbl_cmd_table == `ALK_TBL_SGATE_PARAM;
  wire cmd_read = tbl_cmd_op == `ALK_TBL_OP_READ;
  wire cmd_write = tbl_cmd_op == `ALK_TBL_OP_WRITE;
  wire pool_index_ok = tbl_cmd_index[`ALK_TBL_INDEX_W-1:PW] == {(`ALK_TBL_INDEX_W - PW) {1'b0}};
  wire param_index_ok = tbl_cmd_index[`ALK_TBL_INDEX_W-2:GW+1] == {(`ALK_TBL_INDEX_W - GW - 2) {1'b0}};
  wire param_oper = tbl_cmd_index[`ALK_SGP_OPER_INDEX];
  wire [PW:0] param_end = {1'b0, tbl_cmd_data[`ALK_SGP_START]} + tbl_cmd_data[`ALK_SGP_LEN];
  wire pool_write_ok = (tbl_cmd_data[`ALK_SGE_INTERVAL] >= MIN_NS) && !step_pending;
  wire param_write_ok = tbl_cmd_index[0] ? (param_end <= `ALK_SG_POOL) : (tbl_cmd_data[`ALK_SGP_CYCLE] >= MIN_NS);
  wire accept = (cmd_pool && pool_index_ok && (cmd_read || (cmd_write && !sch_pending && pool_write_ok))) ||
      (cmd_param && param_index_ok &&
       (cmd_read || (cmd_write && !param_oper && !sch_pending && param_write_ok)));

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= T_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        T_IDLE: begin
          if (tbl_cmd_valid && (cmd_pool || cmd_param)) begin
            if (accept) begin
              state_reg <= T_WAIT;
            end else begin
              done_reg <= 1'b1;
            end
          end
        end
        T_WAIT: begin
          if (grant) begin
            state_reg <= write ? T_ANSWER : (for_pool ? T_POOL : T_DATA);
          end
        end
        T_POOL: begin
          state_reg <= T_DATA;
        end
        T_DATA: begin
          state_reg <= T_ANSWER;
        end
        default: begin
          state_reg <= T_IDLE;
          done_reg  <= 1'b1;
        end
      endcase
    end
  end

  // read data of every word
  reg [`ALK_TBL_DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {`ALK_TBL_DATA_W{1'b0}};
    if (for_pool) begin
      read_word[4:0]                = pool_rdata[4:0];
      read_word[`ALK_SGE_INTERVAL]  = pool_rdata[36:5];
      read_word[`ALK_SGE_OCTET_MAX] = pool_rdata[68:37];
    end else if (for_oper && !word1) begin
      read_word = oper_rdata[127:0];
    end else if (for_oper) begin
      read_word[`ALK_SGP_START]  = oper_rdata[`ALK_SGO_START+:PW];
      read_word[`ALK_SGP_LEN]    = oper_rdata[`ALK_SGO_LEN+:LW];
      read_word[`ALK_SGP_OPER]   = gate_run;
      read_word[`ALK_SGP_CHANGE] = oper_rdata[`ALK_SGO_CHANGE+:64];
    end else if (!word1) begin
      read_word = adm0_rdata;
    end else begin
      read_word[CTRL_W-1:0]       = adm1_rdata;
      read_word[`ALK_SGP_INV_RX]  = gate_inv_rx;
      read_word[`ALK_SGP_OCTETS]  = gate_octets;
      read_word[`ALK_SGP_PENDING] = gate_pending;
      read_word[`ALK_SGP_OPER]    = gate_run;
      read_word[`ALK_SGP_CHANGE]  = chg_rdata;
    end
  end

  always @(posedge clk) begin
    if (state_reg == T_IDLE && tbl_cmd_valid) begin
      table_reg  <= tbl_cmd_table;
      op_reg     <= tbl_cmd_op;
      index_reg  <= tbl_cmd_index;
      data_reg   <= tbl_cmd_data;
      status_reg <= accept ? `ALK_TBL_ST_OK : `ALK_TBL_ST_REFUSED;
      rdata_reg  <= {`ALK_TBL_DATA_W{1'b0}};
    end
    if (state_reg == T_WAIT && grant && write) begin
      rdata_reg <= data_reg;
    end
    if (state_reg == T_DATA) begin
      rdata_reg <= read_word;
    end
  end

  wire unused_oper = &{1'b0, oper_rdata};

  assign want       = state_reg == T_WAIT;
  assign for_pool   = table_reg == `ALK_TBL_SGATE;
  assign for_oper   = index_reg[`ALK_SGP_OPER_INDEX];
  assign write      = op_reg == `ALK_TBL_OP_WRITE;
  assign word1      = index_reg[0];
  assign gate       = index_reg[GW:1];
  assign pool_index = index_reg[PW-1:0];
  assign data       = data_reg;
  assign tbl_done   = done_reg;
  assign tbl_status = status_reg;
  assign tbl_index  = index_reg;
  assign tbl_rdata  = rdata_reg;

endmodule
