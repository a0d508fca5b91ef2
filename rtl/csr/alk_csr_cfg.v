`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_cfg #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire [                              NUM_PORTS-1:0] mac_clk,
    input  wire [                              NUM_PORTS-1:0] port_rst_core,
    input  wire [                              NUM_PORTS-1:0] port_rst_mac,
    input  wire                                               wr_port,
    input  wire                                               wr_class,
    input  wire                                               wr_obuf_min,
    input  wire [                                        6:0] wr_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // words as the write leaves them, read at the register fields only
    input  wire [                                16*8*32-1:0] wr_port_image,
    input  wire [                                  40*32-1:0] wr_class_image,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [                                16*8*32-1:0] port_image,
    output wire [                                  40*32-1:0] class_image,
    output wire [                NUM_PORTS*`ALK_MACCFG_W-1:0] mac_cfg,
    output wire [                           NUM_PORTS*12-1:0] cfg_default_vid,
    output wire [                            NUM_PORTS*3-1:0] cfg_default_pcp,
    output wire [                   NUM_PORTS*`ALK_LEN_W-1:0] cfg_max_len,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_min,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_max,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xoff,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xon,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_min,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_max,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xoff,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xon,
    output wire [                    `ALK_NUM_CLASSES*10-1:0] cfg_obuf_min
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam MACCFG_USED = 10;
  localparam [31:0] RST_MAC_CFG_WORD = `ALK_CSR_RST_MAC_CFG;

  // reset values of the ibuf and obuf limits
  localparam [10:0] RST_CELL_MIN = 11'd32;
  localparam [10:0] RST_CELL_MAX = 11'd1024;
  localparam [10:0] RST_CELL_XOFF = 11'd256;
  localparam [10:0] RST_CELL_XON = 11'd128;
  localparam [11:0] RST_DESC_MIN = 12'd64;
  localparam [11:0] RST_DESC_MAX = 12'd2048;
  localparam [11:0] RST_DESC_XOFF = 12'd224;
  localparam [11:0] RST_DESC_XON = 12'd96;
  localparam [9:0] RST_OBUF_MIN = 10'd32;

  reg     [             N*12-1:0] vid_reg;
  reg     [              N*3-1:0] pcp_reg;
  reg     [     N*`ALK_LEN_W-1:0] max_len_reg;
  reg     [N*NC*`ALK_CLASS_W-1:0] pcp_map_reg;
  reg     [    N*MACCFG_USED-1:0] mac_cfg_reg;
  reg     [                N-1:0] mac_pending_reg;
  reg     [                N-1:0] port_rst_seen_reg;
  reg     [            NC*11-1:0] cell_min_reg;
  reg     [            NC*11-1:0] cell_max_reg;
  reg     [            NC*11-1:0] cell_xoff_reg;
  reg     [            NC*11-1:0] cell_xon_reg;
  reg     [            NC*12-1:0] desc_min_reg;
  reg     [            NC*12-1:0] desc_max_reg;
  reg     [            NC*12-1:0] desc_xoff_reg;
  reg     [            NC*12-1:0] desc_xon_reg;
  reg     [            NC*10-1:0] obuf_min_reg;
  wire    [                N-1:0] mac_ready;
  wire    [                  3:0] wr_port_index;

  integer                         p;
  integer                         c;
  genvar g;

  // port blocks start at word 0x40, so the port is the word bits above the block with the top one flipped
  assign wr_port_index = {~wr_word[6], wr_word[5:3]};

  // per-port registers and the mac configuration resend
  always @(posedge clk) begin
    if (rst) begin
      for (p = 0; p < N; p = p + 1) begin
        vid_reg[p*12+:12]                               <= 12'd1;
        pcp_reg[p*3+:3]                                 <= 3'd0;
        max_len_reg[p*`ALK_LEN_W+:`ALK_LEN_W]           <= `ALK_MAX_FRAME;
        pcp_map_reg[p*NC*`ALK_CLASS_W+:NC*`ALK_CLASS_W] <= `ALK_CSR_RST_PCP_MAP;
        mac_cfg_reg[p*MACCFG_USED+:MACCFG_USED]         <= RST_MAC_CFG_WORD[MACCFG_USED-1:0];
      end
      mac_pending_reg   <= {N{1'b1}};
      port_rst_seen_reg <= {N{1'b1}};
    end else begin
      port_rst_seen_reg <= port_rst_core;
      for (p = 0; p < N; p = p + 1) begin
        if (mac_pending_reg[p] && mac_ready[p]) begin
          mac_pending_reg[p] <= 1'b0;
        end
        // the bundle is sent again each time the port leaves reset
        if (port_rst_seen_reg[p] && !port_rst_core[p]) begin
          mac_pending_reg[p] <= 1'b1;
        end
        if (wr_port && wr_port_index == p[3:0]) begin
          case ({
            wr_word[2:0], 2'b00
          })
            `ALK_CSR_PORT_VLAN: begin
              vid_reg[p*12+:12] <= wr_port_image[(p*8+0)*32+:12];
              pcp_reg[p*3+:3]   <= wr_port_image[(p*8+0)*32+12+:3];
            end
            `ALK_CSR_PORT_MAX_LEN: begin
              max_len_reg[p*`ALK_LEN_W+:`ALK_LEN_W] <= wr_port_image[(p*8+1)*32+:`ALK_LEN_W];
            end
            `ALK_CSR_PORT_PCP_MAP: begin
              pcp_map_reg[p*NC*`ALK_CLASS_W+:NC*`ALK_CLASS_W] <=
                  wr_port_image[(p*8+2)*32+:NC*`ALK_CLASS_W];
            end
            `ALK_CSR_PORT_MAC_CFG: begin
              mac_cfg_reg[p*MACCFG_USED+:MACCFG_USED] <= wr_port_image[(p*8+3)*32+:MACCFG_USED];
              mac_pending_reg[p] <= 1'b1;
            end
            default: begin
            end
          endcase
        end
      end
    end
  end

  // per-class registers
  always @(posedge clk) begin
    if (rst) begin
      for (c = 0; c < NC; c = c + 1) begin
        cell_min_reg[c*11+:11]  <= RST_CELL_MIN;
        cell_max_reg[c*11+:11]  <= RST_CELL_MAX;
        cell_xoff_reg[c*11+:11] <= RST_CELL_XOFF;
        cell_xon_reg[c*11+:11]  <= RST_CELL_XON;
        desc_min_reg[c*12+:12]  <= RST_DESC_MIN;
        desc_max_reg[c*12+:12]  <= RST_DESC_MAX;
        desc_xoff_reg[c*12+:12] <= RST_DESC_XOFF;
        desc_xon_reg[c*12+:12]  <= RST_DESC_XON;
        obuf_min_reg[c*10+:10]  <= RST_OBUF_MIN;
      end
    end else begin
      for (c = 0; c < NC; c = c + 1) begin
        if (wr_class && wr_word[4:2] == c[2:0]) begin
          case ({
            wr_word[1:0], 2'b00
          })
            `ALK_CSR_CLASS_CELLS: begin
              cell_min_reg[c*11+:11] <= wr_class_image[(c*4+0)*32+:11];
              cell_max_reg[c*11+:11] <= wr_class_image[(c*4+0)*32+16+:11];
            end
            `ALK_CSR_CLASS_CELL_PFC: begin
              cell_xoff_reg[c*11+:11] <= wr_class_image[(c*4+1)*32+:11];
              cell_xon_reg[c*11+:11]  <= wr_class_image[(c*4+1)*32+16+:11];
            end
            `ALK_CSR_CLASS_DESCS: begin
              desc_min_reg[c*12+:12] <= wr_class_image[(c*4+2)*32+:12];
              desc_max_reg[c*12+:12] <= wr_class_image[(c*4+2)*32+16+:12];
            end
            default: begin
              desc_xoff_reg[c*12+:12] <= wr_class_image[(c*4+3)*32+:12];
              desc_xon_reg[c*12+:12]  <= wr_class_image[(c*4+3)*32+16+:12];
            end
          endcase
        end
        if (wr_obuf_min && wr_word[2:0] == c[2:0]) begin
          obuf_min_reg[c*10+:10] <= wr_class_image[(32+c)*32+:10];
        end
      end
    end
  end

  // register image words
  generate
    for (g = 0; g < 16; g = g + 1) begin : g_port_image
      if (g < N) begin : g_used
        assign port_image[(g*8+0)*32+:32] = {17'd0, pcp_reg[g*3+:3], vid_reg[g*12+:12]};
        assign port_image[(g*8+1)*32+:32] = {21'd0, max_len_reg[g*`ALK_LEN_W+:`ALK_LEN_W]};
        assign port_image[(g*8+2)*32+:32] = {8'd0, pcp_map_reg[g*NC*`ALK_CLASS_W+:NC*`ALK_CLASS_W]};
        assign port_image[(g*8+3)*32+:32] = {22'd0, mac_cfg_reg[g*MACCFG_USED+:MACCFG_USED]};
        assign port_image[(g*8+4)*32+:32] = {
          30'd0, port_rst_core[g], mac_pending_reg[g] || !mac_ready[g]
        };
        assign port_image[(g*8+5)*32+:3*32] = {(3 * 32) {1'b0}};
      end else begin : g_unused
        assign port_image[(g*8)*32+:8*32] = {(8 * 32) {1'b0}};
      end
    end

    for (g = 0; g < NC; g = g + 1) begin : g_class_image
      assign class_image[(g*4+0)*32+:32] = {
        5'd0, cell_max_reg[g*11+:11], 5'd0, cell_min_reg[g*11+:11]
      };
      assign class_image[(g*4+1)*32+:32] = {
        5'd0, cell_xon_reg[g*11+:11], 5'd0, cell_xoff_reg[g*11+:11]
      };
      assign class_image[(g*4+2)*32+:32] = {
        4'd0, desc_max_reg[g*12+:12], 4'd0, desc_min_reg[g*12+:12]
      };
      assign class_image[(g*4+3)*32+:32] = {
        4'd0, desc_xon_reg[g*12+:12], 4'd0, desc_xoff_reg[g*12+:12]
      };
      assign class_image[(32+g)*32+:32] = {22'd0, obuf_min_reg[g*10+:10]};
    end
  endgenerate

  // mac configuration bundles, one per port
  generate
    for (g = 0; g < N; g = g + 1) begin : g_mac
      // bit 31 of every sent bundle is set and the reset value has it clear, so the mac side
      // can tell a delivered configuration from the reset default.
      /* verilator lint_off UNUSEDSIGNAL */
      wire mac_arrived;
      /* verilator lint_on UNUSEDSIGNAL */

      alk_cdc_bundle #(
          .WIDTH      (`ALK_MACCFG_W),
          .RESET_VALUE(`ALK_CSR_RST_MAC_CFG)
      ) u_mac_cfg (
          .src_clk(clk),
          .src_rst(port_rst_core[g]),
          .src_valid(mac_pending_reg[g]),
          .src_ready(mac_ready[g]),
          .src_data({
            1'b1,
            {(`ALK_MACCFG_W - MACCFG_USED - 1) {1'b0}},
            mac_cfg_reg[g*MACCFG_USED+:MACCFG_USED]
          }),
          .dst_clk(mac_clk[g]),
          .dst_rst(port_rst_mac[g]),
          .dst_valid(mac_arrived),
          .dst_data(mac_cfg[g*`ALK_MACCFG_W+:`ALK_MACCFG_W])
      );
    end
  endgenerate

  assign cfg_default_vid = vid_reg;
  assign cfg_default_pcp = pcp_reg;
  assign cfg_max_len     = max_len_reg;
  assign cfg_pcp_map     = pcp_map_reg;
  assign cfg_cell_min    = cell_min_reg;
  assign cfg_cell_max    = cell_max_reg;
  assign cfg_cell_xoff   = cell_xoff_reg;
  assign cfg_cell_xon    = cell_xon_reg;
  assign cfg_desc_min    = desc_min_reg;
  assign cfg_desc_max    = desc_max_reg;
  assign cfg_desc_xoff   = desc_xoff_reg;
  assign cfg_desc_xon    = desc_xon_reg;
  assign cfg_obuf_min    = obuf_min_reg;

endmodule
