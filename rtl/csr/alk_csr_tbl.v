`include "alk_defs.vh"

module alk_csr_tbl (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        start,
    input  wire [   `ALK_TBL_ID_W-1:0] start_table,
    input  wire [   `ALK_TBL_OP_W-1:0] start_op,
    input  wire [`ALK_TBL_INDEX_W-1:0] start_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] start_data,
    output wire                        busy,
    output reg                         finish,
    output reg  [   `ALK_TBL_ST_W-1:0] finish_status,
    output reg  [`ALK_TBL_INDEX_W-1:0] finish_index,
    output reg  [ `ALK_TBL_DATA_W-1:0] finish_rdata,
    output reg                         finish_load,
    output reg                         finish_timeout,
    output reg                         tbl_cmd_valid,
    output reg  [   `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    output reg  [   `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    output reg  [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    output reg  [ `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input  wire                        fdb_tbl_done,
    input  wire [   `ALK_TBL_ST_W-1:0] fdb_tbl_status,
    input  wire [`ALK_TBL_INDEX_W-1:0] fdb_tbl_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] fdb_tbl_rdata,
    input  wire                        psfp_tbl_done,
    input  wire [   `ALK_TBL_ST_W-1:0] psfp_tbl_status,
    input  wire [`ALK_TBL_INDEX_W-1:0] psfp_tbl_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] psfp_tbl_rdata,
    input  wire                        sched_tbl_done,
    input  wire [   `ALK_TBL_ST_W-1:0] sched_tbl_status,
    input  wire [`ALK_TBL_INDEX_W-1:0] sched_tbl_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] sched_tbl_rdata,
    input  wire                        tsel_tbl_done,
    input  wire [   `ALK_TBL_ST_W-1:0] tsel_tbl_status,
    input  wire [`ALK_TBL_INDEX_W-1:0] tsel_tbl_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] tsel_tbl_rdata
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_WAIT = 2'd1;
  localparam [1:0] ST_LOCAL = 2'd2;

  localparam [2:0] OWNER_NONE = 3'd0;
  localparam [2:0] OWNER_FDB = 3'd1;
  localparam [2:0] OWNER_PSFP = 3'd2;
  localparam [2:0] OWNER_SCHED = 3'd3;
  localparam [2:0] OWNER_TSEL = 3'd4;

  localparam TIMEOUT_W = 12;

  reg  [          1:0] state_reg;
  reg  [          2:0] owner_reg;
  reg  [TIMEOUT_W-1:0] timer_reg;
  reg  [          2:0] owner;
  wire                 answer;
  wire                 read_op;

  // tables without an owner are refused here
  always @(*) begin
    case (start_table)
      `ALK_TBL_MAC, `ALK_TBL_VLAN: owner = OWNER_FDB;
      `ALK_TBL_STREAM_ID, `ALK_TBL_FILTER, `ALK_TBL_SGATE, `ALK_TBL_METER, `ALK_TBL_SGATE_PARAM:
      owner = OWNER_PSFP;
      `ALK_TBL_RESV: owner = OWNER_SCHED;
      `ALK_TBL_GCL: owner = OWNER_TSEL;
      default: owner = OWNER_NONE;
    endcase
  end

  assign answer = (owner_reg == OWNER_FDB) ? fdb_tbl_done :
      (owner_reg == OWNER_PSFP) ? psfp_tbl_done :
      (owner_reg == OWNER_SCHED) ? sched_tbl_done :
      (owner_reg == OWNER_TSEL) && tsel_tbl_done;
  assign read_op = (tbl_cmd_op == `ALK_TBL_OP_READ) || (tbl_cmd_op == `ALK_TBL_OP_LOOKUP);
  // busy covers the finish cycle, so that status never shows idle before done
  assign busy = (state_reg != ST_IDLE) || finish;

  always @(posedge clk) begin
    if (rst) begin
      state_reg      <= ST_IDLE;
      owner_reg      <= OWNER_NONE;
      timer_reg      <= {TIMEOUT_W{1'b0}};
      tbl_cmd_valid  <= 1'b0;
      finish         <= 1'b0;
      finish_load    <= 1'b0;
      finish_timeout <= 1'b0;
    end else begin
      tbl_cmd_valid  <= 1'b0;
      finish         <= 1'b0;
      finish_load    <= 1'b0;
      finish_timeout <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            tbl_cmd_table <= start_table;
            tbl_cmd_op    <= start_op;
            tbl_cmd_index <= start_index;
            tbl_cmd_data  <= start_data;
            owner_reg     <= owner;
            timer_reg     <= {TIMEOUT_W{1'b0}};
            if (owner == OWNER_NONE) begin
              state_reg <= ST_LOCAL;
            end else begin
              tbl_cmd_valid <= 1'b1;
              state_reg     <= ST_WAIT;
            end
          end
        end

        ST_WAIT: begin
          timer_reg <= timer_reg + 1'b1;
          if (answer) begin
            finish      <= 1'b1;
            finish_load <= read_op;
            state_reg   <= ST_IDLE;
            case (owner_reg)
              OWNER_FDB: begin
                finish_status <= fdb_tbl_status;
                finish_index  <= fdb_tbl_index;
                finish_rdata  <= fdb_tbl_rdata;
              end
              OWNER_PSFP: begin
                finish_status <= psfp_tbl_status;
                finish_index  <= psfp_tbl_index;
                finish_rdata  <= psfp_tbl_rdata;
              end
              OWNER_SCHED: begin
                finish_status <= sched_tbl_status;
                finish_index  <= sched_tbl_index;
                finish_rdata  <= sched_tbl_rdata;
              end
              default: begin
                finish_status <= tsel_tbl_status;
                finish_index  <= tsel_tbl_index;
                finish_rdata  <= tsel_tbl_rdata;
              end
            endcase
          end else if (&timer_reg) begin
            // an owner that never answers must not hold the engine forever
            finish         <= 1'b1;
            finish_timeout <= 1'b1;
            finish_status  <= `ALK_TBL_ST_REFUSED;
            finish_index   <= tbl_cmd_index;
            state_reg      <= ST_IDLE;
          end
        end

        default: begin
          finish        <= 1'b1;
          finish_status <= `ALK_TBL_ST_REFUSED;
          finish_index  <= tbl_cmd_index;
          state_reg     <= ST_IDLE;
        end
      endcase
    end
  end

endmodule
