`include "alk_defs.vh"

module alk_obuf_reasm #(
    parameter NUM_PORTS = 16,
    parameter CELL_AW   = 9
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    init_done,
    input  wire                    discard_slot,
    input  wire                    s_cell_valid,
    input  wire                    s_cell_first,
    // drop eligibility and the spare header bits have no use past the fabric
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ALK_CH_W-1:0] s_cell_hdr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     CELL_AW-1:0] free_head,
    output wire                    cell_start,
    output wire                    cell_drop,
    output wire                    link_step,
    output wire                    link_first,
    output wire [     CELL_AW-1:0] link_cell,
    output wire [     CELL_AW-1:0] link_tail,
    output wire                    reserve_now,
    output wire [`ALK_CLASS_W-1:0] reserve_class,
    output wire [             5:0] reserve_cells,
    output wire                    enqueue,
    output wire                    drop_free,
    output wire                    drop_unstored,
    output wire [`ALK_CLASS_W-1:0] complete_class,
    output wire [     CELL_AW-1:0] complete_head,
    output wire [     CELL_AW-1:0] complete_tail,
    output wire [  `ALK_LEN_W-1:0] complete_len,
    output wire                    complete_ptp,
    output wire [             5:0] complete_cells
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;

  localparam SRC_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam CTX_AW = SRC_W + CW;
  localparam NUM_CTX = NUM_PORTS * NC;

  // context entry {head, tail, len, ptp}
  localparam CTX_W = 2 * CELL_AW + LW + 1;

  // arrival, first beat of a cell
  wire                   hdr_first = s_cell_hdr[`ALK_CH_FIRST];
  wire                   hdr_last = s_cell_hdr[`ALK_CH_LAST];
  // source numbers above the build's port count never occur
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ALK_PORT_W-1:0] hdr_src = s_cell_hdr[`ALK_CH_SRC];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [         CW-1:0] hdr_class = s_cell_hdr[`ALK_CH_CLASS];
  wire [         LW-1:0] hdr_len = s_cell_hdr[`ALK_CH_LEN];
  wire                   hdr_ptp = s_cell_hdr[`ALK_CH_PTP];
  wire [     CTX_AW-1:0] hdr_ctx = {hdr_src[SRC_W-1:0], hdr_class};

  reg  [    NUM_CTX-1:0] ctx_drop_reg;

  assign cell_start = s_cell_valid && s_cell_first && init_done;
  assign cell_drop  = hdr_first ? discard_slot : ctx_drop_reg[hdr_ctx];

  reg               a_valid_reg;
  reg               a_store_reg;
  reg               a_first_reg;
  reg               a_last_reg;
  reg [     CW-1:0] a_class_reg;
  reg [ CTX_AW-1:0] a_ctx_reg;
  reg [     LW-1:0] a_len_reg;
  reg [        5:0] a_cells_reg;
  reg               a_ptp_reg;
  reg [CELL_AW-1:0] a_cell_reg;

  always @(posedge clk) begin
    if (rst) begin
      ctx_drop_reg <= {NUM_CTX{1'b0}};
      a_valid_reg  <= 1'b0;
      a_store_reg  <= 1'b0;
      a_first_reg  <= 1'b0;
      a_last_reg   <= 1'b0;
      a_class_reg  <= {CW{1'b0}};
      a_ctx_reg    <= {CTX_AW{1'b0}};
      a_len_reg    <= {LW{1'b0}};
      a_cells_reg  <= 6'd0;
      a_ptp_reg    <= 1'b0;
      a_cell_reg   <= {CELL_AW{1'b0}};
    end else begin
      a_valid_reg <= cell_start;
      if (cell_start) begin
        if (hdr_first) begin
          ctx_drop_reg[hdr_ctx] <= discard_slot;
        end
        a_store_reg <= !cell_drop;
        a_first_reg <= hdr_first;
        a_last_reg  <= hdr_last;
        a_class_reg <= hdr_class;
        a_ctx_reg   <= hdr_ctx;
        a_len_reg   <= hdr_len;
        a_cells_reg <= {1'b0, hdr_len[LW-1:6]} + {5'd0, |hdr_len[5:0]};
        a_ptp_reg   <= hdr_ptp;
        a_cell_reg  <= free_head;
      end
    end
  end

  // context and link for the cell
  wire [  CTX_W-1:0] ctx_rdata;
  wire [CELL_AW-1:0] ctx_head = ctx_rdata[CTX_W-1-:CELL_AW];
  wire [CELL_AW-1:0] ctx_tail = ctx_rdata[CTX_W-1-CELL_AW-:CELL_AW];
  wire [     LW-1:0] ctx_len = ctx_rdata[LW:1];
  wire               ctx_ptp = ctx_rdata[0];

  wire [CELL_AW-1:0] frame_head = a_first_reg ? a_cell_reg : ctx_head;
  wire [     LW-1:0] frame_len = a_first_reg ? a_len_reg : ctx_len;
  wire               frame_ptp = a_first_reg ? a_ptp_reg : ctx_ptp;
  wire [        5:0] frame_cells = {1'b0, frame_len[LW-1:6]} + {5'd0, |frame_len[5:0]};

  assign link_step     = a_valid_reg && a_store_reg;
  assign link_first    = a_first_reg;
  assign link_cell     = a_cell_reg;
  assign link_tail     = ctx_tail;
  assign reserve_now   = link_step && a_first_reg;
  assign reserve_class = a_class_reg;
  assign reserve_cells = a_cells_reg;

  reg               b_valid_reg;
  reg               b_store_reg;
  reg [CELL_AW-1:0] b_head_reg;
  reg [CELL_AW-1:0] b_tail_reg;
  reg [     LW-1:0] b_len_reg;
  reg               b_ptp_reg;
  reg [     CW-1:0] b_class_reg;
  reg [        5:0] b_cells_reg;

  always @(posedge clk) begin
    if (rst) begin
      b_valid_reg <= 1'b0;
      b_store_reg <= 1'b0;
      b_head_reg  <= {CELL_AW{1'b0}};
      b_tail_reg  <= {CELL_AW{1'b0}};
      b_len_reg   <= {LW{1'b0}};
      b_ptp_reg   <= 1'b0;
      b_class_reg <= {CW{1'b0}};
      b_cells_reg <= 6'd0;
    end else begin
      b_valid_reg <= a_valid_reg && a_last_reg;
      if (a_valid_reg && a_last_reg) begin
        b_store_reg <= a_store_reg;
        b_head_reg  <= frame_head;
        b_tail_reg  <= a_cell_reg;
        b_len_reg   <= frame_len;
        b_ptp_reg   <= frame_ptp;
        b_class_reg <= a_class_reg;
        b_cells_reg <= frame_cells;
      end
    end
  end

  // completion: queue the frame, or free it at once in discard mode
  wire drop_free_pending = b_valid_reg && b_store_reg && discard_slot;

  assign enqueue       = b_valid_reg && b_store_reg && !discard_slot;
  assign drop_unstored = b_valid_reg && !b_store_reg;

  reg drop_free_reg;
  always @(posedge clk) begin
    if (rst) begin
      drop_free_reg <= 1'b0;
    end else begin
      drop_free_reg <= drop_free_pending;
    end
  end

  assign drop_free = drop_free_reg;
  assign complete_class = b_class_reg;
  assign complete_head = b_head_reg;
  assign complete_tail = b_tail_reg;
  assign complete_len = b_len_reg;
  assign complete_ptp = b_ptp_reg;
  assign complete_cells = b_cells_reg;

  // context RAM
  alk_ram_1r1w #(
      .DEPTH (NUM_CTX),
      .WIDTH (CTX_W),
      .ADDR_W(CTX_AW)
  ) u_ctx_ram (
      .clk  (clk),
      .ren  (cell_start),
      .raddr(hdr_ctx),
      .rdata(ctx_rdata),
      .wen  (link_step),
      .waddr(a_ctx_reg),
      .wdata({frame_head, a_cell_reg, frame_len, frame_ptp})
  );

endmodule
