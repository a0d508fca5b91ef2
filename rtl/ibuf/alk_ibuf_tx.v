`include "alk_defs.vh"

module alk_ibuf_tx #(
    parameter PORT_ID = 0,
    parameter CELL_W  = 10,
    parameter M1_W    = 5
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire [ `ALK_SLOT_W-1:0] slot_phase,
    input  wire                    send_valid,
    input  wire [      CELL_W-1:0] send_cell,
    input  wire                    send_first,
    input  wire                    send_last,
    input  wire [`ALK_CLASS_W-1:0] send_class,
    input  wire [  `ALK_LEN_W-1:0] send_len,
    input  wire                    send_de,
    input  wire                    send_ptp,
    input  wire [      CELL_W-1:0] send_chain_first,
    input  wire [      CELL_W-1:0] send_chain_last,
    input  wire [        M1_W-1:0] send_cells_m1,
    output wire                    ram_ren,
    output wire [        CELL_W:0] ram_raddr,
    input  wire [           255:0] ram_rdata,
    output wire                    m_cell_valid,
    output wire                    m_cell_first,
    output wire [ `ALK_DATA_W-1:0] m_cell_data,
    output wire [   `ALK_CH_W-1:0] m_cell_hdr,
    output wire                    done_valid,
    output wire [`ALK_CLASS_W-1:0] done_class,
    output wire [      CELL_W-1:0] done_first,
    output wire [      CELL_W-1:0] done_last,
    output wire [        M1_W-1:0] done_cells_m1
);

  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam HW = `ALK_CH_W;
  localparam DW = `ALK_DATA_W;
  localparam GRANT_W = CELL_W + 2 + CW;
  localparam INFO_W = GRANT_W + LW + 2 + 2 * CELL_W + M1_W;
  localparam [`ALK_SLOT_W-1:0] PHASE_LOAD = 3'd0;
  localparam [`ALK_SLOT_W-1:0] PHASE_DESC = 3'd1;
  localparam [`ALK_SLOT_W-1:0] PHASE_WORD1 = 3'd1;
  localparam [`ALK_SLOT_W-1:0] PHASE_DONE = 3'd2;
  localparam [`ALK_SLOT_W-1:0] PHASE_WORD0 = 3'd5;
  localparam [`ALK_SLOT_W-1:0] PHASE_BEAT0 = 3'd6;
  localparam integer PORT_ID_I = PORT_ID;
  localparam [`ALK_PORT_W-1:0] SRC = PORT_ID_I[`ALK_PORT_W-1:0];

  // two cells in flight: one being read, one being sent
  reg               fetch_valid_reg;
  reg  [INFO_W-1:0] fetch_reg;
  reg               send_valid_reg;
  reg  [INFO_W-1:0] send_reg;

  reg               out_valid_reg;
  reg               out_first_reg;
  reg  [    DW-1:0] out_data_reg;
  reg  [    HW-1:0] out_hdr_reg;

  wire [INFO_W-1:0] info_in;
  wire [CELL_W-1:0] fetch_cell;
  wire [CELL_W-1:0] send_cell_now;
  wire              first;
  wire              last;
  wire [    CW-1:0] class_now;
  wire [    LW-1:0] len;
  wire              de;
  wire              ptp;
  wire [       1:0] lane;
  reg  [    HW-1:0] hdr;

  assign info_in = {
    send_cells_m1,
    send_chain_last,
    send_chain_first,
    send_ptp,
    send_de,
    send_len,
    send_class,
    send_last,
    send_first,
    send_cell
  };

  assign fetch_cell = fetch_reg[CELL_W-1:0];
  assign send_cell_now = send_reg[CELL_W-1:0];
  assign first = send_reg[CELL_W];
  assign last = send_reg[CELL_W+1];
  assign class_now = send_reg[CELL_W+2+:CW];
  assign len = send_reg[CELL_W+2+CW+:LW];
  assign de = send_reg[CELL_W+2+CW+LW];
  assign ptp = send_reg[CELL_W+3+CW+LW];
  assign done_first = send_reg[CELL_W+4+CW+LW+:CELL_W];
  assign done_last = send_reg[2*CELL_W+4+CW+LW+:CELL_W];
  assign done_cells_m1 = send_reg[INFO_W-1-:M1_W];
  assign done_class = class_now;

  always @(posedge clk) begin
    if (rst) begin
      fetch_valid_reg <= 1'b0;
      send_valid_reg  <= 1'b0;
    end else begin
      if (slot_phase == PHASE_LOAD) begin
        fetch_valid_reg <= send_valid;
      end
      if (slot_phase == PHASE_WORD0) begin
        send_valid_reg <= fetch_valid_reg;
      end
    end
  end

  always @(posedge clk) begin
    // the descriptor fields follow the rest of the grant by a cycle
    if (slot_phase == PHASE_LOAD) begin
      fetch_reg[GRANT_W-1:0] <= info_in[GRANT_W-1:0];
    end
    if (slot_phase == PHASE_DESC) begin
      fetch_reg[INFO_W-1:GRANT_W] <= info_in[INFO_W-1:GRANT_W];
    end
    if (slot_phase == PHASE_WORD0) begin
      send_reg <= fetch_reg;
    end
  end

  // cell RAM reads at phases 5 and 1
  assign ram_ren = ((slot_phase == PHASE_WORD0) && fetch_valid_reg) ||
      ((slot_phase == PHASE_WORD1) && send_valid_reg);
  assign ram_raddr = (slot_phase == PHASE_WORD0) ? {fetch_cell, 1'b0} : {send_cell_now, 1'b1};

  // The read data register holds each word until the next read, so beat b
  // is taken straight from it in the cycle before it leaves.
  assign lane = slot_phase[1:0] + 2'd2;

  always @(*) begin
    hdr                = {HW{1'b0}};
    hdr[`ALK_CH_FIRST] = first;
    hdr[`ALK_CH_LAST]  = last;
    hdr[`ALK_CH_SRC]   = SRC;
    hdr[`ALK_CH_CLASS] = class_now;
    hdr[`ALK_CH_LEN]   = len;
    hdr[`ALK_CH_PTP]   = ptp;
    hdr[`ALK_CH_DE]    = de;
  end

  always @(posedge clk) begin
    if (rst) begin
      out_valid_reg <= 1'b0;
      out_first_reg <= 1'b0;
    end else begin
      out_valid_reg <= send_valid_reg;
      out_first_reg <= send_valid_reg && (slot_phase == PHASE_BEAT0);
    end
  end

  always @(posedge clk) begin
    out_data_reg <= ram_rdata[lane*DW+:DW];
    out_hdr_reg  <= (slot_phase == PHASE_BEAT0) ? hdr : {HW{1'b0}};
  end

  assign m_cell_valid = out_valid_reg;
  assign m_cell_first = out_first_reg;
  assign m_cell_data  = out_data_reg;
  assign m_cell_hdr   = out_hdr_reg;

  // copy finished once its last word has been read
  assign done_valid   = send_valid_reg && last && (slot_phase == PHASE_DONE);

endmodule
