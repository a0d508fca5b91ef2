`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_look (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        sweep_active,
    input  wire [  `ALK_SG_GATE_W-1:0] sweep_index,
    input  wire                        write_valid,
    input  wire [  `ALK_SG_GATE_W-1:0] write_gate,
    input  wire [      `ALK_SGT_W-1:0] write_slot,
    input  wire                        look_valid,
    input  wire [  `ALK_SG_GATE_W-1:0] look_gate,
    input  wire [4*`ALK_SG_GATE_W-1:0] look_copies,
    input  wire [                63:0] look_time,
    input  wire [    `ALK_EPOCH_W-1:0] look_epoch,
    output wire [      `ALK_SGS_W-1:0] look_state
);

  localparam GW = `ALK_SG_GATE_W;
  localparam GN = `ALK_SG_GATES;
  localparam SW = `ALK_SG_SLOT_W;
  localparam SN = `ALK_SG_SLOTS;
  localparam EW = `ALK_EPOCH_W;
  localparam SLOT_W = `ALK_SGT_W;
  localparam SGS_W = `ALK_SGS_W;

  // newest slot of every gate
  reg     [SW-1:0] head_reg                                 [0:GN-1];
  wire    [SW-1:0] write_head = head_reg[write_gate] + 1'b1;
  integer          g;

  // Writes are registered before the slot RAMs and the heads alike, with an address copy per slot
  // RAM, to keep the sweep select out of the RAM address nets. A lookup sees the new head and the
  // new slot from the same cycle on.
  reg              write_valid_reg;
  reg     [GW-1:0] write_gate_reg;
  reg     [SW-1:0] write_head_reg;

  always @(posedge clk) begin
    if (rst) begin
      write_valid_reg <= 1'b0;
    end else begin
      write_valid_reg <= write_valid && !sweep_active;
    end
  end

  always @(posedge clk) begin
    write_gate_reg <= write_gate;
    write_head_reg <= write_head;
  end

  always @(posedge clk) begin
    if (rst) begin
      for (g = 0; g < GN; g = g + 1) begin
        head_reg[g] <= {SW{1'b0}};
      end
    end else if (write_valid_reg) begin
      head_reg[write_gate_reg] <= write_head_reg;
    end
  end

  // slots, one RAM each; the sweep opens every gate in every slot
  wire    [SLOT_W-1:0] slot_rdata     [0:SN-1];
  reg     [    SN-1:0] slot_wen_reg;
  reg     [SLOT_W-1:0] slot_wdata_reg;
  integer              s;

  always @(posedge clk) begin
    if (rst) begin
      slot_wen_reg <= {SN{1'b0}};
    end else begin
      for (s = 0; s < SN; s = s + 1) begin
        slot_wen_reg[s] <= sweep_active || (write_valid && (write_head == s[SW-1:0]));
      end
    end
  end

  always @(posedge clk) begin
    slot_wdata_reg <= write_slot;
    if (sweep_active) begin
      slot_wdata_reg                   <= {SLOT_W{1'b0}};
      slot_wdata_reg[64+`ALK_SGS_OPEN] <= 1'b1;
    end
  end

  genvar r;
  generate
    for (r = 0; r < SN; r = r + 1) begin : g_slot
      (* keep *) reg [GW-1:0] waddr_copy_reg;

      always @(posedge clk) begin
        waddr_copy_reg <= sweep_active ? sweep_index : write_gate;
      end

      alk_ram_1r1w #(
          .DEPTH (GN),
          .WIDTH (SLOT_W),
          .ADDR_W(GW)
      ) u_slot (
          .clk  (clk),
          .ren  (look_valid),
          .raddr(look_gate),
          .rdata(slot_rdata[r]),
          .wen  (slot_wen_reg[r]),
          .waddr(waddr_copy_reg),
          .wdata(slot_wdata_reg)
      );
    end
  endgenerate

  `include "alk_psfp_cmp.vh"

  // lookup: the newest slot at or before the stamp
  // The head of the gate is read in two steps, by the low and then the high half of the gate
  // number, from copies of the gate that drive no RAM address.
  localparam GROUPS = GN / 16;

  reg [  63:0] look1_time_reg;
  reg [EW-1:0] look1_epoch_reg;
  reg [SW-1:0] look1_part_reg  [0:GROUPS-1];
  reg [GW-1:4] look1_group_reg;

  always @(posedge clk) begin
    look1_time_reg  <= look_time;
    look1_epoch_reg <= look_epoch;
    look1_group_reg <= look_copies[GW-1:4];
    for (g = 0; g < GROUPS; g = g + 1) begin
      look1_part_reg[g] <= head_reg[{g[GW-5:0], look_copies[(g/4)*GW+:4]}];
    end
  end

  wire    [   SW-1:0] look1_head = look1_part_reg[look1_group_reg];

  // A slot of the stamp's epoch is compared by time. A slot of the next epoch was written ahead
  // by a stepped walk and lies after the stamp, and a slot of any other epoch lies before it.
  reg     [      2:0] look2_cmp_reg                                [0:SN-1];
  reg     [   SN-1:0] look2_same_reg;
  reg     [   SN-1:0] look2_next_reg;
  reg     [SGS_W-1:0] look2_state_reg                              [0:SN-1];

  // The slots in search order, newest first, are decoded to one-hot words as the head is taken,
  // so the head's bits do not fan out into the slot selects of the next stage.
  reg     [   SN-1:0] look2_order_reg                              [0:SN-1];
  reg     [   SN-1:0] look2_default_reg;
  integer             o;

  always @(posedge clk) begin
    for (o = 0; o < SN; o = o + 1) begin
      look2_order_reg[o] <= {{(SN - 1) {1'b0}}, 1'b1} << (look1_head - o[SW-1:0]);
    end
    look2_default_reg <= {{(SN - 1) {1'b0}}, 1'b1} << (look1_head + 1'b1);
    for (s = 0; s < SN; s = s + 1) begin
      look2_cmp_reg[s]   <= half_cmp(look1_time_reg, slot_rdata[s][63:0]);
      look2_same_reg[s]  <= slot_rdata[s][SLOT_W-1-:EW] == look1_epoch_reg;
      look2_next_reg[s]  <= slot_rdata[s][SLOT_W-1-:EW] == look1_epoch_reg + 1'b1;
      look2_state_reg[s] <= slot_rdata[s][64+:SGS_W];
    end
  end

  reg     [SGS_W-1:0] look_pick;
  reg                 look_found;
  reg     [   SN-1:0] look_before;
  reg     [   SN-1:0] look_hot;
  integer             a;

  always @(*) begin
    for (a = 0; a < SN; a = a + 1) begin
      look_before[a] = look2_same_reg[a] ? !less(look2_cmp_reg[a]) : !look2_next_reg[a];
    end

    look_hot   = look2_default_reg;
    look_found = 1'b0;
    for (a = 0; a < SN; a = a + 1) begin
      if (!look_found && ((look2_order_reg[a] & look_before) != {SN{1'b0}})) begin
        look_found = 1'b1;
        look_hot   = look2_order_reg[a];
      end
    end

    look_pick = {SGS_W{1'b0}};
    for (a = 0; a < SN; a = a + 1) begin
      if (look_hot[a]) begin
        look_pick = look_pick | look2_state_reg[a];
      end
    end
  end

  reg [SGS_W-1:0] look3_state_reg;

  always @(posedge clk) begin
    look3_state_reg <= look_pick;
  end

  assign look_state = look3_state_reg;

endmodule
