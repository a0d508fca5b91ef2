`include "alk_defs.vh"

module alk_ibuf_free #(
    parameter CELLS  = 1024,
    parameter CELL_W = 10,
    parameter CNT_W  = 6
) (
    input  wire                   clk,
    input  wire                   rst,
    input  wire [`ALK_SLOT_W-1:0] slot_phase,
    output wire                   init_done,
    output wire                   alloc_valid,
    output wire [     CELL_W-1:0] alloc_cell,
    input  wire                   alloc_take,
    input  wire                   chain_we,
    input  wire [     CELL_W-1:0] chain_waddr,
    input  wire [     CELL_W-1:0] chain_wdata,
    input  wire                   free_valid,
    output wire                   free_ready,
    input  wire [     CELL_W-1:0] free_first,
    input  wire [     CELL_W-1:0] free_last,
    input  wire [      CNT_W-1:0] free_cells,
    output wire [            2:0] free_count,
    input  wire                   next_ren,
    input  wire [     CELL_W-1:0] next_raddr,
    output wire [     CELL_W-1:0] next_rdata
);

  localparam REQ_W = 2 * CELL_W + CNT_W;
  localparam [`ALK_SLOT_W-1:0] PHASE_NEXT = 3'd7;
  localparam [CELL_W:0] ALL_CELLS = CELLS;
  localparam integer LAST_CELL_I = CELLS - 1;
  localparam [CELL_W-1:0] LAST_CELL = LAST_CELL_I[CELL_W-1:0];

  reg               sweep_reg;
  reg               done_reg;
  reg  [CELL_W-1:0] sweep_addr_reg;
  reg  [CELL_W-1:0] head_reg;
  reg  [CELL_W-1:0] tail_reg;
  reg  [  CELL_W:0] count_reg;
  reg               pop_wait_reg;
  reg  [  CELL_W:0] used_reg;

  wire              req_valid;
  wire [ REQ_W-1:0] req_data;
  wire [CELL_W-1:0] req_first;
  wire [CELL_W-1:0] req_last;
  wire [ CNT_W-1:0] req_cells;
  wire              append;
  wire              spare_ready;
  wire              pop_direct;
  wire              pop_read;
  wire              pop;
  wire [CELL_W-1:0] head_now;
  wire              link_we;
  wire [CELL_W-1:0] link_waddr;
  wire [CELL_W-1:0] link_wdata;
  wire              link_ren;
  wire [CELL_W-1:0] link_raddr;
  wire [CELL_W-1:0] link_rdata;
  // the levels are read by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       2:0] spare_level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  CELL_W:0] count_add;
  wire [  CELL_W:0] used_add;

  assign init_done = done_reg;

  // chains waiting to be freed
  alk_fifo #(
      .WIDTH (REQ_W),
      .ADDR_W(2)
  ) u_requests (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(free_valid),
      .wr_ready(free_ready),
      .wr_data ({free_cells, free_last, free_first}),
      .rd_valid(req_valid),
      .rd_ready(append),
      .rd_data (req_data),
      .count   (free_count)
  );

  assign req_first = req_data[CELL_W-1:0];
  assign req_last  = req_data[2*CELL_W-1:CELL_W];
  assign req_cells = req_data[REQ_W-1:2*CELL_W];

  // A whole chain joins the tail in one link write. Chain links from the
  // receive side win the write port because they cannot wait. They are
  // registered first, so the choice does not wait for the receive logic.
  reg              chain_we_reg;
  reg [CELL_W-1:0] chain_waddr_reg;
  reg [CELL_W-1:0] chain_wdata_reg;

  always @(posedge clk) begin
    if (rst) begin
      chain_we_reg <= 1'b0;
    end else begin
      chain_we_reg <= chain_we;
    end
  end

  always @(posedge clk) begin
    chain_waddr_reg <= chain_waddr;
    chain_wdata_reg <= chain_wdata;
  end

  assign append = done_reg && req_valid && !chain_we_reg;

  // popped cells wait here for the receive side
  alk_fifo #(
      .WIDTH (CELL_W),
      .ADDR_W(2)
  ) u_spare (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(pop),
      .wr_ready(spare_ready),
      .wr_data (head_reg),
      .rd_valid(alloc_valid),
      .rd_ready(alloc_take),
      .rd_data (alloc_cell),
      .count   (spare_level)
  );

  // The head moves only once the link read returns, so a pop waits for the
  // previous one. The read port belongs to the grant at phase 7.
  assign pop_direct = done_reg && spare_ready && !pop_wait_reg && !append &&
      (count_reg == {{CELL_W{1'b0}}, 1'b1});
  assign pop_read = done_reg && spare_ready && !pop_wait_reg && (slot_phase != PHASE_NEXT) &&
      (count_reg > {{CELL_W{1'b0}}, 1'b1});
  assign pop = pop_direct || pop_read;
  assign head_now = pop_wait_reg ? link_rdata : head_reg;

  // link RAM ports
  assign link_we    = !done_reg ? sweep_reg : (chain_we_reg || (append && (count_reg != {(CELL_W + 1) {1'b0}})));
  assign link_waddr = !done_reg ? sweep_addr_reg : (chain_we_reg ? chain_waddr_reg : tail_reg);
  assign link_wdata = !done_reg ? (sweep_addr_reg + 1'b1) : (chain_we_reg ? chain_wdata_reg : req_first);
  assign link_ren = next_ren || pop_read;
  assign link_raddr = next_ren ? next_raddr : head_reg;
  assign next_rdata = link_rdata;

  alk_ram_1r1w #(
      .DEPTH (CELLS),
      .WIDTH (CELL_W),
      .ADDR_W(CELL_W)
  ) u_link (
      .clk  (clk),
      .ren  (link_ren),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .wen  (link_we),
      .waddr(link_waddr),
      .wdata(link_wdata)
  );

  // list state
  assign count_add = append ? {{(CELL_W + 1 - CNT_W) {1'b0}}, req_cells} : {(CELL_W + 1) {1'b0}};
  assign used_add  = alloc_take ? {{CELL_W{1'b0}}, 1'b1} : {(CELL_W + 1) {1'b0}};

  // The count has a copy of the done flag of its own, and its step leaves the flag out, because
  // the count changes only once the sweep is done. The flag itself drives the link ports and
  // the request queue, a load too wide for the count's add.
  (* keep *)reg             count_done_reg;
  wire            count_append;
  wire            count_pop;
  wire [CELL_W:0] count_step;

  assign count_append = req_valid && !chain_we_reg;
  assign count_pop = spare_ready && !pop_wait_reg &&
      ((!count_append && (count_reg == {{CELL_W{1'b0}}, 1'b1})) ||
       ((slot_phase != PHASE_NEXT) && (count_reg > {{CELL_W{1'b0}}, 1'b1})));
  assign count_step = count_reg + (count_append ? {{(CELL_W + 1 - CNT_W) {1'b0}}, req_cells} :
      {(CELL_W + 1) {1'b0}}) - {{CELL_W{1'b0}}, count_pop};

  always @(posedge clk) begin
    if (rst) begin
      count_done_reg <= 1'b0;
      count_reg      <= {(CELL_W + 1) {1'b0}};
    end else if (!count_done_reg) begin
      if (sweep_addr_reg == LAST_CELL) begin
        count_done_reg <= 1'b1;
        count_reg      <= ALL_CELLS;
      end
    end else begin
      count_reg <= count_step;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      sweep_reg      <= 1'b1;
      done_reg       <= 1'b0;
      sweep_addr_reg <= {CELL_W{1'b0}};
      head_reg       <= {CELL_W{1'b0}};
      tail_reg       <= {CELL_W{1'b0}};
      pop_wait_reg   <= 1'b0;
      used_reg       <= {(CELL_W + 1) {1'b0}};
    end else if (!done_reg) begin
      sweep_addr_reg <= sweep_addr_reg + 1'b1;
      if (sweep_addr_reg == LAST_CELL) begin
        sweep_reg <= 1'b0;
        done_reg  <= 1'b1;
        head_reg  <= {CELL_W{1'b0}};
        tail_reg  <= LAST_CELL;
      end
    end else begin
      pop_wait_reg <= pop_read;
      used_reg     <= used_reg + used_add - count_add;
      if (append) begin
        tail_reg <= req_last;
      end
      if (append && (count_reg == {(CELL_W + 1) {1'b0}})) begin
        head_reg <= req_first;
      end else if (pop_wait_reg) begin
        head_reg <= head_now;
      end
    end
  end

endmodule
