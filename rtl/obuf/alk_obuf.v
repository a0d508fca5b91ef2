`include "alk_defs.vh"

module alk_obuf #(
    parameter NUM_PORTS = 16,
    parameter NUM_CELLS = 512
) (
    input  wire                                   clk,
    input  wire                                   rst,
    input  wire                                   port_rst,
    input  wire [                `ALK_SLOT_W-1:0] slot_phase,
    input  wire                                   s_cell_valid,
    input  wire                                   s_cell_first,
    input  wire [                `ALK_DATA_W-1:0] s_cell_data,
    input  wire [                  `ALK_CH_W-1:0] s_cell_hdr,
    output wire [           `ALK_NUM_CLASSES-1:0] ready,
    input  wire                                   s_fetch_valid,
    output wire                                   s_fetch_ready,
    input  wire [               `ALK_CLASS_W-1:0] s_fetch_class,
    input  wire                                   s_fetch_channel,
    input  wire                                   s_commit_valid,
    input  wire [               `ALK_CLASS_W-1:0] s_commit_class,
    input  wire                                   s_commit_channel,
    input  wire                                   s_flush_valid,
    input  wire                                   s_flush_channel,
    input  wire [                            1:0] s_flush_frames,
    output wire                                   m_tx_valid,
    input  wire [                            1:0] m_tx_ready,
    output wire                                   m_tx_channel,
    output wire [                `ALK_DATA_W-1:0] m_tx_data,
    output wire [                `ALK_KEEP_W-1:0] m_tx_keep,
    output wire                                   m_tx_last,
    output wire [                 `ALK_TXU_W-1:0] m_tx_user,
    output wire [           `ALK_NUM_CLASSES-1:0] head_valid,
    output wire [`ALK_NUM_CLASSES*`ALK_LEN_W-1:0] head_len,
    output wire [                            3:0] head_count,
    input  wire [        `ALK_NUM_CLASSES*10-1:0] cfg_class_min,
    output wire                                   evt_discard,
    output wire [               `ALK_CLASS_W-1:0] evt_discard_class,
    output wire                                   init_done
);

  // reset stages
  wire rst_local;
  wire port_rst_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  alk_reset_stage u_port_reset_stage (
      .clk    (clk),
      .rst_in (port_rst),
      .rst_out(port_rst_local)
  );

  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam DW = `ALK_DATA_W;
  localparam WORD_W = 4 * DW;

  localparam CELL_AW = $clog2(NUM_CELLS);
  localparam COUNT_W = CELL_AW + 1;
  localparam [COUNT_W-1:0] ALL_CELLS = NUM_CELLS;

  // the first beat of a cell comes one crossbar stage after the ibuf drives it, which is
  // ALK_L_IBUF cycles after the grant at phase 7, and every step below counts from that beat
  localparam integer CELL_DELAY = 7 + `ALK_L_IBUF + `ALK_L_XBAR;
  localparam [`ALK_SLOT_W-1:0] CELL_PHASE = CELL_DELAY[`ALK_SLOT_W-1:0];

  localparam [`ALK_SLOT_W-1:0] K_ARRIVE = 3'd0;
  localparam [`ALK_SLOT_W-1:0] K_WORD0 = 3'd3;
  localparam [`ALK_SLOT_W-1:0] K_WORD1 = 3'd7;

  // new frames stay discarded this long after the forced ready ends, to cover first
  // cells granted on the forced ready that are still in the ibuf and crossbar
  localparam [5:0] TAIL_CYCLES = 6'd32;

  // local phase, registered from the scheduler's phase one cycle ahead
  reg [`ALK_SLOT_W-1:0] k;

  always @(posedge clk) begin
    if (rst_local) begin
      k <= -CELL_PHASE;
    end else begin
      k <= slot_phase + 1'b1 - CELL_PHASE;
    end
  end

  // init sweep
  reg [COUNT_W-1:0] sweep_reg;
  reg               init_done_reg;

  always @(posedge clk) begin
    if (rst_local) begin
      sweep_reg     <= {COUNT_W{1'b0}};
      init_done_reg <= 1'b0;
    end else if (!init_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == ALL_CELLS) begin
        init_done_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_done_reg;

  // port reset and discard mode
  reg        force_reg;
  reg  [5:0] tail_reg;
  reg        discard_slot_reg;
  wire       any_frames;

  wire       force_ready = port_rst_local || force_reg;
  wire       discard_new = force_ready || (tail_reg != 6'd0);

  always @(posedge clk) begin
    if (rst_local) begin
      force_reg        <= 1'b0;
      tail_reg         <= 6'd0;
      discard_slot_reg <= 1'b0;
    end else begin
      force_reg <= port_rst_local || (force_reg && (any_frames || discard_slot_reg == 1'b0));
      if (force_ready) begin
        tail_reg <= TAIL_CYCLES;
      end else if (tail_reg != 6'd0) begin
        tail_reg <= tail_reg - 1'b1;
      end
      if (k == 3'd7) begin
        discard_slot_reg <= discard_new;
      end
    end
  end

  // reassembly
  wire               cell_start;
  wire               cell_drop;
  wire               link_step;
  wire               link_first;
  wire [CELL_AW-1:0] link_cell;
  wire [CELL_AW-1:0] link_tail;
  wire               reserve_now;
  wire [     CW-1:0] reserve_class;
  wire [        5:0] reserve_cells;
  wire               enqueue;
  wire               drop_free;
  wire               drop_unstored;
  wire [     CW-1:0] complete_class;
  wire [CELL_AW-1:0] complete_head;
  wire [CELL_AW-1:0] complete_tail;
  wire [     LW-1:0] complete_len;
  wire               complete_ptp;
  wire [        5:0] complete_cells;
  reg  [CELL_AW-1:0] free_head_reg;
  reg  [COUNT_W-1:0] free_count_reg;

  alk_obuf_reasm #(
      .NUM_PORTS(NUM_PORTS),
      .CELL_AW  (CELL_AW)
  ) u_reasm (
      .clk           (clk),
      .rst           (rst_local),
      .init_done     (init_done_reg),
      .discard_slot  (discard_slot_reg),
      .s_cell_valid  (s_cell_valid),
      .s_cell_first  (s_cell_first),
      .s_cell_hdr    (s_cell_hdr),
      .free_head     (free_head_reg),
      .cell_start    (cell_start),
      .cell_drop     (cell_drop),
      .link_step     (link_step),
      .link_first    (link_first),
      .link_cell     (link_cell),
      .link_tail     (link_tail),
      .reserve_now   (reserve_now),
      .reserve_class (reserve_class),
      .reserve_cells (reserve_cells),
      .enqueue       (enqueue),
      .drop_free     (drop_free),
      .drop_unstored (drop_unstored),
      .complete_class(complete_class),
      .complete_head (complete_head),
      .complete_tail (complete_tail),
      .complete_len  (complete_len),
      .complete_ptp  (complete_ptp),
      .complete_cells(complete_cells)
  );

  // class queues and space
  wire [        1:0] egress_busy;
  wire [   2*CW-1:0] egress_busy_class;
  wire               egress_done;
  wire               egress_done_channel;
  wire [     CW-1:0] egress_done_class;
  wire               egress_link_ren;
  wire [CELL_AW-1:0] egress_link_raddr;
  wire [CELL_AW-1:0] link_rdata;
  wire               link_ren;
  wire [CELL_AW-1:0] link_raddr;
  wire               append_valid;
  wire [CELL_AW-1:0] append_addr;
  wire               release_now;
  wire [CELL_AW-1:0] release_head;
  wire [CELL_AW-1:0] release_tail;
  wire [COUNT_W-1:0] release_cells;
  wire               fetch_fire;
  wire [CELL_AW-1:0] fetch_cell;
  wire [     LW-1:0] fetch_len;
  wire               fetch_ptp;

  alk_obuf_queue #(
      .NUM_CELLS(NUM_CELLS),
      .CELL_AW  (CELL_AW),
      .COUNT_W  (COUNT_W)
  ) u_queue (
      .clk                (clk),
      .rst                (rst_local),
      .port_rst           (port_rst_local),
      .k                  (k),
      .init_done          (init_done_reg),
      .discard_slot       (discard_slot_reg),
      .force_ready        (force_ready),
      .cfg_class_min      (cfg_class_min),
      .s_fetch_valid      (s_fetch_valid),
      .s_fetch_ready      (s_fetch_ready),
      .s_fetch_class      (s_fetch_class),
      .s_fetch_channel    (s_fetch_channel),
      .s_commit_valid     (s_commit_valid),
      .s_commit_class     (s_commit_class),
      .s_commit_channel   (s_commit_channel),
      .s_flush_valid      (s_flush_valid),
      .s_flush_channel    (s_flush_channel),
      .s_flush_frames     (s_flush_frames),
      .reserve_now        (reserve_now),
      .reserve_class      (reserve_class),
      .reserve_cells      (reserve_cells),
      .enqueue            (enqueue),
      .drop_free          (drop_free),
      .drop_unstored      (drop_unstored),
      .complete_class     (complete_class),
      .complete_head      (complete_head),
      .complete_tail      (complete_tail),
      .complete_len       (complete_len),
      .complete_ptp       (complete_ptp),
      .complete_cells     (complete_cells),
      .egress_busy        (egress_busy),
      .egress_busy_class  (egress_busy_class),
      .egress_done        (egress_done),
      .egress_done_channel(egress_done_channel),
      .egress_done_class  (egress_done_class),
      .egress_link_ren    (egress_link_ren),
      .egress_link_raddr  (egress_link_raddr),
      .free_head          (free_head_reg),
      .link_rdata         (link_rdata),
      .link_ren           (link_ren),
      .link_raddr         (link_raddr),
      .append_valid       (append_valid),
      .append_addr        (append_addr),
      .release_now        (release_now),
      .release_head       (release_head),
      .release_tail       (release_tail),
      .release_cells      (release_cells),
      .fetch_fire         (fetch_fire),
      .fetch_cell         (fetch_cell),
      .fetch_len          (fetch_len),
      .fetch_ptp          (fetch_ptp),
      .any_frames         (any_frames),
      .ready              (ready),
      .head_valid         (head_valid),
      .head_len           (head_len),
      .head_count         (head_count),
      .evt_discard        (evt_discard),
      .evt_discard_class  (evt_discard_class)
  );

  // link RAM, one read and one write per cycle on a fixed phase pattern; the reads are chosen in
  // the class queues, and writes are registered, one cycle after the step that makes them
  reg               link_wen;
  reg [CELL_AW-1:0] link_waddr;
  reg [CELL_AW-1:0] link_wdata;

  always @(*) begin
    link_wen   = 1'b0;
    link_waddr = sweep_reg[CELL_AW-1:0];
    link_wdata = sweep_reg[CELL_AW-1:0] + 1'b1;
    if (!init_done_reg) begin
      link_wen = (sweep_reg != ALL_CELLS);
    end else if (link_step && !link_first) begin
      link_wen   = 1'b1;
      link_waddr = link_tail;
      link_wdata = link_cell;
    end else if (append_valid) begin
      link_wen   = 1'b1;
      link_waddr = append_addr;
      link_wdata = complete_head;
    end else if (drop_free) begin
      link_wen   = 1'b1;
      link_waddr = complete_tail;
      link_wdata = free_head_reg;
    end else if (release_now) begin
      link_wen   = 1'b1;
      link_waddr = release_tail;
      link_wdata = free_head_reg;
    end
  end

  reg               link_wen_reg;
  reg [CELL_AW-1:0] link_waddr_reg;
  reg [CELL_AW-1:0] link_wdata_reg;

  always @(posedge clk) begin
    if (rst_local) begin
      link_wen_reg   <= 1'b0;
      link_waddr_reg <= {CELL_AW{1'b0}};
      link_wdata_reg <= {CELL_AW{1'b0}};
    end else begin
      link_wen_reg   <= link_wen;
      link_waddr_reg <= link_waddr;
      link_wdata_reg <= link_wdata;
    end
  end

  alk_ram_1r1w #(
      .DEPTH (NUM_CELLS),
      .WIDTH (CELL_AW),
      .ADDR_W(CELL_AW)
  ) u_link_ram (
      .clk  (clk),
      .ren  (link_ren),
      .raddr(link_raddr),
      .rdata(link_rdata),
      .wen  (link_wen_reg),
      .waddr(link_waddr_reg),
      .wdata(link_wdata_reg)
  );

  // free list
  always @(posedge clk) begin
    if (rst_local) begin
      free_head_reg  <= {CELL_AW{1'b0}};
      free_count_reg <= {COUNT_W{1'b0}};
    end else if (!init_done_reg) begin
      free_head_reg  <= {CELL_AW{1'b0}};
      free_count_reg <= ALL_CELLS;
    end else if (link_step) begin
      free_head_reg  <= link_rdata;
      free_count_reg <= free_count_reg - 1'b1;
    end else if (drop_free) begin
      free_head_reg  <= complete_head;
      free_count_reg <= free_count_reg + {4'd0, complete_cells};
    end else if (release_now) begin
      free_head_reg  <= release_head;
      free_count_reg <= free_count_reg + release_cells;
    end
  end

  // cell RAM, two word writes and two word reads per slot
  wire egress_ram_ren;
  wire [CELL_AW:0] egress_ram_raddr;
  wire [WORD_W-1:0] cell_rdata;
  reg [DW-1:0] beat_hold_reg[0:2];
  reg [CELL_AW-1:0] write_cell_reg;
  reg write_store_reg;

  wire word_write = write_store_reg && (k == K_WORD0 || k == K_WORD1);

  always @(posedge clk) begin
    if (rst_local) begin
      write_store_reg <= 1'b0;
      write_cell_reg  <= {CELL_AW{1'b0}};
    end else if (k == K_ARRIVE) begin
      write_store_reg <= cell_start && !cell_drop;
      write_cell_reg  <= free_head_reg;
    end
  end

  always @(posedge clk) begin
    if (s_cell_valid && k[1:0] != 2'd3) begin
      beat_hold_reg[k[1:0]] <= s_cell_data;
    end
  end

  alk_ram_sp #(
      .DEPTH (2 * NUM_CELLS),
      .WIDTH (WORD_W),
      .ADDR_W(CELL_AW + 1)
  ) u_cell_ram (
      .clk  (clk),
      .en   (word_write || egress_ram_ren),
      .we   (word_write),
      .addr (word_write ? {write_cell_reg, k[2]} : egress_ram_raddr),
      .wdata({s_cell_data, beat_hold_reg[2], beat_hold_reg[1], beat_hold_reg[0]}),
      .rdata(cell_rdata)
  );

  // egress
  alk_obuf_egress #(
      .CELL_AW(CELL_AW)
  ) u_egress (
      .clk          (clk),
      .rst          (rst_local),
      .port_rst     (port_rst_local),
      .phase        (k),
      .start_valid  (fetch_fire),
      .start_channel(s_fetch_channel),
      .start_class  (s_fetch_class),
      .start_cell   (fetch_cell),
      .start_len    (fetch_len),
      .start_ptp    (fetch_ptp),
      .busy         (egress_busy),
      .busy_class   (egress_busy_class),
      .ram_ren      (egress_ram_ren),
      .ram_raddr    (egress_ram_raddr),
      .ram_rdata    (cell_rdata),
      .link_ren     (egress_link_ren),
      .link_raddr   (egress_link_raddr),
      .link_rdata   (link_rdata),
      .done_valid   (egress_done),
      .done_class   (egress_done_class),
      .done_channel (egress_done_channel),
      .m_tx_valid   (m_tx_valid),
      .m_tx_ready   (m_tx_ready),
      .m_tx_channel (m_tx_channel),
      .m_tx_data    (m_tx_data),
      .m_tx_keep    (m_tx_keep),
      .m_tx_last    (m_tx_last),
      .m_tx_user    (m_tx_user)
  );

endmodule
