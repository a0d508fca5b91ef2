`include "alk_defs.vh"

module alk_fdb_decide #(
    parameter [1:0] KIND_LEARN = 2'd0,
    parameter [1:0] KIND_SWEEP = 2'd1,
    parameter [1:0] KIND_CSR   = 2'd2
) (
    input  wire [                  1:0] kind,
    input  wire [    `ALK_TBL_OP_W-1:0] op,
    input  wire [                  1:0] way,
    input  wire [                 47:0] mac,
    input  wire [                 11:0] vid,
    input  wire [                 15:0] mask,
    input  wire                         entry_static,
    input  wire                         entry_valid,
    input  wire                         entry_active,
    input  wire [4*`ALK_MACE_VALID+3:0] word,
    input  wire [                  3:0] match,
    input  wire [                  3:0] act,
    output wire                         mac_write,
    output wire [4*`ALK_MACE_VALID+3:0] write_word,
    output wire                         act_write,
    output wire [                  3:0] act_bits,
    output wire [                  3:0] act_mask,
    output wire                         learn_event,
    output wire                         drop_event,
    output wire [                  3:0] remove,
    output wire [    `ALK_TBL_ST_W-1:0] status,
    output wire [                  1:0] way_out,
    output wire [  `ALK_MACE_VALID+1:0] entry_out
);

  localparam ENTRY_W = `ALK_MACE_VALID + 1;
  localparam WORD_W = 4 * ENTRY_W;

  reg     [      ENTRY_W-1:0] way_entry     [0:3];
  reg     [              3:0] way_valid;
  reg     [              3:0] way_static;
  reg     [              3:0] key_match;
  reg     [              3:0] way_dynamic;
  reg                         match_any;
  reg     [              1:0] match_way;
  reg                         free_any;
  reg     [              1:0] free_way;
  reg     [      ENTRY_W-1:0] match_entry;
  reg     [      ENTRY_W-1:0] new_entry;
  reg                         cmp_write_way;
  reg     [              1:0] cmp_target;
  reg     [              3:0] cmp_remove;
  reg                         cmp_mac_write;
  reg                         cmp_act_write;
  reg     [              3:0] cmp_act_bits;
  reg     [              3:0] cmp_act_mask;
  reg                         cmp_learn;
  reg                         cmp_drop;
  reg     [`ALK_TBL_ST_W-1:0] cmp_status;
  reg     [              1:0] cmp_way;
  reg     [        ENTRY_W:0] cmp_entry;
  reg     [       WORD_W-1:0] cmp_word;
  integer                     w;

  always @(*) begin
    for (w = 0; w < 4; w = w + 1) begin
      way_entry[w]   = word[w*ENTRY_W+:ENTRY_W];
      way_valid[w]   = way_entry[w][`ALK_MACE_VALID];
      way_static[w]  = way_entry[w][`ALK_MACE_STATIC];
      way_dynamic[w] = way_valid[w] && !way_static[w];
      key_match[w]   = match[w];
    end

    match_any = |key_match;
    match_way = key_match[0] ? 2'd0 : (key_match[1] ? 2'd1 : (key_match[2] ? 2'd2 : 2'd3));
    free_any = !(&way_valid);
    free_way = !way_valid[0] ? 2'd0 : (!way_valid[1] ? 2'd1 : (!way_valid[2] ? 2'd2 : 2'd3));
    match_entry = way_entry[match_way];

    new_entry = {ENTRY_W{1'b0}};
    new_entry[`ALK_MACE_MAC] = mac;
    new_entry[`ALK_MACE_VID] = vid;
    new_entry[`ALK_MACE_MASK] = mask;
    new_entry[`ALK_MACE_STATIC] = entry_static;
    new_entry[`ALK_MACE_VALID] = 1'b1;

    cmp_write_way = 1'b0;
    cmp_target = match_way;
    cmp_remove = 4'd0;
    cmp_act_write = 1'b0;
    cmp_act_bits = 4'd0;
    cmp_act_mask = 4'd0;
    cmp_learn = 1'b0;
    cmp_drop = 1'b0;
    cmp_status = `ALK_TBL_ST_OK;
    cmp_way = way;
    cmp_entry = {(ENTRY_W + 1) {1'b0}};

    case (kind)
      KIND_LEARN: begin
        if (match_any) begin
          if (!match_entry[`ALK_MACE_STATIC]) begin
            cmp_act_write = 1'b1;
            cmp_act_bits  = 4'hF;
            cmp_act_mask  = 4'd1 << match_way;
            if (match_entry[`ALK_MACE_MASK] != mask) begin
              cmp_write_way = 1'b1;
              cmp_learn = 1'b1;
            end
          end
        end else if (free_any) begin
          cmp_target = free_way;
          cmp_write_way = 1'b1;
          cmp_learn = 1'b1;
          cmp_act_write = 1'b1;
          cmp_act_bits = 4'hF;
          cmp_act_mask = 4'd1 << free_way;
        end else begin
          cmp_drop = 1'b1;
        end
      end

      KIND_SWEEP: begin
        cmp_remove = way_dynamic & ~act;
        cmp_act_write = 1'b1;
        cmp_act_bits = 4'd0;
        cmp_act_mask = act & way_dynamic;
      end

      default: begin
        case (op)
          `ALK_TBL_OP_READ: begin
            cmp_entry = {act[way], way_entry[way]};
          end

          `ALK_TBL_OP_WRITE: begin
            // a write by index must not create a second copy of a key in its set
            if (entry_valid && |(key_match & ~(4'd1 << way))) begin
              cmp_status = `ALK_TBL_ST_REFUSED;
            end else begin
              cmp_target = way;
              cmp_write_way = 1'b1;
              cmp_act_write = 1'b1;
              cmp_act_bits = {4{entry_active}};
              cmp_act_mask = 4'd1 << way;
              cmp_entry = {entry_active, new_entry};
              cmp_entry[`ALK_MACE_VALID] = entry_valid;
            end
          end

          `ALK_TBL_OP_LOOKUP: begin
            if (match_any) begin
              cmp_way   = match_way;
              cmp_entry = {act[match_way], match_entry};
            end else begin
              cmp_status = `ALK_TBL_ST_NOTFOUND;
            end
          end

          `ALK_TBL_OP_INSERT: begin
            if (match_any || free_any) begin
              cmp_target = match_any ? match_way : free_way;
              cmp_way = cmp_target;
              cmp_write_way = 1'b1;
              cmp_act_write = 1'b1;
              cmp_act_bits = 4'hF;
              cmp_act_mask = 4'd1 << cmp_target;
              cmp_entry = {1'b1, new_entry};
            end else begin
              cmp_status = `ALK_TBL_ST_FULL;
            end
          end

          // delete, the other ops are refused before they reach a bank
          default: begin
            if (match_any) begin
              cmp_way = match_way;
              cmp_remove = 4'd1 << match_way;
              cmp_act_write = 1'b1;
              cmp_act_bits = 4'd0;
              cmp_act_mask = 4'd1 << match_way;
              cmp_entry = {act[match_way], match_entry};
            end else begin
              cmp_status = `ALK_TBL_ST_NOTFOUND;
            end
          end
        endcase
      end
    endcase

    cmp_mac_write = cmp_write_way || (|cmp_remove);
    for (w = 0; w < 4; w = w + 1) begin
      if (cmp_write_way && cmp_target == w[1:0]) begin
        cmp_word[w*ENTRY_W+:ENTRY_W] = new_entry;
        if (kind == KIND_CSR && op == `ALK_TBL_OP_WRITE) begin
          cmp_word[w*ENTRY_W+`ALK_MACE_VALID] = entry_valid;
        end
      end else if (cmp_remove[w] && kind != KIND_SWEEP) begin
        cmp_word[w*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};
      end else begin
        cmp_word[w*ENTRY_W+:ENTRY_W] = way_entry[w];
      end
    end
  end

  assign mac_write   = cmp_mac_write;
  assign write_word  = cmp_word;
  assign act_write   = cmp_act_write;
  assign act_bits    = cmp_act_bits;
  assign act_mask    = cmp_act_mask;
  assign learn_event = cmp_learn;
  assign drop_event  = cmp_drop;
  assign remove      = cmp_remove;
  assign status      = cmp_status;
  assign way_out     = cmp_way;
  assign entry_out   = cmp_entry;

endmodule
