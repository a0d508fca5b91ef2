`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk_core,
    input  wire                                               rst_core,
    input  wire                                               init_done,
    input  wire [                              NUM_PORTS-1:0] mac_clk,
    input  wire [                              NUM_PORTS-1:0] port_rst_mac,
    input  wire [                              NUM_PORTS-1:0] port_rst_core,
    input  wire                                               s_axil_awvalid,
    output wire                                               s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // byte offsets within a word and the protection bits are ignored
    input  wire [                                       15:0] s_axil_awaddr,
    input  wire [                                        2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                               s_axil_wvalid,
    output wire                                               s_axil_wready,
    input  wire [                                       31:0] s_axil_wdata,
    input  wire [                                        3:0] s_axil_wstrb,
    output wire                                               s_axil_bvalid,
    input  wire                                               s_axil_bready,
    output wire [                                        1:0] s_axil_bresp,
    input  wire                                               s_axil_arvalid,
    output wire                                               s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                       15:0] s_axil_araddr,
    input  wire [                                        2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                               s_axil_rvalid,
    input  wire                                               s_axil_rready,
    output wire [                                       31:0] s_axil_rdata,
    output wire [                                        1:0] s_axil_rresp,
    output wire                                               irq,
    output wire [                NUM_PORTS*`ALK_MACCFG_W-1:0] mac_cfg,
    output wire [                           NUM_PORTS*12-1:0] cfg_default_vid,
    output wire [                            NUM_PORTS*3-1:0] cfg_default_pcp,
    output wire [                   NUM_PORTS*`ALK_LEN_W-1:0] cfg_max_len,
    output wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    output wire                                               cfg_age_enable,
    output wire [                                       31:0] cfg_age_period,
    output wire [                         `ALK_MAX_PORTS-1:0] cfg_mgmt_mask,
    output wire [                       `ALK_NUM_CLASSES-1:0] cfg_lossless_mask,
    output wire                                               cfg_pause_mode,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_min,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_max,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xoff,
    output wire [                    `ALK_NUM_CLASSES*11-1:0] cfg_cell_xon,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_min,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_max,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xoff,
    output wire [                    `ALK_NUM_CLASSES*12-1:0] cfg_desc_xon,
    output wire [                                       10:0] cfg_de_limit,
    output wire [                                        3:0] cfg_voq_alpha,
    output wire [                    `ALK_NUM_CLASSES*10-1:0] cfg_obuf_min,
    output wire [                            `ALK_INCR_W-1:0] cfg_time_incr,
    output reg                                                time_set_valid,
    output wire [                       `ALK_TIME_FULL_W-1:0] time_set_value,
    input  wire [                       `ALK_TIME_FULL_W-1:0] time_now,
    output reg                                                ts_rd_req,
    output reg  [                            `ALK_PORT_W-1:0] ts_rd_port,
    output reg                                                ts_rd_dir,
    input  wire                                               ts_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the record and its found flag leave the middle bits unused
    input  wire [                        `ALK_TBL_DATA_W-1:0] ts_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                            2*NUM_PORTS-1:0] ts_pending,
    input  wire [                            2*NUM_PORTS-1:0] ts_overflow,
    output wire                                               tbl_cmd_valid,
    output wire [                          `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    output wire [                          `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    output wire [                       `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    output wire [                        `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input  wire                                               fdb_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] fdb_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] fdb_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] fdb_tbl_rdata,
    input  wire                                               psfp_tbl_done,
    input  wire [                          `ALK_TBL_ST_W-1:0] psfp_tbl_status,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] psfp_tbl_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] psfp_tbl_rdata,
    input  wire [                              NUM_PORTS-1:0] verdict_valid,
    input  wire [                   NUM_PORTS*`ALK_VER_W-1:0] verdict_data,
    input  wire [                              NUM_PORTS-1:0] ibuf_evt_drop,
    input  wire [                              NUM_PORTS-1:0] obuf_evt_discard,
    input  wire [                              NUM_PORTS-1:0] commit_valid,
    input  wire                                               fdb_evt_learn,
    input  wire                                               fdb_evt_learn_drop,
    input  wire                                               fdb_evt_age
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam [7:0] NC_BYTE = NC;
  localparam [7:0] N_BYTE = N[7:0];
  localparam [15:0] CNT_GLOBAL_ADDR = `ALK_CSR_CNT_GLOBAL;
  localparam [15:0] TBL_PAGE = `ALK_CSR_TBL_DATA0;

  // register image: 32 global words, 8 per port, 40 per class block, 8 for the table engine
  localparam [7:0] IMG_GLOBAL = 8'd0;
  localparam [7:0] IMG_PORT = 8'd32;
  localparam [7:0] IMG_CLASS = 8'd160;
  localparam [7:0] IMG_TBL = 8'd200;
  localparam [7:0] IMG_ZERO = 8'd208;
  localparam IMG_WORDS = 256;

  // ends of the regions that scale with the build
  localparam [15:0] N_WORD = N[15:0];
  localparam [15:0] PORT_END = `ALK_CSR_PORT_BASE + N_WORD * `ALK_CSR_PORT_STRIDE;
  localparam [15:0] TS_POP_END = `ALK_CSR_TS_POP_BASE + N_WORD * 16'd8;
  localparam [15:0] CNT_END = `ALK_CSR_CNT_BASE + N_WORD * `ALK_CSR_CNT_STRIDE;
  localparam [15:0] CLASS_END = `ALK_CSR_CLASS_BASE + 16'd128;
  localparam [15:0] OBUF_MIN_END = `ALK_CSR_OBUF_MIN_BASE + 16'd32;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  localparam [2:0] RD_IDLE = 3'd0;
  localparam [2:0] RD_SAMPLE = 3'd1;
  localparam [2:0] RD_WAIT = 3'd2;
  localparam [2:0] RD_COUNTER = 3'd3;
  localparam [2:0] RD_TS = 3'd4;
  localparam [2:0] RD_RESP = 3'd5;

  localparam [1:0] SRC_LOCAL = 2'd0;
  localparam [1:0] SRC_COUNTER = 2'd1;
  localparam [1:0] SRC_TS = 2'd2;

  // reset values of the ibuf limits
  localparam [10:0] RST_DE_LIMIT = 11'd768;
  localparam [3:0] RST_VOQ_ALPHA = 4'd1;

  // axi write channel
  reg                         aw_held_reg;
  reg  [                15:0] aw_addr_reg;
  reg                         w_held_reg;
  reg  [                31:0] w_data_reg;
  reg  [                 3:0] w_strb_reg;
  reg                         bvalid_reg;
  reg  [                 1:0] bresp_reg;
  wire                        write_exec;
  wire [                31:0] byte_mask;
  wire [                31:0] wr_old;
  wire [                31:0] wr_value;
  /* verilator lint_off UNUSEDSIGNAL */
  // strobe bits, of which a small build uses fewer
  wire [                31:0] wr_set;
  /* verilator lint_on UNUSEDSIGNAL */

  // axi read channel
  reg  [                 2:0] rd_state_reg;
  reg  [                15:0] ar_addr_reg;
  reg  [                 1:0] rd_source_reg;
  reg  [                31:0] local_rdata_reg;
  reg                         rd_hit_reg;
  reg  [                31:0] rdata_reg;
  reg  [                 1:0] rresp_reg;
  reg  [                31:0] ts_word_reg;

  // registers
  reg                         age_enable_reg;
  reg                         pause_mode_reg;
  reg  [                31:0] scratch_reg;
  reg  [                31:0] age_period_reg;
  reg  [  `ALK_MAX_PORTS-1:0] mgmt_mask_reg;
  reg  [              NC-1:0] lossless_mask_reg;
  reg  [                10:0] de_limit_reg;
  reg  [                 3:0] voq_alpha_reg;
  reg  [                 3:0] irq_enable_reg;
  reg                         irq_tbl_done_reg;
  reg                         irq_tbl_refused_reg;
  reg  [             2*N-1:0] ts_pending_en_reg;
  reg  [             2*N-1:0] ts_overflow_reg;
  reg  [             2*N-1:0] ts_overflow_en_reg;
  reg                         irq_reg;
  reg                         counter_clear_reg;
  reg  [     `ALK_INCR_W-1:0] incr_reg;
  reg  [                31:0] set_frac_reg;
  reg  [                31:0] set_ns_reg;
  reg  [      `ALK_SEC_W-1:0] set_sec_reg;
  reg  [      `ALK_SEC_W-1:0] now_sec_reg;
  reg  [                31:0] now_frac_reg;
  reg  [                31:0] ts_ns_reg;
  reg  [      `ALK_SEC_W-1:0] ts_sec_reg;
  reg  [ `ALK_TBL_DATA_W-1:0] tbl_data_reg;
  reg  [`ALK_TBL_INDEX_W-1:0] tbl_index_reg;
  reg  [   `ALK_TBL_ID_W-1:0] tbl_table_reg;
  reg  [   `ALK_TBL_OP_W-1:0] tbl_op_reg;
  reg                         tbl_done_reg;
  reg  [   `ALK_TBL_ST_W-1:0] tbl_status_reg;
  reg                         tbl_timeout_reg;
  reg  [`ALK_TBL_INDEX_W-1:0] tbl_result_reg;

  // write decode
  wire                        wr_hit;
  wire                        tbl_start;
  wire                        tbl_busy;
  wire                        tbl_finish;
  wire [   `ALK_TBL_ST_W-1:0] tbl_finish_status;
  wire [`ALK_TBL_INDEX_W-1:0] tbl_finish_index;
  wire [ `ALK_TBL_DATA_W-1:0] tbl_finish_rdata;
  wire                        tbl_finish_load;
  wire                        tbl_finish_timeout;

  // read decode
  wire [                31:0] local_rdata;
  reg                         counter_hit;
  reg                         counter_global;
  reg  [                 4:0] counter_index;
  reg                         ts_hit;
  wire                        rd_hit;
  wire                        rd_start;
  wire [                31:0] counter_rdata;
  wire [                 3:0] irq_status;
  wire [    IMG_WORDS*32-1:0] image;
  wire [         16*8*32-1:0] port_image;
  wire [           40*32-1:0] class_image;
  reg  [           32*32-1:0] global_image;

  // address regions
  function in_ports;
    input [15:0] addr;
    begin
      in_ports = (addr >= `ALK_CSR_PORT_BASE) && (addr < PORT_END);
    end
  endfunction

  function in_ts_pop;
    input [15:0] addr;
    begin
      in_ts_pop = (addr >= `ALK_CSR_TS_POP_BASE) && (addr < TS_POP_END);
    end
  endfunction

  function in_classes;
    input [15:0] addr;
    begin
      in_classes = (addr >= `ALK_CSR_CLASS_BASE) && (addr < CLASS_END);
    end
  endfunction

  function in_obuf_min;
    input [15:0] addr;
    begin
      in_obuf_min = (addr >= `ALK_CSR_OBUF_MIN_BASE) && (addr < OBUF_MIN_END);
    end
  endfunction

  function in_counters;
    input [15:0] addr;
    begin
      in_counters = (addr >= `ALK_CSR_CNT_BASE) && (addr < CNT_END);
    end
  endfunction

  // port index of an address inside the port region, which starts at page 8 of 0x20 bytes
  function [3:0] port_of;
    input [3:0] page;
    begin
      port_of = {~page[3], page[2:0]};
    end
  endfunction

  // every mapped address, counters and time stamp pops included
  function mapped;
    input [15:0] addr;
    begin
      if (in_ports(addr)) begin
        mapped = (addr[4:0] <= `ALK_CSR_PORT_STATUS);
      end else if (in_ts_pop(addr) || in_classes(addr) || in_obuf_min(addr)) begin
        mapped = 1'b1;
      end else if (in_counters(addr)) begin
        mapped = (addr[6:0] <= `ALK_CSR_CNT_OBUF_DISC) || addr[6];
      end else begin
        case (addr)
          `ALK_CSR_ID, `ALK_CSR_VERSION, `ALK_CSR_CTRL, `ALK_CSR_SCRATCH, `ALK_CSR_AGE_PERIOD,
          `ALK_CSR_MGMT_MASK, `ALK_CSR_LOSSLESS_MASK, `ALK_CSR_IBUF_SHARED, `ALK_CSR_IRQ_STATUS,
          `ALK_CSR_IRQ_ENABLE, `ALK_CSR_TS_PENDING, `ALK_CSR_TS_PENDING_EN, `ALK_CSR_TS_OVERFLOW,
          `ALK_CSR_TS_OVERFLOW_EN, `ALK_CSR_COUNTER_CTRL, `ALK_CSR_TIME_INCR_FRAC,
          `ALK_CSR_TIME_INCR_NS, `ALK_CSR_TIME_SET_FRAC, `ALK_CSR_TIME_SET_NS,
          `ALK_CSR_TIME_SET_SEC_LO, `ALK_CSR_TIME_SET_SEC_HI, `ALK_CSR_TIME_CTRL,
          `ALK_CSR_TIME_NOW_NS, `ALK_CSR_TIME_NOW_SEC_LO, `ALK_CSR_TIME_NOW_SEC_HI,
          `ALK_CSR_TIME_NOW_FRAC, `ALK_CSR_TS_NS, `ALK_CSR_TS_SEC_LO, `ALK_CSR_TS_SEC_HI,
          `ALK_CSR_TBL_DATA0, `ALK_CSR_TBL_DATA1, `ALK_CSR_TBL_DATA2, `ALK_CSR_TBL_DATA3,
          `ALK_CSR_TBL_INDEX, `ALK_CSR_TBL_CMD, `ALK_CSR_TBL_STATUS, `ALK_CSR_CNT_GLOBAL,
          `ALK_CSR_CNT_GLOBAL + 16'h4, `ALK_CSR_CNT_GLOBAL + 16'h8:
          mapped = 1'b1;
          default: mapped = 1'b0;
        endcase
      end
    end
  endfunction

  // word of the register image that holds an address; counters and pops are read elsewhere
  function [7:0] word_index;
    input [15:0] addr;
    begin
      if (addr < `ALK_CSR_TS_POP_BASE) begin
        word_index = IMG_GLOBAL + {3'd0, addr[6:2]};
      end else if (in_ports(addr)) begin
        word_index = IMG_PORT + {1'b0, port_of(addr[8:5]), addr[4:2]};
      end else if (in_classes(addr) || in_obuf_min(addr)) begin
        word_index = IMG_CLASS + {2'd0, addr[7:2]};
      end else if (addr[15:5] == TBL_PAGE[15:5]) begin
        word_index = IMG_TBL + {5'd0, addr[4:2]};
      end else begin
        word_index = IMG_ZERO;
      end
    end
  endfunction

  // axi write: address and data are taken independently, one write at a time
  assign s_axil_awready = init_done && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = init_done && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign write_exec = aw_held_reg && w_held_reg;
  assign wr_hit = mapped(aw_addr_reg);
  assign byte_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };

  always @(posedge clk_core) begin
    if (rst_core) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      bresp_reg   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_held_reg <= 1'b1;
        aw_addr_reg <= {s_axil_awaddr[15:2], 2'b00};
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_held_reg <= 1'b1;
        w_data_reg <= s_axil_wdata;
        w_strb_reg <= s_axil_wstrb;
      end
      if (write_exec) begin
        aw_held_reg <= 1'b0;
        w_held_reg  <= 1'b0;
        bvalid_reg  <= 1'b1;
        bresp_reg   <= wr_hit ? RESP_OKAY : RESP_SLVERR;
      end else if (bvalid_reg && s_axil_bready) begin
        bvalid_reg <= 1'b0;
      end
    end
  end

  // register image
  assign image[IMG_WORDS*32-1:IMG_ZERO*32] = {((IMG_WORDS - IMG_ZERO) * 32) {1'b0}};

  // global words sit at their word offset
  always @(*) begin
    global_image = {(32 * 32) {1'b0}};
    global_image[(`ALK_CSR_ID>>2)*32+:32] = `ALK_CSR_ID_VALUE;
    global_image[(`ALK_CSR_VERSION>>2)*32+:32] = {16'h0001, NC_BYTE, N_BYTE};
    global_image[(`ALK_CSR_CTRL>>2)*32+:32] = {30'd0, pause_mode_reg, age_enable_reg};
    global_image[(`ALK_CSR_SCRATCH>>2)*32+:32] = scratch_reg;
    global_image[(`ALK_CSR_AGE_PERIOD>>2)*32+:32] = age_period_reg;
    global_image[(`ALK_CSR_MGMT_MASK>>2)*32+:32] = {16'd0, mgmt_mask_reg};
    global_image[(`ALK_CSR_LOSSLESS_MASK>>2)*32+:32] = {24'd0, lossless_mask_reg};
    global_image[(`ALK_CSR_IBUF_SHARED>>2)*32+:32] = {12'd0, voq_alpha_reg, 5'd0, de_limit_reg};
    global_image[(`ALK_CSR_IRQ_STATUS>>2)*32+:32] = {28'd0, irq_status};
    global_image[(`ALK_CSR_IRQ_ENABLE>>2)*32+:32] = {28'd0, irq_enable_reg};
    global_image[(`ALK_CSR_TS_PENDING>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_pending};
    global_image[(`ALK_CSR_TS_PENDING_EN>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_pending_en_reg};
    global_image[(`ALK_CSR_TS_OVERFLOW>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_overflow_reg};
    global_image[(`ALK_CSR_TS_OVERFLOW_EN>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_overflow_en_reg};
    global_image[(`ALK_CSR_TIME_INCR_FRAC>>2)*32+:32] = incr_reg[31:0];
    global_image[(`ALK_CSR_TIME_INCR_NS>>2)*32+:32] = {24'd0, incr_reg[`ALK_INCR_W-1:32]};
    global_image[(`ALK_CSR_TIME_SET_FRAC>>2)*32+:32] = set_frac_reg;
    global_image[(`ALK_CSR_TIME_SET_NS>>2)*32+:32] = set_ns_reg;
    global_image[(`ALK_CSR_TIME_SET_SEC_LO>>2)*32+:32] = set_sec_reg[31:0];
    global_image[(`ALK_CSR_TIME_SET_SEC_HI>>2)*32+:32] = {16'd0, set_sec_reg[`ALK_SEC_W-1:32]};
    global_image[(`ALK_CSR_TIME_NOW_NS>>2)*32+:32] = time_now[63:32];
    global_image[(`ALK_CSR_TIME_NOW_SEC_LO>>2)*32+:32] = now_sec_reg[31:0];
    global_image[(`ALK_CSR_TIME_NOW_SEC_HI>>2)*32+:32] = {16'd0, now_sec_reg[`ALK_SEC_W-1:32]};
    global_image[(`ALK_CSR_TIME_NOW_FRAC>>2)*32+:32] = now_frac_reg;
    global_image[(`ALK_CSR_TS_NS>>2)*32+:32] = ts_ns_reg;
    global_image[(`ALK_CSR_TS_SEC_LO>>2)*32+:32] = ts_sec_reg[31:0];
    global_image[(`ALK_CSR_TS_SEC_HI>>2)*32+:32] = {16'd0, ts_sec_reg[`ALK_SEC_W-1:32]};
  end

  assign image[IMG_GLOBAL*32+:32*32] = global_image;

  assign image[IMG_PORT*32+:16*8*32] = port_image;
  assign image[IMG_CLASS*32+:40*32] = class_image;

  assign image[(IMG_TBL+0)*32+:32] = tbl_data_reg[31:0];
  assign image[(IMG_TBL+1)*32+:32] = tbl_data_reg[63:32];
  assign image[(IMG_TBL+2)*32+:32] = tbl_data_reg[95:64];
  assign image[(IMG_TBL+3)*32+:32] = tbl_data_reg[127:96];
  assign image[(IMG_TBL+4)*32+:32] = {16'd0, tbl_index_reg};
  assign image[(IMG_TBL+5)*32+:32] = {25'd0, tbl_op_reg, tbl_table_reg};
  assign image[(IMG_TBL+6)*32+:32] = {
    tbl_result_reg,
    10'd0,
    tbl_timeout_reg,
    irq_tbl_refused_reg,
    tbl_status_reg,
    tbl_done_reg,
    tbl_busy
  };
  assign image[(IMG_TBL+7)*32+:32] = 32'd0;

  // a write merges its strobed bytes into the register's current value
  assign wr_old = image[word_index(aw_addr_reg)*32+:32];
  assign wr_value = (wr_old & ~byte_mask) | (w_data_reg & byte_mask);
  assign wr_set = w_data_reg & byte_mask;
  assign tbl_start = write_exec && (aw_addr_reg == `ALK_CSR_TBL_CMD) && w_strb_reg[0] && !tbl_busy;

  // global, time and table registers
  always @(posedge clk_core) begin
    if (rst_core) begin
      age_enable_reg      <= 1'b1;
      pause_mode_reg      <= 1'b0;
      scratch_reg         <= 32'd0;
      age_period_reg      <= `ALK_CSR_RST_AGE_PERIOD;
      mgmt_mask_reg       <= {`ALK_MAX_PORTS{1'b0}};
      lossless_mask_reg   <= {NC{1'b0}};
      de_limit_reg        <= RST_DE_LIMIT;
      voq_alpha_reg       <= RST_VOQ_ALPHA;
      irq_enable_reg      <= 4'd0;
      irq_tbl_done_reg    <= 1'b0;
      irq_tbl_refused_reg <= 1'b0;
      ts_pending_en_reg   <= {(2 * N) {1'b0}};
      ts_overflow_reg     <= {(2 * N) {1'b0}};
      ts_overflow_en_reg  <= {(2 * N) {1'b0}};
      counter_clear_reg   <= 1'b0;
      incr_reg            <= `ALK_CSR_RST_INCR;
      set_frac_reg        <= 32'd0;
      set_ns_reg          <= 32'd0;
      set_sec_reg         <= {`ALK_SEC_W{1'b0}};
      time_set_valid      <= 1'b0;
      tbl_data_reg        <= {`ALK_TBL_DATA_W{1'b0}};
      tbl_index_reg       <= {`ALK_TBL_INDEX_W{1'b0}};
      tbl_table_reg       <= {`ALK_TBL_ID_W{1'b0}};
      tbl_op_reg          <= {`ALK_TBL_OP_W{1'b0}};
      tbl_done_reg        <= 1'b0;
      tbl_status_reg      <= `ALK_TBL_ST_OK;
      tbl_timeout_reg     <= 1'b0;
      tbl_result_reg      <= {`ALK_TBL_INDEX_W{1'b0}};
    end else begin
      counter_clear_reg <= 1'b0;
      time_set_valid <= 1'b0;

      // an event in the same cycle as a write of one to clear stays set
      ts_overflow_reg   <= (ts_overflow_reg & ~((write_exec && aw_addr_reg == `ALK_CSR_TS_OVERFLOW) ?
          wr_set[2*N-1:0] : {(2 * N) {1'b0}})) | ts_overflow;
      if (write_exec && aw_addr_reg == `ALK_CSR_IRQ_STATUS && wr_set[`ALK_CSR_IRQ_TBL_DONE]) begin
        irq_tbl_done_reg <= 1'b0;
      end
      if (write_exec && aw_addr_reg == `ALK_CSR_IRQ_STATUS && wr_set[`ALK_CSR_IRQ_TBL_REFUSED]) begin
        irq_tbl_refused_reg <= 1'b0;
      end
      if (tbl_finish) begin
        irq_tbl_done_reg <= 1'b1;
      end
      if (write_exec && aw_addr_reg == `ALK_CSR_TBL_CMD && w_strb_reg[0] && tbl_busy) begin
        irq_tbl_refused_reg <= 1'b1;
      end

      if (write_exec) begin
        case (aw_addr_reg)
          `ALK_CSR_CTRL: begin
            age_enable_reg <= wr_value[0];
            pause_mode_reg <= wr_value[1];
          end
          `ALK_CSR_SCRATCH: scratch_reg <= wr_value;
          `ALK_CSR_AGE_PERIOD: age_period_reg <= wr_value;
          `ALK_CSR_MGMT_MASK: mgmt_mask_reg <= wr_value[`ALK_MAX_PORTS-1:0];
          `ALK_CSR_LOSSLESS_MASK: lossless_mask_reg <= wr_value[NC-1:0];
          `ALK_CSR_IBUF_SHARED: begin
            de_limit_reg  <= wr_value[10:0];
            voq_alpha_reg <= wr_value[19:16];
          end
          `ALK_CSR_IRQ_ENABLE: irq_enable_reg <= wr_value[3:0];
          `ALK_CSR_TS_PENDING_EN: ts_pending_en_reg <= wr_value[2*N-1:0];
          `ALK_CSR_TS_OVERFLOW_EN: ts_overflow_en_reg <= wr_value[2*N-1:0];
          `ALK_CSR_COUNTER_CTRL: counter_clear_reg <= wr_set[0];
          `ALK_CSR_TIME_INCR_FRAC: incr_reg[31:0] <= wr_value;
          `ALK_CSR_TIME_INCR_NS: incr_reg[`ALK_INCR_W-1:32] <= wr_value[`ALK_INCR_W-33:0];
          `ALK_CSR_TIME_SET_FRAC: set_frac_reg <= wr_value;
          `ALK_CSR_TIME_SET_NS: set_ns_reg <= wr_value;
          `ALK_CSR_TIME_SET_SEC_LO: set_sec_reg[31:0] <= wr_value;
          `ALK_CSR_TIME_SET_SEC_HI: set_sec_reg[`ALK_SEC_W-1:32] <= wr_value[`ALK_SEC_W-33:0];
          `ALK_CSR_TIME_CTRL: time_set_valid <= wr_set[0];
          `ALK_CSR_TBL_DATA0: tbl_data_reg[31:0] <= wr_value;
          `ALK_CSR_TBL_DATA1: tbl_data_reg[63:32] <= wr_value;
          `ALK_CSR_TBL_DATA2: tbl_data_reg[95:64] <= wr_value;
          `ALK_CSR_TBL_DATA3: tbl_data_reg[127:96] <= wr_value;
          `ALK_CSR_TBL_INDEX: tbl_index_reg <= wr_value[`ALK_TBL_INDEX_W-1:0];
          default: begin
          end
        endcase
      end

      // table command and its completion
      if (tbl_start) begin
        tbl_table_reg   <= wr_value[`ALK_TBL_ID_W-1:0];
        tbl_op_reg      <= wr_value[`ALK_TBL_ID_W+:`ALK_TBL_OP_W];
        tbl_done_reg    <= 1'b0;
        tbl_timeout_reg <= 1'b0;
      end
      if (tbl_finish) begin
        tbl_done_reg    <= 1'b1;
        tbl_status_reg  <= tbl_finish_status;
        tbl_timeout_reg <= tbl_finish_timeout;
        tbl_result_reg  <= tbl_finish_index;
        if (tbl_finish_load && tbl_finish_status == `ALK_TBL_ST_OK) begin
          tbl_data_reg <= tbl_finish_rdata;
        end
      end
    end
  end

  // interrupts
  assign irq_status = {
    irq_tbl_refused_reg,
    irq_tbl_done_reg,
    |(ts_overflow_reg & ts_overflow_en_reg),
    |(ts_pending & ts_pending_en_reg)
  };

  always @(posedge clk_core) begin
    if (rst_core) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign irq            = irq_reg;

  // axi read: registers are sampled in the cycle after the address is taken
  assign s_axil_arready = init_done && (rd_state_reg == RD_IDLE);
  assign s_axil_rvalid  = (rd_state_reg == RD_RESP);
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;
  assign local_rdata    = image[word_index(ar_addr_reg)*32+:32];
  assign rd_hit         = mapped(ar_addr_reg);
  assign rd_start       = (rd_state_reg == RD_SAMPLE) && counter_hit;

  always @(*) begin
    counter_hit    = 1'b0;
    counter_global = 1'b0;
    counter_index  = 5'd0;
    ts_hit         = in_ts_pop(ar_addr_reg);
    if (in_counters(ar_addr_reg)) begin
      counter_hit   = rd_hit;
      counter_index = ar_addr_reg[6] ? {1'b0, ar_addr_reg[5:2]} + 5'd4 : {3'd0, ar_addr_reg[3:2]};
    end else if (ar_addr_reg[15:4] == CNT_GLOBAL_ADDR[15:4]) begin
      counter_hit    = rd_hit;
      counter_global = 1'b1;
      counter_index  = {3'd0, ar_addr_reg[3:2]};
    end
  end

  always @(posedge clk_core) begin
    if (rst_core) begin
      rd_state_reg  <= RD_IDLE;
      rd_source_reg <= SRC_LOCAL;
      rd_hit_reg    <= 1'b0;
      rresp_reg     <= RESP_OKAY;
      ts_rd_req     <= 1'b0;
      now_sec_reg   <= {`ALK_SEC_W{1'b0}};
      now_frac_reg  <= 32'd0;
      ts_ns_reg     <= 32'd0;
      ts_sec_reg    <= {`ALK_SEC_W{1'b0}};
    end else begin
      ts_rd_req <= 1'b0;
      case (rd_state_reg)
        RD_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            ar_addr_reg  <= {s_axil_araddr[15:2], 2'b00};
            rd_state_reg <= RD_SAMPLE;
          end
        end

        RD_SAMPLE: begin
          local_rdata_reg <= local_rdata;
          rd_hit_reg      <= rd_hit;
          // reading the nanoseconds freezes seconds and fraction of the same cycle
          if (ar_addr_reg == `ALK_CSR_TIME_NOW_NS) begin
            now_sec_reg  <= time_now[`ALK_TIME_FULL_W-1:64];
            now_frac_reg <= time_now[31:0];
          end
          if (ts_hit) begin
            ts_rd_req     <= 1'b1;
            ts_rd_port    <= ar_addr_reg[6:3];
            ts_rd_dir     <= ar_addr_reg[2];
            rd_source_reg <= SRC_TS;
            rd_state_reg  <= RD_TS;
          end else if (counter_hit) begin
            rd_source_reg <= SRC_COUNTER;
            rd_state_reg  <= RD_WAIT;
          end else begin
            rd_source_reg <= SRC_LOCAL;
            rd_state_reg  <= RD_COUNTER;
          end
        end

        RD_WAIT: begin
          rd_state_reg <= RD_COUNTER;
        end

        RD_TS: begin
          if (ts_rd_valid) begin
            ts_word_reg <= {
              ts_rd_data[`ALK_TBL_DATA_W-1],
              3'd0,
              ts_rd_data[`ALK_TSREC_MSGTYPE],
              8'd0,
              ts_rd_data[`ALK_TSREC_SEQID]
            };
            ts_ns_reg <= ts_rd_data[`ALK_TBL_DATA_W-1] ? ts_rd_data[31:0] : 32'd0;
            ts_sec_reg <= ts_rd_data[`ALK_TBL_DATA_W-1] ? ts_rd_data[`ALK_TIME_W-1:32] :
                {`ALK_SEC_W{1'b0}};
            rd_state_reg <= RD_COUNTER;
          end
        end

        RD_COUNTER: begin
          rresp_reg    <= rd_hit_reg ? RESP_OKAY : RESP_SLVERR;
          rd_state_reg <= RD_RESP;
          if (!rd_hit_reg) begin
            rdata_reg <= 32'd0;
          end else if (rd_source_reg == SRC_COUNTER) begin
            rdata_reg <= counter_rdata;
          end else if (rd_source_reg == SRC_TS) begin
            rdata_reg <= ts_word_reg;
          end else begin
            rdata_reg <= local_rdata_reg;
          end
        end

        default: begin
          if (s_axil_rready) begin
            rd_state_reg <= RD_IDLE;
          end
        end
      endcase
    end
  end

  alk_csr_counters #(
      .NUM_PORTS(N)
  ) u_counters (
      .clk               (clk_core),
      .rst               (rst_core),
      .clear             (counter_clear_reg),
      .verdict_valid     (verdict_valid),
      .verdict_data      (verdict_data),
      .ibuf_evt_drop     (ibuf_evt_drop),
      .obuf_evt_discard  (obuf_evt_discard),
      .commit_valid      (commit_valid),
      .fdb_evt_learn     (fdb_evt_learn),
      .fdb_evt_learn_drop(fdb_evt_learn_drop),
      .fdb_evt_age       (fdb_evt_age),
      .rd_start          (rd_start),
      .rd_port           (ar_addr_reg[10:7]),
      .rd_global         (counter_global),
      .rd_index          (counter_index),
      .rd_data           (counter_rdata)
  );

  alk_csr_tbl u_tbl (
      .clk            (clk_core),
      .rst            (rst_core),
      .start          (tbl_start),
      .start_table    (wr_value[`ALK_TBL_ID_W-1:0]),
      .start_op       (wr_value[`ALK_TBL_ID_W+:`ALK_TBL_OP_W]),
      .start_index    (tbl_index_reg),
      .start_data     (tbl_data_reg),
      .busy           (tbl_busy),
      .finish         (tbl_finish),
      .finish_status  (tbl_finish_status),
      .finish_index   (tbl_finish_index),
      .finish_rdata   (tbl_finish_rdata),
      .finish_load    (tbl_finish_load),
      .finish_timeout (tbl_finish_timeout),
      .tbl_cmd_valid  (tbl_cmd_valid),
      .tbl_cmd_table  (tbl_cmd_table),
      .tbl_cmd_op     (tbl_cmd_op),
      .tbl_cmd_index  (tbl_cmd_index),
      .tbl_cmd_data   (tbl_cmd_data),
      .fdb_tbl_done   (fdb_tbl_done),
      .fdb_tbl_status (fdb_tbl_status),
      .fdb_tbl_index  (fdb_tbl_index),
      .fdb_tbl_rdata  (fdb_tbl_rdata),
      .psfp_tbl_done  (psfp_tbl_done),
      .psfp_tbl_status(psfp_tbl_status),
      .psfp_tbl_index (psfp_tbl_index),
      .psfp_tbl_rdata (psfp_tbl_rdata)
  );

  alk_csr_cfg #(
      .NUM_PORTS(N)
  ) u_cfg (
      .clk            (clk_core),
      .rst            (rst_core),
      .mac_clk        (mac_clk),
      .port_rst_core  (port_rst_core),
      .port_rst_mac   (port_rst_mac),
      .wr_port        (write_exec && in_ports(aw_addr_reg)),
      .wr_class       (write_exec && in_classes(aw_addr_reg)),
      .wr_obuf_min    (write_exec && in_obuf_min(aw_addr_reg)),
      .wr_word        (aw_addr_reg[8:2]),
      .wr_value       (wr_value),
      .port_image     (port_image),
      .class_image    (class_image),
      .mac_cfg        (mac_cfg),
      .cfg_default_vid(cfg_default_vid),
      .cfg_default_pcp(cfg_default_pcp),
      .cfg_max_len    (cfg_max_len),
      .cfg_pcp_map    (cfg_pcp_map),
      .cfg_cell_min   (cfg_cell_min),
      .cfg_cell_max   (cfg_cell_max),
      .cfg_cell_xoff  (cfg_cell_xoff),
      .cfg_cell_xon   (cfg_cell_xon),
      .cfg_desc_min   (cfg_desc_min),
      .cfg_desc_max   (cfg_desc_max),
      .cfg_desc_xoff  (cfg_desc_xoff),
      .cfg_desc_xon   (cfg_desc_xon),
      .cfg_obuf_min   (cfg_obuf_min)
  );

  // configuration outputs
  assign cfg_age_enable    = age_enable_reg;
  assign cfg_age_period    = age_period_reg;
  assign cfg_mgmt_mask     = mgmt_mask_reg;
  assign cfg_lossless_mask = lossless_mask_reg;
  assign cfg_pause_mode    = pause_mode_reg;
  assign cfg_de_limit      = de_limit_reg;
  assign cfg_voq_alpha     = voq_alpha_reg;
  assign cfg_time_incr     = incr_reg;
  assign time_set_value    = {set_sec_reg, set_ns_reg, set_frac_reg};

endmodule
