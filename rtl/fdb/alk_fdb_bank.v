`include "alk_defs.vh"

module alk_fdb_bank #(
    parameter SETS  = 1024,
    parameter SET_W = 10
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          enable,
    input  wire                          init_valid,
    input  wire [             SET_W-1:0] init_set,
    input  wire                          lk_en,
    input  wire [             SET_W-1:0] lk_set,
    output wire [ 4*`ALK_MACE_VALID+3:0] rd_word,
    input  wire                          hit_a_valid,
    input  wire [             SET_W-1:0] hit_a_set,
    input  wire [                   1:0] hit_a_way,
    input  wire                          hit_b_valid,
    input  wire [             SET_W-1:0] hit_b_set,
    input  wire [                   1:0] hit_b_way,
    input  wire [                   7:0] flight_valid,
    input  wire [           8*SET_W-1:0] flight_set,
    input  wire [              8*60-1:0] flight_key,
    input  wire                          learn_valid,
    output wire                          learn_ready,
    input  wire [`ALK_LEARN_W+SET_W-1:0] learn_data,
    input  wire                          sweep_valid,
    output wire                          sweep_ready,
    input  wire [             SET_W-1:0] sweep_set,
    input  wire                          csr_valid,
    output wire                          csr_ready,
    input  wire [     `ALK_TBL_OP_W-1:0] csr_op,
    input  wire [             SET_W-1:0] csr_set,
    input  wire [                   1:0] csr_way,
    input  wire [   `ALK_MACE_VALID+1:0] csr_entry,
    output reg                           csr_done,
    output reg  [     `ALK_TBL_ST_W-1:0] csr_status,
    output reg  [                   1:0] csr_way_out,
    output reg  [   `ALK_MACE_VALID+1:0] csr_entry_out,
    output wire                          evt_learn_pending,
    input  wire                          evt_learn_ack,
    output wire                          evt_drop_pending,
    input  wire                          evt_drop_ack,
    output wire                          evt_age_pending,
    input  wire                          evt_age_ack
);

  // entries keep the table access layout, activity bits live apart
  localparam ENTRY_W = `ALK_MACE_VALID + 1;
  localparam WORD_W = 4 * ENTRY_W;
  localparam LEARN_Q_W = `ALK_LEARN_W + SET_W;
  localparam LEARN_Q_ADDR_W = 4;

  localparam KIND_LEARN = 2'd0;
  localparam KIND_SWEEP = 2'd1;
  localparam KIND_CSR = 2'd2;

  // op fields
  localparam OF_KIND = 0;
  localparam OF_SET = OF_KIND + 2;
  localparam OF_OP = OF_SET + SET_W;
  localparam OF_WAY = OF_OP + `ALK_TBL_OP_W;
  localparam OF_MAC = OF_WAY + 2;
  localparam OF_VID = OF_MAC + 48;
  localparam OF_MASK = OF_VID + 12;
  localparam OF_STATIC = OF_MASK + 16;
  localparam OF_VALID = OF_STATIC + 1;
  localparam OF_ACTIVE = OF_VALID + 1;
  localparam OP_W = OF_ACTIVE + 1;

  // two read steps, compare and finish
  reg                      d_valid_reg;
  reg  [         OP_W-1:0] d_op_reg;
  reg                      d2_valid_reg;
  reg  [         OP_W-1:0] d2_op_reg;
  reg                      skid_valid_reg;
  reg  [         OP_W-1:0] skid_op_reg;
  reg  [       WORD_W-1:0] skid_word_reg;
  reg  [              3:0] skid_act_reg;
  reg  [              3:0] skid_match_reg;
  reg  [              3:0] match_reg;
  reg                      c_valid_reg;
  reg  [         OP_W-1:0] c_op_reg;
  reg  [       WORD_W-1:0] word_reg;
  reg  [              3:0] act_reg;
  reg                      f_valid_reg;
  reg  [              1:0] f_kind_reg;
  reg  [        SET_W-1:0] f_set_reg;

  // compare decision
  reg                      fin_mac_write_reg;
  reg  [       WORD_W-1:0] fin_word_reg;
  reg                      fin_act_write_reg;
  reg  [              3:0] fin_act_bits_reg;
  reg  [              3:0] fin_act_mask_reg;
  reg                      fin_learn_reg;
  reg                      fin_drop_reg;
  reg  [              3:0] fin_remove_reg;
  reg  [`ALK_TBL_ST_W-1:0] fin_status_reg;
  reg  [              1:0] fin_way_reg;
  reg  [        ENTRY_W:0] fin_entry_reg;

  // ways of the set hit by lookups the activity read of the op has not seen
  reg  [              3:0] d_keep_reg;
  reg  [              3:0] d2_keep_reg;
  reg  [              3:0] skid_keep_reg;
  reg  [              3:0] c_keep_reg;
  reg  [              3:0] f_keep_reg;
  wire [              3:0] keep_final;
  wire [              3:0] remove_final;
  wire                     keep_on_f;
  wire [              3:0] flight_keep;

  // table command behind the learns that reached the bank before it
  reg                      csr_seen_reg;
  reg  [ LEARN_Q_ADDR_W:0] learns_ahead_reg;
  wire [ LEARN_Q_ADDR_W:0] learns_ahead;
  wire                     csr_go;

  // pending events
  reg                      learn_pend_reg;
  reg                      drop_pend_reg;
  reg  [              2:0] age_count_reg;

  wire                     lq_valid;
  wire                     lq_ready;
  wire [    LEARN_Q_W-1:0] lq_data;
  wire [ LEARN_Q_ADDR_W:0] lq_count;

  wire                     f_done;
  wire                     f_write;
  wire                     c_move;
  wire                     c_take;
  wire [              2:0] waiting;
  wire                     room;
  wire                     hazard;
  wire                     start_ok;
  wire                     pick_csr;
  wire                     pick_sweep;
  wire                     pick_learn;
  wire                     pick_any;
  wire [        SET_W-1:0] pick_set;
  reg  [         OP_W-1:0] pick_op;

  wire                     ram_en;
  wire                     ram_we;
  wire [        SET_W-1:0] ram_addr;
  wire [       WORD_W-1:0] ram_wdata;
  wire [              3:0] act_rd_bits;
  wire                     act_wr_valid;
  wire [        SET_W-1:0] act_wr_set;
  wire [              3:0] act_wr_bits;
  wire [              3:0] act_wr_mask;

  // learn queue
  alk_fifo #(
      .WIDTH (LEARN_Q_W),
      .ADDR_W(LEARN_Q_ADDR_W)
  ) u_learn_queue (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(learn_valid),
      .wr_ready(learn_ready),
      .wr_data (learn_data),
      .rd_valid(lq_valid),
      .rd_ready(lq_ready),
      .rd_data (lq_data),
      .count   (lq_count)
  );

  // an op finishes once the events of the previous one are out, and waits for a free cycle
  // when it writes its set
  assign f_done = f_valid_reg && !learn_pend_reg && !drop_pend_reg && (age_count_reg == 3'd0) &&
      !(fin_mac_write_reg && lk_en);
  assign f_write = f_done && fin_mac_write_reg;
  assign c_move = c_valid_reg && (!f_valid_reg || f_done);

  assign c_take = !c_valid_reg || c_move;

  // The table answers two cycles after a read and its data cannot wait, so a skid register
  // beside the compare step takes it when that step is held. A read is issued only when at
  // most one op ahead of it still needs the compare step or the skid register, so both
  // always have room for the data, and the skid register is empty whenever data arrives. It
  // is never issued while an older op of the same set may still write it.
  assign waiting = {2'd0, d_valid_reg} + {2'd0, d2_valid_reg} + {2'd0, c_valid_reg} +
      {2'd0, skid_valid_reg} - {2'd0, c_move};
  assign room = waiting <= 3'd1;
  assign hazard = (d_valid_reg && d_op_reg[OF_SET+:SET_W] == pick_set) ||
      (d2_valid_reg && d2_op_reg[OF_SET+:SET_W] == pick_set) ||
      (skid_valid_reg && skid_op_reg[OF_SET+:SET_W] == pick_set) ||
      (c_valid_reg && c_op_reg[OF_SET+:SET_W] == pick_set) ||
      (f_valid_reg && f_set_reg == pick_set && !(f_done && !fin_mac_write_reg));

  // A table command counts the learns queued or being pushed when it arrives, and waits until
  // that many have been picked, so it never overtakes a learn that reached the bank first.
  assign learns_ahead = csr_seen_reg ? learns_ahead_reg :
      lq_count + {{LEARN_Q_ADDR_W{1'b0}}, learn_valid && learn_ready};
  assign csr_go = csr_valid && csr_seen_reg && (learns_ahead_reg == {(LEARN_Q_ADDR_W + 1) {1'b0}});

  always @(posedge clk) begin
    if (rst) begin
      csr_seen_reg     <= 1'b0;
      learns_ahead_reg <= {(LEARN_Q_ADDR_W + 1) {1'b0}};
    end else begin
      csr_seen_reg     <= csr_valid && !pick_csr;
      learns_ahead_reg <= learns_ahead - {{LEARN_Q_ADDR_W{1'b0}}, pick_learn};
    end
  end

  // request pick, table access first, then the sweep, then learns
  assign pick_set = csr_go ? csr_set : (sweep_valid ? sweep_set : lq_data[`ALK_LEARN_W+:SET_W]);
  assign start_ok = enable && !init_valid && !lk_en && !f_write && room && !hazard;
  assign pick_csr = start_ok && csr_go;
  assign pick_sweep = start_ok && !csr_go && sweep_valid;
  assign pick_learn = start_ok && !csr_go && !sweep_valid && lq_valid;
  assign pick_any = pick_csr || pick_sweep || pick_learn;

  assign csr_ready = pick_csr;
  assign sweep_ready = pick_sweep;
  assign lq_ready = pick_learn;

  always @(*) begin
    pick_op = {OP_W{1'b0}};
    pick_op[OF_SET+:SET_W] = pick_set;
    pick_op[OF_OP+:`ALK_TBL_OP_W] = csr_op;
    pick_op[OF_WAY+:2] = csr_way;
    if (csr_go) begin
      pick_op[OF_KIND+:2] = KIND_CSR;
      pick_op[OF_MAC+:48] = csr_entry[`ALK_MACE_MAC];
      pick_op[OF_VID+:12] = csr_entry[`ALK_MACE_VID];
      pick_op[OF_MASK+:16] = csr_entry[`ALK_MACE_MASK];
      pick_op[OF_STATIC] = csr_entry[`ALK_MACE_STATIC];
      pick_op[OF_VALID] = csr_entry[`ALK_MACE_VALID];
      pick_op[OF_ACTIVE] = csr_entry[`ALK_MACE_ACTIVE];
    end else begin
      pick_op[OF_KIND+:2] = sweep_valid ? KIND_SWEEP : KIND_LEARN;
      pick_op[OF_MAC+:48] = lq_data[`ALK_LEARN_MAC];
      pick_op[OF_VID+:12] = lq_data[`ALK_LEARN_VID];
      pick_op[OF_MASK+:16] = 16'd1 << lq_data[`ALK_LEARN_PORT];
      pick_op[OF_VALID] = 1'b1;
      pick_op[OF_ACTIVE] = 1'b1;
    end
  end

  // bank port, lookups first
  assign ram_en = init_valid || lk_en || pick_any || f_write;
  assign ram_we = init_valid || f_write;
  assign ram_addr = init_valid ? init_set : (lk_en ? lk_set : (f_write ? f_set_reg : pick_set));
  assign ram_wdata = init_valid ? {WORD_W{1'b0}} : (fin_word_reg & ~{
      {ENTRY_W{remove_final[3]}},
      {ENTRY_W{remove_final[2]}},
      {ENTRY_W{remove_final[1]}},
      {ENTRY_W{remove_final[0]}}
  });

  // registered in front of the macros, whose address nets are too wide to drive in one cycle
  alk_ram_sp #(
      .DEPTH    (SETS),
      .WIDTH    (WORD_W),
      .ADDR_W   (SET_W),
      .INPUT_REG(1)
  ) u_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(rd_word)
  );

  // activity bits
  assign act_wr_valid = init_valid || (f_done && fin_act_write_reg);
  assign act_wr_set   = init_valid ? init_set : f_set_reg;
  assign act_wr_bits  = init_valid ? 4'd0 : fin_act_bits_reg;
  assign act_wr_mask  = init_valid ? 4'hF : (fin_act_mask_reg & ~keep_final);

  alk_fdb_activity #(
      .SETS (SETS),
      .SET_W(SET_W)
  ) u_activity (
      .clk        (clk),
      .rst        (rst),
      .rd_set     (d2_op_reg[OF_SET+:SET_W]),
      .rd_bits    (act_rd_bits),
      .wr_valid   (act_wr_valid),
      .wr_set     (act_wr_set),
      .wr_bits    (act_wr_bits),
      .wr_mask    (act_wr_mask),
      .hit_a_valid(hit_a_valid),
      .hit_a_set  (hit_a_set),
      .hit_a_way  (hit_a_way),
      .hit_b_valid(hit_b_valid),
      .hit_b_set  (hit_b_set),
      .hit_b_way  (hit_b_way)
  );

  // Keys are compared as the read data arrives, so the compare step starts from flops.
  reg [3:0] arrive_match;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the key and valid bits of an arriving entry are compared
  reg [ENTRY_W-1:0] arrive_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  integer a;

  always @(*) begin
    for (a = 0; a < 4; a = a + 1) begin
      arrive_entry = rd_word[a*ENTRY_W+:ENTRY_W];
      arrive_match[a] = arrive_entry[`ALK_MACE_VALID] &&
          (arrive_entry[`ALK_MACE_MAC] == d2_op_reg[OF_MAC+:48]) &&
          (arrive_entry[`ALK_MACE_VID] == d2_op_reg[OF_VID+:12]);
    end
  end

  // compare step
  wire [              1:0] c_kind;
  wire                     cmp_mac_write;
  wire [       WORD_W-1:0] cmp_word;
  wire                     cmp_act_write;
  wire [              3:0] cmp_act_bits;
  wire [              3:0] cmp_act_mask;
  wire                     cmp_learn;
  wire                     cmp_drop;
  wire [              3:0] cmp_remove;
  wire [`ALK_TBL_ST_W-1:0] cmp_status;
  wire [              1:0] cmp_way;
  wire [        ENTRY_W:0] cmp_entry;

  assign c_kind = c_op_reg[OF_KIND+:2];

  alk_fdb_decide #(
      .KIND_LEARN(KIND_LEARN),
      .KIND_SWEEP(KIND_SWEEP),
      .KIND_CSR  (KIND_CSR)
  ) u_decide (
      .kind        (c_kind),
      .op          (c_op_reg[OF_OP+:`ALK_TBL_OP_W]),
      .way         (c_op_reg[OF_WAY+:2]),
      .mac         (c_op_reg[OF_MAC+:48]),
      .vid         (c_op_reg[OF_VID+:12]),
      .mask        (c_op_reg[OF_MASK+:16]),
      .entry_static(c_op_reg[OF_STATIC]),
      .entry_valid (c_op_reg[OF_VALID]),
      .entry_active(c_op_reg[OF_ACTIVE]),
      .word        (word_reg),
      .match       (match_reg),
      .act         (act_reg),
      .mac_write   (cmp_mac_write),
      .write_word  (cmp_word),
      .act_write   (cmp_act_write),
      .act_bits    (cmp_act_bits),
      .act_mask    (cmp_act_mask),
      .learn_event (cmp_learn),
      .drop_event  (cmp_drop),
      .remove      (cmp_remove),
      .status      (cmp_status),
      .way_out     (cmp_way),
      .entry_out   (cmp_entry)
  );

  // op steps
  always @(posedge clk) begin
    if (rst) begin
      d_valid_reg <= 1'b0;
      d2_valid_reg <= 1'b0;
      skid_valid_reg <= 1'b0;
      c_valid_reg <= 1'b0;
      f_valid_reg <= 1'b0;
    end else begin
      d_valid_reg  <= pick_any;
      d2_valid_reg <= d_valid_reg;
      if (c_take) begin
        c_valid_reg    <= skid_valid_reg || d2_valid_reg;
        skid_valid_reg <= 1'b0;
      end else begin
        skid_valid_reg <= skid_valid_reg || d2_valid_reg;
      end
      if (c_move) begin
        f_valid_reg <= 1'b1;
      end else if (f_done) begin
        f_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (pick_any) begin
      d_op_reg <= pick_op;
    end
    if (d_valid_reg) begin
      d2_op_reg <= d_op_reg;
    end
    if (c_take && skid_valid_reg) begin
      c_op_reg  <= skid_op_reg;
      word_reg  <= skid_word_reg;
      act_reg   <= skid_act_reg;
      match_reg <= skid_match_reg;
    end else if (c_take && d2_valid_reg) begin
      c_op_reg  <= d2_op_reg;
      word_reg  <= rd_word;
      act_reg   <= act_rd_bits;
      match_reg <= arrive_match;
    end
    if (d2_valid_reg && !c_take) begin
      skid_op_reg    <= d2_op_reg;
      skid_word_reg  <= rd_word;
      skid_act_reg   <= act_rd_bits;
      skid_match_reg <= arrive_match;
    end
    if (c_move) begin
      f_kind_reg <= c_kind;
      f_set_reg <= c_op_reg[OF_SET+:SET_W];
      fin_mac_write_reg <= cmp_mac_write;
      fin_word_reg <= cmp_word;
      fin_act_write_reg <= cmp_act_write;
      fin_act_bits_reg <= cmp_act_bits;
      fin_act_mask_reg <= cmp_act_mask;
      fin_learn_reg <= cmp_learn;
      fin_drop_reg <= cmp_drop;
      fin_remove_reg <= (c_kind == KIND_SWEEP) ? cmp_remove : 4'd0;
      fin_status_reg <= cmp_status;
      fin_way_reg <= cmp_way;
      fin_entry_reg <= cmp_entry;
    end
  end

  // An aging visit removes or clears only ways that no lookup has hit since its activity read.
  // Hits that reach the activity bits after that read are gathered as the op moves on. Lookups
  // still in flight when the visit writes back are found by key, a cycle ahead, against the word
  // of the op that can finish next.
  function automatic [3:0] hit_ways;
    input [SET_W-1:0] set;
    begin
      hit_ways = ((hit_a_valid && hit_a_set == set) ? (4'd1 << hit_a_way) : 4'd0) |
          ((hit_b_valid && hit_b_set == set) ? (4'd1 << hit_b_way) : 4'd0);
    end
  endfunction

  assign keep_on_f = f_valid_reg && !f_done;

  alk_fdb_keep #(
      .SET_W(SET_W),
      .KEYS (8)
  ) u_keep (
      .word        (keep_on_f ? fin_word_reg : word_reg),
      .set         (keep_on_f ? f_set_reg : c_op_reg[OF_SET+:SET_W]),
      .flight_valid(flight_valid),
      .flight_set  (flight_set),
      .flight_key  (flight_key),
      .keep        (flight_keep)
  );

  always @(posedge clk) begin
    if (pick_any) begin
      d_keep_reg <= 4'd0;
    end
    if (d_valid_reg) begin
      d2_keep_reg <= d_keep_reg | hit_ways(d_op_reg[OF_SET+:SET_W]);
    end
    if (c_take && skid_valid_reg) begin
      c_keep_reg <= skid_keep_reg | hit_ways(skid_op_reg[OF_SET+:SET_W]);
    end else if (c_take && d2_valid_reg) begin
      c_keep_reg <= d2_keep_reg | hit_ways(d2_op_reg[OF_SET+:SET_W]);
    end else if (c_valid_reg) begin
      c_keep_reg <= c_keep_reg | hit_ways(c_op_reg[OF_SET+:SET_W]);
    end
    if (d2_valid_reg && !c_take) begin
      skid_keep_reg <= d2_keep_reg | hit_ways(d2_op_reg[OF_SET+:SET_W]);
    end else if (skid_valid_reg) begin
      skid_keep_reg <= skid_keep_reg | hit_ways(skid_op_reg[OF_SET+:SET_W]);
    end
    if (c_move) begin
      f_keep_reg <= c_keep_reg | hit_ways(c_op_reg[OF_SET+:SET_W]) | flight_keep;
    end else if (keep_on_f) begin
      f_keep_reg <= f_keep_reg | hit_ways(f_set_reg) | flight_keep;
    end
  end

  assign keep_final   = (f_kind_reg == KIND_SWEEP) ? f_keep_reg : 4'd0;
  assign remove_final = fin_remove_reg & ~keep_final;

  // completion and events
  always @(posedge clk) begin
    if (rst) begin
      csr_done <= 1'b0;
      learn_pend_reg <= 1'b0;
      drop_pend_reg <= 1'b0;
      age_count_reg <= 3'd0;
    end else begin
      csr_done <= f_done && (f_kind_reg == KIND_CSR);
      if (f_done) begin
        learn_pend_reg <= fin_learn_reg;
        drop_pend_reg <= fin_drop_reg;
        age_count_reg  <= {2'd0, remove_final[0]} + {2'd0, remove_final[1]} +
            {2'd0, remove_final[2]} + {2'd0, remove_final[3]};
      end else begin
        if (evt_learn_ack) begin
          learn_pend_reg <= 1'b0;
        end
        if (evt_drop_ack) begin
          drop_pend_reg <= 1'b0;
        end
        if (evt_age_ack && age_count_reg != 3'd0) begin
          age_count_reg <= age_count_reg - 3'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (f_done && f_kind_reg == KIND_CSR) begin
      csr_status <= fin_status_reg;
      csr_way_out <= fin_way_reg;
      csr_entry_out <= fin_entry_reg;
    end
  end

  assign evt_learn_pending = learn_pend_reg;
  assign evt_drop_pending  = drop_pend_reg;
  assign evt_age_pending   = age_count_reg != 3'd0;

endmodule
