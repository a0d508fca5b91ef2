`include "alk_defs.vh"

module alk_ibuf_voq #(
    parameter NUM_PORTS = 16,
    parameter CELL_W    = 10,
    parameter DESC_W    = 11,
    parameter DESCS     = 2048,
    parameter M1_W      = 5
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire [               `ALK_SLOT_W-1:0] slot_phase,
    output wire                                  init_done,
    input  wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] obuf_ready,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input  wire                                  grant_valid,
    // upper port bits stay zero in builds of fewer than sixteen ports
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `ALK_PORT_W-1:0] grant_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              `ALK_CLASS_W-1:0] grant_class,
    input  wire                                  enq_valid,
    output wire                                  enq_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               `ALK_PORT_W-1:0] enq_out,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [              `ALK_CLASS_W-1:0] enq_class,
    input  wire [                    CELL_W-1:0] enq_first,
    input  wire [                    CELL_W-1:0] enq_last,
    input  wire [                      M1_W-1:0] enq_cells_m1,
    input  wire                                  enq_single,
    input  wire [                `ALK_LEN_W-1:0] enq_len,
    input  wire                                  enq_de,
    input  wire                                  enq_ptp,
    output wire                                  next_ren,
    output wire [                    CELL_W-1:0] next_raddr,
    input  wire [                    CELL_W-1:0] next_rdata,
    output wire                                  send_valid,
    output wire [                    CELL_W-1:0] send_cell,
    output wire                                  send_first,
    output wire                                  send_last,
    output wire [              `ALK_CLASS_W-1:0] send_class,
    output wire [               `ALK_PORT_W-1:0] send_out,
    output wire [                `ALK_LEN_W-1:0] send_len,
    output wire                                  send_de,
    output wire                                  send_ptp,
    output wire [                    CELL_W-1:0] send_chain_first,
    output wire [                    CELL_W-1:0] send_chain_last,
    output wire [                      M1_W-1:0] send_cells_m1,
    output wire                                  desc_release
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam NV = NUM_PORTS * NC;
  localparam OUT_W = (NUM_PORTS > 8) ? 4 : (NUM_PORTS > 4) ? 3 : (NUM_PORTS > 2) ? 2 : 1;
  localparam V_W = OUT_W + CW;
  localparam PAY_W = 2 * CELL_W + M1_W + LW + 2;
  localparam LINK_W = DESC_W + M1_W;
  localparam [`ALK_SLOT_W-1:0] PHASE_GRANT = 3'd7;
  localparam [`ALK_SLOT_W-1:0] PHASE_UPDATE = 3'd0;

  // per VOQ head cache and list pointers
  reg  [    NV-1:0] valid_reg;
  reg  [    NV-1:0] first_reg;
  reg  [    NV-1:0] last_reg;
  reg  [    NV-1:0] more_reg;
  reg  [  M1_W-1:0] rem_reg        [0:NV-1];
  reg  [CELL_W-1:0] cell_reg       [0:NV-1];
  reg  [DESC_W-1:0] head_reg       [0:NV-1];
  reg  [DESC_W-1:0] tail_reg       [0:NV-1];
  reg  [    NV-1:0] ready_reg;

  // grant in progress
  reg               gnt_valid_reg;
  reg               gnt_step_reg;
  reg  [   V_W-1:0] gnt_voq_reg;
  reg  [CELL_W-1:0] gnt_cell_reg;
  reg               gnt_first_reg;
  reg               gnt_last_reg;
  reg               gnt_more_reg;
  reg  [  M1_W-1:0] gnt_rem_reg;
  reg  [DESC_W-1:0] gnt_desc_reg;
  reg  [DESC_W-1:0] gnt_tail_reg;

  // next frame of a VOQ waiting for its first cell number
  reg               load_fetch_reg;
  reg               load_wait_reg;
  reg               load_done_reg;
  reg  [   V_W-1:0] load_voq_reg;
  reg  [DESC_W-1:0] load_desc_reg;

  wire [   V_W-1:0] gnt_voq;
  wire              gnt_now;
  wire [   V_W-1:0] enq_voq;
  wire              enq_now;
  wire              take_valid;
  wire [DESC_W-1:0] take_desc;
  wire              pay_ren;
  wire [DESC_W-1:0] pay_raddr;
  wire [ PAY_W-1:0] pay_rdata;
  wire [ PAY_W-1:0] pay_wdata;
  wire              link_ren;
  wire [LINK_W-1:0] link_rdata;
  wire              link_wen;
  wire [DESC_W-1:0] next_desc;
  wire [  M1_W-1:0] next_cells_m1;
  wire              upd_cont;
  wire              upd_next;
  wire              upd_empty;
  wire              more_next;
  wire [CELL_W-1:0] load_cell;

  assign gnt_voq = {grant_out[OUT_W-1:0], grant_class};
  assign gnt_now = grant_valid && (slot_phase == PHASE_GRANT);
  assign enq_voq = {enq_out[OUT_W-1:0], enq_class};
  assign enq_ready = init_done && take_valid && (slot_phase != PHASE_GRANT) &&
      (slot_phase != PHASE_UPDATE);
  assign enq_now = enq_valid && enq_ready;

  // descriptor numbers
  alk_ibuf_desc_pool #(
      .DESCS (DESCS),
      .DESC_W(DESC_W)
  ) u_pool (
      .clk       (clk),
      .rst       (rst),
      .init_done (init_done),
      .take_valid(take_valid),
      .take_desc (take_desc),
      .take      (enq_now),
      .give      (desc_release),
      .give_desc (gnt_desc_reg)
  );

  // descriptor contents
  assign pay_wdata = {enq_ptp, enq_de, enq_len, enq_cells_m1, enq_last, enq_first};
  assign pay_ren   = gnt_now || load_fetch_reg;
  assign pay_raddr = gnt_now ? head_reg[gnt_voq] : load_desc_reg;

  // The granted head is chosen among 128 queues in the grant cycle, too late to drive the
  // macros as well, so the address is registered in front of them and the descriptor of a
  // grant arrives two cycles after it.
  alk_ram_1r1w #(
      .DEPTH    (DESCS),
      .WIDTH    (PAY_W),
      .ADDR_W   (DESC_W),
      .INPUT_REG(1)
  ) u_payload (
      .clk  (clk),
      .ren  (pay_ren),
      .raddr(pay_raddr),
      .rdata(pay_rdata),
      .wen  (enq_now),
      .waddr(take_desc),
      .wdata(pay_wdata)
  );

  // Descriptor links, each carrying the size of the frame it points to. The link of a grant
  // arrives two cycles after it, as the descriptor does, so the head moves on a cycle after
  // the other updates of the grant.
  assign link_ren = gnt_now && last_reg[gnt_voq];
  assign link_wen = enq_now && valid_reg[enq_voq];

  alk_ram_1r1w #(
      .DEPTH    (DESCS),
      .WIDTH    (LINK_W),
      .ADDR_W   (DESC_W),
      .INPUT_REG(1)
  ) u_link (
      .clk  (clk),
      .ren  (link_ren),
      .raddr(head_reg[gnt_voq]),
      .rdata(link_rdata),
      .wen  (link_wen),
      .waddr(tail_reg[enq_voq]),
      .wdata({enq_cells_m1, take_desc})
  );

  assign next_desc     = link_rdata[DESC_W-1:0];
  assign next_cells_m1 = link_rdata[LINK_W-1:DESC_W];

  // next cell of a frame in flight
  assign next_ren      = gnt_now && !last_reg[gnt_voq];
  assign next_raddr    = cell_reg[gnt_voq];

  // grant snapshot
  always @(posedge clk) begin
    if (rst) begin
      gnt_valid_reg <= 1'b0;
      gnt_step_reg  <= 1'b0;
    end else begin
      gnt_valid_reg <= gnt_now;
      gnt_step_reg  <= gnt_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (gnt_now) begin
      gnt_voq_reg   <= gnt_voq;
      gnt_cell_reg  <= cell_reg[gnt_voq];
      gnt_first_reg <= first_reg[gnt_voq];
      gnt_last_reg  <= last_reg[gnt_voq];
      gnt_more_reg  <= more_reg[gnt_voq];
      gnt_rem_reg   <= rem_reg[gnt_voq];
      gnt_desc_reg  <= head_reg[gnt_voq];
      gnt_tail_reg  <= tail_reg[gnt_voq];
    end
  end

  assign upd_cont  = gnt_valid_reg && !gnt_last_reg;
  assign upd_next  = gnt_step_reg && gnt_last_reg && gnt_more_reg;
  assign upd_empty = gnt_valid_reg && gnt_last_reg && !gnt_more_reg;

  // first cell of the next frame arrives three cycles after the head moves on
  always @(posedge clk) begin
    if (rst) begin
      load_fetch_reg <= 1'b0;
      load_wait_reg  <= 1'b0;
      load_done_reg  <= 1'b0;
    end else begin
      load_fetch_reg <= upd_next;
      load_wait_reg  <= load_fetch_reg;
      load_done_reg  <= load_wait_reg;
    end
  end

  always @(posedge clk) begin
    if (upd_next) begin
      load_voq_reg  <= gnt_voq_reg;
      load_desc_reg <= next_desc;
    end
  end

  assign load_cell = pay_rdata[CELL_W-1:0];

  // More than one descriptor queued, kept instead of comparing head and tail. The tail taken
  // at the grant still holds when the head moves on, as no enqueue comes in between.
  assign more_next = (next_desc != gnt_tail_reg);

  // cache and pointer update per VOQ
  integer v;

  always @(posedge clk) begin
    if (rst) begin
      valid_reg <= {NV{1'b0}};
      first_reg <= {NV{1'b0}};
      last_reg  <= {NV{1'b0}};
      more_reg  <= {NV{1'b0}};
      for (v = 0; v < NV; v = v + 1) begin
        rem_reg[v]  <= {M1_W{1'b0}};
        cell_reg[v] <= {CELL_W{1'b0}};
        head_reg[v] <= {DESC_W{1'b0}};
        tail_reg[v] <= {DESC_W{1'b0}};
      end
    end else begin
      // each queue tests its own valid bit, so no choice among all 128 is on this path
      for (v = 0; v < NV; v = v + 1) begin
        if (enq_now && enq_voq == v[V_W-1:0]) begin
          if (!valid_reg[v]) begin
            valid_reg[v] <= 1'b1;
            first_reg[v] <= 1'b1;
            last_reg[v]  <= enq_single;
            rem_reg[v]   <= enq_cells_m1;
            cell_reg[v]  <= enq_first;
            head_reg[v]  <= take_desc;
          end
          tail_reg[v] <= take_desc;
        end
      end

      if (upd_cont) begin
        first_reg[gnt_voq_reg] <= 1'b0;
        last_reg[gnt_voq_reg]  <= (gnt_rem_reg == {{(M1_W - 1) {1'b0}}, 1'b1});
        rem_reg[gnt_voq_reg]   <= gnt_rem_reg - 1'b1;
        cell_reg[gnt_voq_reg]  <= next_rdata;
      end else if (upd_next) begin
        first_reg[gnt_voq_reg] <= 1'b1;
        last_reg[gnt_voq_reg]  <= (next_cells_m1 == {M1_W{1'b0}});
        rem_reg[gnt_voq_reg]   <= next_cells_m1;
        head_reg[gnt_voq_reg]  <= next_desc;
        more_reg[gnt_voq_reg]  <= more_next;
      end else if (upd_empty) begin
        valid_reg[gnt_voq_reg] <= 1'b0;
      end

      // an enqueue in the cycle the head moves on leaves more than one
      for (v = 0; v < NV; v = v + 1) begin
        if (enq_now && enq_voq == v[V_W-1:0]) begin
          more_reg[v] <= valid_reg[v];
        end
      end

      if (load_done_reg) begin
        cell_reg[load_voq_reg] <= load_cell;
      end
    end
  end

  // eligibility
  always @(posedge clk) begin
    if (rst) begin
      ready_reg <= {NV{1'b0}};
    end else begin
      ready_reg <= obuf_ready;
    end
  end

  genvar e;
  generate
    for (e = 0; e < NV; e = e + 1) begin : g_elig
      assign elig[e]       = valid_reg[e] && (!first_reg[e] || ready_reg[e]);
      assign head_first[e] = valid_reg[e] && first_reg[e];
      assign head_last[e]  = valid_reg[e] && last_reg[e];
      assign elig_after[e] = valid_reg[e] && (!last_reg[e] || (more_reg[e] && ready_reg[e]));
    end
  endgenerate

  // granted cell to the transmit side, the descriptor fields a cycle after send_valid
  assign send_valid       = gnt_valid_reg;
  assign send_cell        = gnt_cell_reg;
  assign send_first       = gnt_first_reg;
  assign send_last        = gnt_last_reg;
  assign send_class       = gnt_voq_reg[CW-1:0];
  assign send_out         = {{(PW - OUT_W) {1'b0}}, gnt_voq_reg[V_W-1:CW]};
  assign send_chain_first = pay_rdata[CELL_W-1:0];
  assign send_chain_last  = pay_rdata[2*CELL_W-1:CELL_W];
  assign send_cells_m1    = pay_rdata[2*CELL_W+M1_W-1:2*CELL_W];
  assign send_len         = pay_rdata[2*CELL_W+M1_W+LW-1:2*CELL_W+M1_W];
  assign send_de          = pay_rdata[PAY_W-2];
  assign send_ptp         = pay_rdata[PAY_W-1];

  // the head descriptor goes back once its last cell is granted
  assign desc_release     = gnt_valid_reg && gnt_last_reg;

endmodule
