`include "alk_defs.vh"

module alk_psfp_tbl #(
    parameter SID_ENTRY_W = 71,
    parameter SID_WAYS    = 4,
    parameter SID_SET_W   = 9,
    parameter FILTER_W    = 36,
    parameter HANDLE_W    = 10
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            tbl_cmd_valid,
    input  wire [       `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [       `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [    `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [     `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                            tbl_done,
    output wire [       `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [    `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [     `ALK_TBL_DATA_W-1:0] tbl_rdata,
    input  wire                            sid_free,
    output wire                            sid_en,
    output wire                            sid_we,
    output wire [           SID_SET_W-1:0] sid_addr,
    output wire [SID_WAYS*SID_ENTRY_W-1:0] sid_wdata,
    input  wire [SID_WAYS*SID_ENTRY_W-1:0] sid_rdata,
    input  wire                            filter_free,
    output wire                            filter_en,
    output wire                            filter_we,
    output wire [            HANDLE_W-1:0] filter_addr,
    output wire [            FILTER_W-1:0] filter_wdata,
    input  wire [            FILTER_W-1:0] filter_rdata,
    output wire [            HANDLE_W-1:0] blocked_index,
    input  wire                            blocked_value,
    output wire                            blocked_we,
    output wire                            blocked_wvalue
);

  localparam SID_INDEX_W = SID_SET_W + 2;
  localparam SID_SET_BITS = SID_WAYS * SID_ENTRY_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SID_READ = 3'd1;
  localparam [2:0] ST_SID_DATA = 3'd2;
  localparam [2:0] ST_SID_EVAL = 3'd3;
  localparam [2:0] ST_SID_WRITE = 3'd4;
  localparam [2:0] ST_FILTER_READ = 3'd5;
  localparam [2:0] ST_FILTER_DATA = 3'd6;
  localparam [2:0] ST_FILTER_WRITE = 3'd7;

  reg [2:0] state_reg;
  reg [`ALK_TBL_OP_W-1:0] op_reg;
  reg [`ALK_TBL_INDEX_W-1:0] cmd_index_reg;
  reg [SID_ENTRY_W-1:0] data_reg;
  reg [SID_SET_W-1:0] set_reg;
  reg [SID_SET_BITS-1:0] set_data_reg;
  reg [SID_SET_BITS-1:0] set_write_reg;

  reg done_reg;
  reg [`ALK_TBL_ST_W-1:0] status_reg;
  reg [`ALK_TBL_INDEX_W-1:0] index_reg;
  reg [`ALK_TBL_DATA_W-1:0] rdata_reg;

  // command decode
  wire for_sid = tbl_cmd_table == `ALK_TBL_STREAM_ID;
  wire for_filter = tbl_cmd_table == `ALK_TBL_FILTER;
  wire by_index = (tbl_cmd_op == `ALK_TBL_OP_READ) || (tbl_cmd_op == `ALK_TBL_OP_WRITE);
  wire                        by_key = (tbl_cmd_op == `ALK_TBL_OP_LOOKUP) ||
      (tbl_cmd_op == `ALK_TBL_OP_INSERT) || (tbl_cmd_op == `ALK_TBL_OP_DELETE);
  wire sid_index_ok = tbl_cmd_index[`ALK_TBL_INDEX_W-1:SID_INDEX_W] == {(`ALK_TBL_INDEX_W - SID_INDEX_W) {1'b0}};
  wire filter_index_ok = tbl_cmd_index[`ALK_TBL_INDEX_W-1:HANDLE_W] == {(`ALK_TBL_INDEX_W - HANDLE_W) {1'b0}};
  wire sid_accept = for_sid && ((by_index && sid_index_ok) || by_key);
  wire filter_accept = for_filter && by_index && filter_index_ok;
  wire refuse = (for_sid || for_filter) && !sid_accept && !filter_accept;
  wire [SID_SET_W-1:0] key_set;
  wire unused_data = &{1'b0, tbl_cmd_data[`ALK_TBL_DATA_W-1:SID_ENTRY_W]};

  alk_psfp_hash u_hash (
      .da (tbl_cmd_data[`ALK_SIDE_DA]),
      .vid(tbl_cmd_data[`ALK_SIDE_VID]),
      .set(key_set)
  );

  // set evaluation
  reg     [SID_ENTRY_W-1:0] way_entry            [0:SID_WAYS-1];
  reg     [   SID_WAYS-1:0] way_match;
  reg     [   SID_WAYS-1:0] way_free;
  reg     [            1:0] hit_way;
  reg     [            1:0] free_way;
  wire                      any_hit = |way_match;
  wire                      any_free = |way_free;
  integer                   w;

  always @(*) begin
    hit_way  = 2'd0;
    free_way = 2'd0;
    for (w = SID_WAYS - 1; w >= 0; w = w - 1) begin
      way_entry[w] = set_data_reg[w*SID_ENTRY_W+:SID_ENTRY_W];
      way_match[w] = way_entry[w][`ALK_SIDE_VALID] &&
          (way_entry[w][`ALK_SIDE_DA] == data_reg[`ALK_SIDE_DA]) &&
          (way_entry[w][`ALK_SIDE_VID] == data_reg[`ALK_SIDE_VID]);
      way_free[w] = !way_entry[w][`ALK_SIDE_VALID];
      if (way_match[w]) begin
        hit_way = w[1:0];
      end
      if (way_free[w]) begin
        free_way = w[1:0];
      end
    end
  end

  wire [1:0] index_way = cmd_index_reg[1:0];
  wire [1:0] insert_way = any_hit ? hit_way : free_way;
  wire [SID_ENTRY_W-1:0] new_entry = {
    1'b1, data_reg[`ALK_SIDE_HANDLE], data_reg[`ALK_SIDE_VID], data_reg[`ALK_SIDE_DA]
  };
  reg [SID_ENTRY_W-1:0] deleted_entry;

  always @(*) begin
    deleted_entry                  = way_entry[hit_way];
    deleted_entry[`ALK_SIDE_VALID] = 1'b0;
  end

  function [SID_SET_BITS-1:0] replace_way;
    input [SID_SET_BITS-1:0] set_bits;
    input [1:0] way;
    input [SID_ENTRY_W-1:0] entry;
    begin
      replace_way = set_bits;
      replace_way[way*SID_ENTRY_W+:SID_ENTRY_W] = entry;
    end
  endfunction

  function [`ALK_TBL_DATA_W-1:0] widen;
    input [SID_ENTRY_W-1:0] entry;
    begin
      widen = {{(`ALK_TBL_DATA_W - SID_ENTRY_W) {1'b0}}, entry};
    end
  endfunction

  wire [`ALK_TBL_INDEX_W-1:0] hit_index = {
    {(`ALK_TBL_INDEX_W - SID_INDEX_W) {1'b0}}, set_reg, hit_way
  };
  wire [`ALK_TBL_INDEX_W-1:0] insert_index = {
    {(`ALK_TBL_INDEX_W - SID_INDEX_W) {1'b0}}, set_reg, insert_way
  };

  // filter read data with the blocked flag from its flop
  reg [FILTER_W-1:0] filter_read;

  always @(*) begin
    filter_read                   = filter_rdata;
    filter_read[`ALK_SFE_BLOCKED] = blocked_value;
  end

  // sequencing
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      done_reg  <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (tbl_cmd_valid && refuse) begin
            done_reg <= 1'b1;
          end else if (tbl_cmd_valid && sid_accept) begin
            state_reg <= ST_SID_READ;
          end else if (tbl_cmd_valid && filter_accept) begin
            state_reg <= (tbl_cmd_op == `ALK_TBL_OP_READ) ? ST_FILTER_READ : ST_FILTER_WRITE;
          end
        end
        ST_SID_READ: begin
          if (sid_free) begin
            state_reg <= ST_SID_DATA;
          end
        end
        ST_SID_DATA: begin
          state_reg <= ST_SID_EVAL;
        end
        ST_SID_EVAL: begin
          if ((op_reg == `ALK_TBL_OP_WRITE) || (op_reg == `ALK_TBL_OP_INSERT && (any_hit || any_free)) ||
              (op_reg == `ALK_TBL_OP_DELETE && any_hit)) begin
            state_reg <= ST_SID_WRITE;
          end else begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        ST_SID_WRITE: begin
          if (sid_free) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
        ST_FILTER_READ: begin
          if (filter_free) begin
            state_reg <= ST_FILTER_DATA;
          end
        end
        ST_FILTER_DATA: begin
          state_reg <= ST_IDLE;
          done_reg  <= 1'b1;
        end
        default: begin
          if (filter_free) begin
            state_reg <= ST_IDLE;
            done_reg  <= 1'b1;
          end
        end
      endcase
    end
  end

  // command fields
  always @(posedge clk) begin
    if (state_reg == ST_IDLE && tbl_cmd_valid) begin
      op_reg        <= tbl_cmd_op;
      cmd_index_reg <= tbl_cmd_index;
      data_reg      <= tbl_cmd_data[SID_ENTRY_W-1:0];
      set_reg       <= by_key ? key_set : tbl_cmd_index[SID_INDEX_W-1:2];
    end
    if (state_reg == ST_SID_DATA) begin
      set_data_reg <= sid_rdata;
    end
  end

  // response
  always @(posedge clk) begin
    case (state_reg)
      ST_IDLE: begin
        status_reg <= `ALK_TBL_ST_REFUSED;
        index_reg  <= tbl_cmd_index;
        rdata_reg  <= {`ALK_TBL_DATA_W{1'b0}};
      end
      ST_SID_EVAL: begin
        case (op_reg)
          `ALK_TBL_OP_READ: begin
            status_reg <= `ALK_TBL_ST_OK;
            index_reg  <= cmd_index_reg;
            rdata_reg  <= widen(way_entry[index_way]);
          end
          `ALK_TBL_OP_WRITE: begin
            status_reg    <= `ALK_TBL_ST_OK;
            index_reg     <= cmd_index_reg;
            rdata_reg     <= widen(data_reg[SID_ENTRY_W-1:0]);
            set_write_reg <= replace_way(set_data_reg, index_way, data_reg[SID_ENTRY_W-1:0]);
          end
          `ALK_TBL_OP_LOOKUP: begin
            status_reg <= any_hit ? `ALK_TBL_ST_OK : `ALK_TBL_ST_NOTFOUND;
            index_reg  <= hit_index;
            rdata_reg  <= any_hit ? widen(way_entry[hit_way]) : {`ALK_TBL_DATA_W{1'b0}};
          end
          `ALK_TBL_OP_INSERT: begin
            status_reg    <= (any_hit || any_free) ? `ALK_TBL_ST_OK : `ALK_TBL_ST_FULL;
            index_reg     <= insert_index;
            rdata_reg     <= widen(new_entry);
            set_write_reg <= replace_way(set_data_reg, insert_way, new_entry);
          end
          default: begin
            status_reg    <= any_hit ? `ALK_TBL_ST_OK : `ALK_TBL_ST_NOTFOUND;
            index_reg     <= hit_index;
            rdata_reg     <= {`ALK_TBL_DATA_W{1'b0}};
            set_write_reg <= replace_way(set_data_reg, hit_way, deleted_entry);
          end
        endcase
      end
      ST_FILTER_DATA: begin
        status_reg <= `ALK_TBL_ST_OK;
        index_reg  <= cmd_index_reg;
        rdata_reg  <= {{(`ALK_TBL_DATA_W - FILTER_W) {1'b0}}, filter_read};
      end
      ST_FILTER_WRITE: begin
        status_reg <= `ALK_TBL_ST_OK;
        index_reg  <= cmd_index_reg;
        rdata_reg  <= {{(`ALK_TBL_DATA_W - FILTER_W) {1'b0}}, data_reg[FILTER_W-1:0]};
      end
      default: begin
      end
    endcase
  end

  // memory requests
  assign sid_en = ((state_reg == ST_SID_READ) || (state_reg == ST_SID_WRITE)) && sid_free;
  assign sid_we = state_reg == ST_SID_WRITE;
  assign sid_addr = set_reg;
  assign sid_wdata = set_write_reg;

  // The blocked flag lives in flops, so the RAM copy of the bit is always written as zero.
  assign filter_en      = ((state_reg == ST_FILTER_READ) || (state_reg == ST_FILTER_WRITE)) && filter_free;
  assign filter_we = state_reg == ST_FILTER_WRITE;
  assign filter_addr = cmd_index_reg[HANDLE_W-1:0];
  assign filter_wdata   = data_reg[FILTER_W-1:0] & ~({{(FILTER_W - 1) {1'b0}}, 1'b1} << `ALK_SFE_BLOCKED);
  assign blocked_index = cmd_index_reg[HANDLE_W-1:0];
  assign blocked_we = (state_reg == ST_FILTER_WRITE) && filter_free;
  assign blocked_wvalue = data_reg[`ALK_SFE_BLOCKED];

  assign tbl_done = done_reg;
  assign tbl_status = status_reg;
  assign tbl_index = index_reg;
  assign tbl_rdata = rdata_reg;

endmodule
