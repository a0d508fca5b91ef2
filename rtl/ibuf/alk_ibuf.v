`include "alk_defs.vh"

module alk_ibuf #(
    parameter NUM_PORTS = 16,
    parameter PORT_ID   = 0,
    parameter CELLS     = 1024,
    parameter DESCS     = 2048
) (
    input  wire                                  clk,
    input  wire                                  rst,
    input  wire                                  mac_clk,
    input  wire                                  port_rst_mac,
    input  wire [               `ALK_SLOT_W-1:0] slot_phase,
    input  wire                                  s_beat_valid,
    input  wire [               `ALK_DATA_W-1:0] s_beat_data,
    input  wire [               `ALK_KEEP_W-1:0] s_beat_keep,
    input  wire                                  s_beat_last,
    input  wire                                  s_beat_error,
    input  wire                                  s_verdict_valid,
    input  wire [                `ALK_VER_W-1:0] s_verdict_data,
    input  wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] obuf_ready,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input  wire                                  grant_valid,
    input  wire [               `ALK_PORT_W-1:0] grant_out,
    input  wire [              `ALK_CLASS_W-1:0] grant_class,
    output wire                                  m_cell_valid,
    output wire                                  m_cell_first,
    output wire [               `ALK_DATA_W-1:0] m_cell_data,
    output wire [                 `ALK_CH_W-1:0] m_cell_hdr,
    output wire [          `ALK_NUM_CLASSES-1:0] pause_req,
    input  wire [          `ALK_NUM_CLASSES-1:0] cfg_lossless_mask,
    input  wire                                  cfg_pause_mode,
    input  wire [       `ALK_NUM_CLASSES*11-1:0] cfg_cell_min,
    input  wire [       `ALK_NUM_CLASSES*11-1:0] cfg_cell_max,
    input  wire [       `ALK_NUM_CLASSES*11-1:0] cfg_cell_xoff,
    input  wire [       `ALK_NUM_CLASSES*11-1:0] cfg_cell_xon,
    input  wire [       `ALK_NUM_CLASSES*12-1:0] cfg_desc_min,
    input  wire [       `ALK_NUM_CLASSES*12-1:0] cfg_desc_max,
    input  wire [       `ALK_NUM_CLASSES*12-1:0] cfg_desc_xoff,
    input  wire [       `ALK_NUM_CLASSES*12-1:0] cfg_desc_xon,
    input  wire [                          10:0] cfg_de_limit,
    input  wire [                           3:0] cfg_voq_alpha,
    output wire                                  evt_drop,
    output wire [              `ALK_CLASS_W-1:0] evt_drop_class,
    output wire                                  evt_pfc,
    output wire                                  evt_pause,
    output wire                                  init_done
);

  // reset stages
  wire rst_local;
  wire port_rst_mac_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  alk_reset_stage u_mac_reset_stage (
      .clk    (mac_clk),
      .rst_in (port_rst_mac),
      .rst_out(port_rst_mac_local)
  );

  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam CELL_W = $clog2(CELLS);
  localparam DESC_W = $clog2(DESCS);
  localparam CNT_W = 6;
  localparam M1_W = 5;
  localparam TAG_W = 5;
  localparam REC_W = 2 * CELL_W + CNT_W + LW + 3 + TAG_W;
  localparam [`ALK_SLOT_W-1:0] PHASE_WRITE_A = 3'd3;
  localparam [`ALK_SLOT_W-1:0] PHASE_WRITE_B = 3'd7;

  wire              free_init_done;
  wire              voq_init_done;

  // receive side
  wire              alloc_valid;
  wire [CELL_W-1:0] alloc_cell;
  wire              alloc_take;
  wire              chain_we;
  wire [CELL_W-1:0] chain_waddr;
  wire [CELL_W-1:0] chain_wdata;
  wire              stage_valid;
  wire              stage_pop;
  wire [  CELL_W:0] stage_addr;
  wire [     255:0] stage_data;
  wire [ TAG_W-1:0] stage_tag;
  wire              rec_valid;
  wire [ REC_W-1:0] rec_data;

  // free list
  wire              free_valid;
  wire              free_ready;
  wire [       2:0] free_count;
  wire [CELL_W-1:0] free_first;
  wire [CELL_W-1:0] free_last;
  wire [ CNT_W-1:0] free_cells;
  wire              next_ren;
  wire [CELL_W-1:0] next_raddr;
  wire [CELL_W-1:0] next_rdata;

  // verdicts and queues
  wire              enq_valid;
  wire              enq_ready;
  wire [    PW-1:0] enq_out;
  wire [    CW-1:0] enq_class;
  wire [CELL_W-1:0] enq_first;
  wire [CELL_W-1:0] enq_last;
  wire [  M1_W-1:0] enq_cells_m1;
  wire              enq_single;
  wire [    LW-1:0] enq_len;
  wire              enq_de;
  wire              enq_ptp;
  wire [    NC-1:0] xoff;

  // granted cells
  wire              send_valid;
  wire [CELL_W-1:0] send_cell;
  wire              send_first;
  wire              send_last;
  wire [    CW-1:0] send_class;
  wire [    PW-1:0] send_out;
  wire [    LW-1:0] send_len;
  wire              send_de;
  wire              send_ptp;
  wire [CELL_W-1:0] send_chain_first;
  wire [CELL_W-1:0] send_chain_last;
  wire [  M1_W-1:0] send_cells_m1;
  wire              desc_release;
  wire              done_valid;
  wire [    CW-1:0] done_class;
  wire [CELL_W-1:0] done_first;
  wire [CELL_W-1:0] done_last;
  wire [  M1_W-1:0] done_cells_m1;

  // cell RAM
  wire              ram_ren;
  wire [  CELL_W:0] ram_raddr;
  wire [     255:0] ram_rdata;

  reg  [    NC-1:0] pause_req_reg;
  wire [    NC-1:0] xoff_mac;
  reg  [    NC-1:0] xoff_prev_reg;

  // The init flag is registered, and the receive stage takes a copy of its own, because the
  // flag gates the write enables of every flop of that stage.
  (* keep *)reg               init_done_reg;
  (* keep *)reg               rx_enable_reg;

  always @(posedge clk) begin
    if (rst_local) begin
      init_done_reg <= 1'b0;
      rx_enable_reg <= 1'b0;
    end else begin
      init_done_reg <= free_init_done && voq_init_done;
      rx_enable_reg <= free_init_done && voq_init_done;
    end
  end

  assign init_done = init_done_reg;

  alk_ibuf_rx #(
      .CELL_W(CELL_W),
      .TAG_W (TAG_W),
      .REC_W (REC_W)
  ) u_rx (
      .clk         (clk),
      .rst         (rst_local),
      .enable      (rx_enable_reg),
      .s_beat_valid(s_beat_valid),
      .s_beat_data (s_beat_data),
      .s_beat_keep (s_beat_keep),
      .s_beat_last (s_beat_last),
      .s_beat_error(s_beat_error),
      .alloc_valid (alloc_valid),
      .alloc_cell  (alloc_cell),
      .alloc_take  (alloc_take),
      .link_we     (chain_we),
      .link_waddr  (chain_waddr),
      .link_wdata  (chain_wdata),
      .stage_valid (stage_valid),
      .stage_pop   (stage_pop),
      .stage_addr  (stage_addr),
      .stage_data  (stage_data),
      .stage_tag   (stage_tag),
      .rec_valid   (rec_valid),
      .rec_data    (rec_data)
  );

  alk_ibuf_free #(
      .CELLS (CELLS),
      .CELL_W(CELL_W),
      .CNT_W (CNT_W)
  ) u_free (
      .clk        (clk),
      .rst        (rst_local),
      .slot_phase (slot_phase),
      .init_done  (free_init_done),
      .alloc_valid(alloc_valid),
      .alloc_cell (alloc_cell),
      .alloc_take (alloc_take),
      .chain_we   (chain_we),
      .chain_waddr(chain_waddr),
      .chain_wdata(chain_wdata),
      .free_valid (free_valid),
      .free_ready (free_ready),
      .free_first (free_first),
      .free_last  (free_last),
      .free_cells (free_cells),
      .free_count (free_count),
      .next_ren   (next_ren),
      .next_raddr (next_raddr),
      .next_rdata (next_rdata)
  );

  alk_ibuf_admit #(
      .NUM_PORTS(NUM_PORTS),
      .CELLS    (CELLS),
      .DESCS    (DESCS),
      .CELL_W   (CELL_W),
      .DESC_W   (DESC_W),
      .CNT_W    (CNT_W),
      .M1_W     (M1_W),
      .TAG_W    (TAG_W),
      .REC_W    (REC_W)
  ) u_admit (
      .clk              (clk),
      .rst              (rst_local),
      .enable           (init_done),
      .s_verdict_valid  (s_verdict_valid),
      .s_verdict_data   (s_verdict_data),
      .rec_valid        (rec_valid),
      .rec_data         (rec_data),
      .stage_valid      (stage_valid),
      .stage_tag        (stage_tag),
      .enq_valid        (enq_valid),
      .enq_ready        (enq_ready),
      .enq_out          (enq_out),
      .enq_class        (enq_class),
      .enq_first        (enq_first),
      .enq_last         (enq_last),
      .enq_cells_m1     (enq_cells_m1),
      .enq_single       (enq_single),
      .enq_len          (enq_len),
      .enq_de           (enq_de),
      .enq_ptp          (enq_ptp),
      .free_valid       (free_valid),
      .free_ready       (free_ready),
      .free_count       (free_count),
      .free_first       (free_first),
      .free_last        (free_last),
      .free_cells       (free_cells),
      .sent_valid       (send_valid),
      .sent_out         (send_out),
      .sent_class       (send_class),
      .desc_release     (desc_release),
      .done_valid       (done_valid),
      .done_class       (done_class),
      .done_first       (done_first),
      .done_last        (done_last),
      .done_cells_m1    (done_cells_m1),
      .cfg_lossless_mask(cfg_lossless_mask),
      .cfg_pause_mode   (cfg_pause_mode),
      .cfg_cell_min     (cfg_cell_min),
      .cfg_cell_max     (cfg_cell_max),
      .cfg_cell_xoff    (cfg_cell_xoff),
      .cfg_cell_xon     (cfg_cell_xon),
      .cfg_desc_min     (cfg_desc_min),
      .cfg_desc_max     (cfg_desc_max),
      .cfg_desc_xoff    (cfg_desc_xoff),
      .cfg_desc_xon     (cfg_desc_xon),
      .cfg_de_limit     (cfg_de_limit),
      .cfg_voq_alpha    (cfg_voq_alpha),
      .evt_drop         (evt_drop),
      .evt_drop_class   (evt_drop_class),
      .evt_pfc          (evt_pfc),
      .evt_pause        (evt_pause),
      .xoff             (xoff)
  );

  alk_ibuf_voq #(
      .NUM_PORTS(NUM_PORTS),
      .CELL_W   (CELL_W),
      .DESC_W   (DESC_W),
      .DESCS    (DESCS),
      .M1_W     (M1_W)
  ) u_voq (
      .clk             (clk),
      .rst             (rst_local),
      .slot_phase      (slot_phase),
      .init_done       (voq_init_done),
      .obuf_ready      (obuf_ready),
      .elig            (elig),
      .head_first      (head_first),
      .head_last       (head_last),
      .elig_after      (elig_after),
      .grant_valid     (grant_valid),
      .grant_out       (grant_out),
      .grant_class     (grant_class),
      .enq_valid       (enq_valid),
      .enq_ready       (enq_ready),
      .enq_out         (enq_out),
      .enq_class       (enq_class),
      .enq_first       (enq_first),
      .enq_last        (enq_last),
      .enq_cells_m1    (enq_cells_m1),
      .enq_single      (enq_single),
      .enq_len         (enq_len),
      .enq_de          (enq_de),
      .enq_ptp         (enq_ptp),
      .next_ren        (next_ren),
      .next_raddr      (next_raddr),
      .next_rdata      (next_rdata),
      .send_valid      (send_valid),
      .send_cell       (send_cell),
      .send_first      (send_first),
      .send_last       (send_last),
      .send_class      (send_class),
      .send_out        (send_out),
      .send_len        (send_len),
      .send_de         (send_de),
      .send_ptp        (send_ptp),
      .send_chain_first(send_chain_first),
      .send_chain_last (send_chain_last),
      .send_cells_m1   (send_cells_m1),
      .desc_release    (desc_release)
  );

  alk_ibuf_tx #(
      .PORT_ID(PORT_ID),
      .CELL_W (CELL_W),
      .M1_W   (M1_W)
  ) u_tx (
      .clk             (clk),
      .rst             (rst_local),
      .slot_phase      (slot_phase),
      .send_valid      (send_valid),
      .send_cell       (send_cell),
      .send_first      (send_first),
      .send_last       (send_last),
      .send_class      (send_class),
      .send_len        (send_len),
      .send_de         (send_de),
      .send_ptp        (send_ptp),
      .send_chain_first(send_chain_first),
      .send_chain_last (send_chain_last),
      .send_cells_m1   (send_cells_m1),
      .ram_ren         (ram_ren),
      .ram_raddr       (ram_raddr),
      .ram_rdata       (ram_rdata),
      .m_cell_valid    (m_cell_valid),
      .m_cell_first    (m_cell_first),
      .m_cell_data     (m_cell_data),
      .m_cell_hdr      (m_cell_hdr),
      .done_valid      (done_valid),
      .done_class      (done_class),
      .done_first      (done_first),
      .done_last       (done_last),
      .done_cells_m1   (done_cells_m1)
  );

  // cell RAM: writes at phases 3 and 7, reads at 1 and 5
  assign stage_pop = stage_valid && ((slot_phase == PHASE_WRITE_A) || (slot_phase == PHASE_WRITE_B));

  alk_ram_sp #(
      .DEPTH (2 * CELLS),
      .WIDTH (256),
      .ADDR_W(CELL_W + 1)
  ) u_cells (
      .clk  (clk),
      .en   (stage_pop || ram_ren),
      .we   (stage_pop),
      .addr (stage_pop ? stage_addr : ram_raddr),
      .wdata(stage_data),
      .rdata(ram_rdata)
  );

  // flow control requests in the MAC domain
  alk_sync_bit #(
      .WIDTH(NC)
  ) u_pfc_sync (
      .clk(mac_clk),
      .d  (xoff),
      .q  (xoff_mac)
  );

  // A change is taken once it has shown for two cycles, because the bits of one change can leave
  // their synchronizers a cycle apart. The request reads all ones in reset and until the first
  // settled value, so a port reset never lets the partner resume.
  always @(posedge mac_clk) begin
    if (port_rst_mac_local) begin
      xoff_prev_reg <= {NC{1'b1}};
      pause_req_reg <= {NC{1'b1}};
    end else begin
      xoff_prev_reg <= xoff_mac;
      if (xoff_mac == xoff_prev_reg) begin
        pause_req_reg <= xoff_mac;
      end
    end
  end

  assign pause_req = pause_req_reg;

endmodule
