`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_axil #(
    parameter NUM_PORTS = 16
) (
    input  wire                             clk,
    input  wire                             rst,
    input  wire                             init_done,
    input  wire                             cnt_clearing,
    input  wire                             s_axil_awvalid,
    output wire                             s_axil_awready,
    /* verilator lint_off UNUSEDSIGNAL */
    // byte offsets within a word are ignored
    input  wire [                     15:0] s_axil_awaddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             s_axil_wvalid,
    output wire                             s_axil_wready,
    input  wire [                     31:0] s_axil_wdata,
    input  wire [                      3:0] s_axil_wstrb,
    output wire                             s_axil_bvalid,
    input  wire                             s_axil_bready,
    output wire [                      1:0] s_axil_bresp,
    input  wire                             s_axil_arvalid,
    output wire                             s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                     15:0] s_axil_araddr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                             s_axil_rvalid,
    input  wire                             s_axil_rready,
    output wire [                     31:0] s_axil_rdata,
    output wire [                      1:0] s_axil_rresp,
    input  wire [`ALK_CSR_IMG_WORDS*32-1:0] image,
    input  wire                             sched_wr_hit,
    input  wire                             sched_rd_hit,
    input  wire [                     31:0] sched_rdata,
    output wire                             wr_en,
    output wire [                     15:0] wr_addr,
    output wire [                     31:0] wr_data,
    output wire [                     31:0] wr_mask,
    output wire [                     31:0] wr_set,
    output wire                             wr_port,
    output wire                             wr_class,
    output wire                             wr_obuf_min,
    output wire [                     15:0] rd_addr,
    output wire                             rd_sample,
    output wire [                     31:0] cnt_sel,
    output wire [                     31:0] cnt_hi,
    output reg                              cnt_rd_start,
    output reg  [                      2:0] cnt_rd_group,
    output reg  [                      9:0] cnt_rd_addr,
    output reg  [                      2:0] cnt_rd_lane,
    input  wire                             cnt_rd_valid,
    input  wire [                     63:0] cnt_rd_data,
    output reg                              ts_rd_req,
    output reg  [          `ALK_PORT_W-1:0] ts_rd_port,
    output reg                              ts_rd_dir,
    input  wire                             ts_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the read word takes the found flag, message type and sequence ID only
    input  wire [      `ALK_TBL_DATA_W-1:0] ts_rd_data
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam [15:0] CNT_GLOBAL_ADDR = `ALK_CSR_CNT_GLOBAL;
  localparam [15:0] TBL_PAGE = `ALK_CSR_TBL_DATA0;
  localparam [15:0] CNT_WINDOW_ADDR = `ALK_CSR_CNT_SEL;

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

  // write channel
  reg         aw_held_reg;
  reg  [15:0] aw_addr_reg;
  reg         w_held_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         bvalid_reg;
  reg  [ 1:0] bresp_reg;
  wire        write_exec;
  wire        wr_hit;
  wire [31:0] byte_mask;

  // read channel
  reg  [ 2:0] rd_state_reg;
  reg  [15:0] ar_addr_reg;
  reg  [ 7:0] ar_word_reg;
  reg         ar_mapped_reg;
  reg  [ 1:0] rd_source_reg;
  reg  [31:0] local_rdata_reg;
  reg         rd_hit_reg;
  reg  [31:0] rdata_reg;
  reg  [ 1:0] rresp_reg;
  reg  [31:0] ts_word_reg;
  reg  [31:0] cnt_word_reg;
  reg  [31:0] cnt_sel_reg;
  reg  [31:0] cnt_hi_reg;
  reg         cnt_ready_reg;
  wire        slave_ready;
  wire [31:0] local_rdata;
  wire        rd_hit;

  // counter selection
  reg         counter_hit;
  reg  [ 2:0] counter_group;
  reg  [ 9:0] counter_addr;
  reg  [ 2:0] counter_lane;
  reg         sel_valid;
  reg         ts_hit;
  wire [31:0] sel_index;
  wire [31:0] sel_counter;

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

  // every mapped address outside the schedule pages, counters and time stamp pops included
  function mapped;
    input [15:0] addr;
    begin
      if (in_ports(addr)) begin
        mapped = (addr[4:0] <= `ALK_CSR_PORT_STATUS);
      end else if (in_ts_pop(addr) || in_classes(addr) || in_obuf_min(addr)) begin
        mapped = 1'b1;
      end else if (in_counters(addr)) begin
        mapped = (addr[6:2] < `ALK_CNT_PORT_NAMED) || (addr[6:2] >= `ALK_CNT_REASON);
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
          `ALK_CSR_CNT_GLOBAL + 16'h4, `ALK_CSR_CNT_GLOBAL + 16'h8, `ALK_CSR_CNT_SEL, `ALK_CSR_CNT_LO,
          `ALK_CSR_CNT_HI, `ALK_CSR_CNT_STATUS:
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
        word_index = `ALK_CSR_IMG_GLOBAL + {3'd0, addr[6:2]};
      end else if (in_ports(addr)) begin
        word_index = `ALK_CSR_IMG_PORT + {1'b0, port_of(addr[8:5]), addr[4:2]};
      end else if (in_classes(addr) || in_obuf_min(addr)) begin
        word_index = `ALK_CSR_IMG_CLASS + {2'd0, addr[7:2]};
      end else if (addr[15:5] == TBL_PAGE[15:5]) begin
        word_index = `ALK_CSR_IMG_TBL + {5'd0, addr[4:2]};
      end else if (addr[15:4] == CNT_WINDOW_ADDR[15:4]) begin
        word_index = `ALK_CSR_IMG_CNT + {6'd0, addr[3:2]};
      end else begin
        word_index = `ALK_CSR_IMG_ZERO;
      end
    end
  endfunction

  // write: address and data are taken independently, one write at a time
  // the slave waits for the counter sweep after a core reset as well as for init_done
  assign slave_ready = init_done && cnt_ready_reg;
  assign s_axil_awready = slave_ready && !aw_held_reg && !bvalid_reg;
  assign s_axil_wready = slave_ready && !w_held_reg && !bvalid_reg;
  assign s_axil_bvalid = bvalid_reg;
  assign s_axil_bresp = bresp_reg;
  assign write_exec = aw_held_reg && w_held_reg;
  assign wr_hit = mapped(aw_addr_reg) || sched_wr_hit;
  assign byte_mask = {
    {8{w_strb_reg[3]}}, {8{w_strb_reg[2]}}, {8{w_strb_reg[1]}}, {8{w_strb_reg[0]}}
  };

  always @(posedge clk) begin
    if (rst) begin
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

  assign wr_en = write_exec;
  assign wr_addr = aw_addr_reg;
  assign wr_data = w_data_reg;
  assign wr_mask = byte_mask;
  assign wr_set = w_data_reg & byte_mask;
  assign wr_port = write_exec && in_ports(aw_addr_reg);
  assign wr_class = write_exec && in_classes(aw_addr_reg);
  assign wr_obuf_min = write_exec && in_obuf_min(aw_addr_reg);

  // counter window selection
  always @(posedge clk) begin
    if (rst) begin
      cnt_sel_reg <= 32'd0;
    end else if (write_exec && aw_addr_reg == `ALK_CSR_CNT_SEL) begin
      cnt_sel_reg <= ((cnt_sel_reg & ~byte_mask) | wr_set) & `ALK_CSR_CNT_SEL_MASK;
    end
  end

  assign cnt_sel = cnt_sel_reg;
  assign cnt_hi = cnt_hi_reg;

  // read: registers are sampled in the cycle after the address is taken
  assign s_axil_arready = slave_ready && (rd_state_reg == RD_IDLE);
  assign s_axil_rvalid = (rd_state_reg == RD_RESP);
  assign s_axil_rdata = rdata_reg;
  assign s_axil_rresp = rresp_reg;
  assign rd_addr = ar_addr_reg;
  assign rd_sample = (rd_state_reg == RD_SAMPLE);
  assign local_rdata = image[ar_word_reg*32+:32];
  assign rd_hit = (ar_mapped_reg && !(ar_addr_reg == `ALK_CSR_CNT_LO && !sel_valid)) || sched_rd_hit;

  // group, index and counter within the index
  assign sel_index = {22'd0, cnt_sel_reg[`ALK_CSR_CNT_SEL_INDEX]};
  assign sel_counter = {27'd0, cnt_sel_reg[`ALK_CSR_CNT_SEL_COUNTER]};

  always @(*) begin
    case (cnt_sel_reg[`ALK_CSR_CNT_SEL_GROUP])
      `ALK_CNT_GROUP_PORT: begin
        sel_valid = (sel_index < N) &&
            ((sel_counter < `ALK_CNT_PORT_NAMED) ||
             (sel_counter >= `ALK_CNT_REASON));
      end
      `ALK_CNT_GROUP_CLASS: begin
        sel_valid = (sel_index < N * NC) && (sel_counter < `ALK_CNT_CLASS_COUNTERS);
      end
      `ALK_CNT_GROUP_STREAM: begin
        sel_valid = (sel_index < `ALK_CNT_STREAMS) && (sel_counter < `ALK_CNT_STREAM_COUNTERS);
      end
      `ALK_CNT_GROUP_METER: begin
        sel_valid = (sel_index < `ALK_CNT_METERS) && (sel_counter < `ALK_CNT_METER_COUNTERS);
      end
      default: sel_valid = 1'b0;
    endcase
  end

  always @(*) begin
    counter_hit   = 1'b0;
    counter_group = `ALK_CNT_GROUP_PORT;
    counter_addr  = 10'd0;
    counter_lane  = 3'd0;
    ts_hit        = in_ts_pop(ar_addr_reg);
    if (in_counters(ar_addr_reg)) begin
      counter_hit  = rd_hit;
      counter_addr = {1'b0, ar_addr_reg[10:2]};
    end else if (ar_addr_reg[15:4] == CNT_GLOBAL_ADDR[15:4]) begin
      counter_hit   = rd_hit;
      counter_group = `ALK_CNT_GROUP_GLOBAL;
      counter_addr  = {8'd0, ar_addr_reg[3:2]};
    end else if (ar_addr_reg == `ALK_CSR_CNT_LO) begin
      counter_hit   = rd_hit;
      counter_group = cnt_sel_reg[`ALK_CSR_CNT_SEL_GROUP];
      counter_lane  = cnt_sel_reg[18:16];
      case (cnt_sel_reg[`ALK_CSR_CNT_SEL_GROUP])
        `ALK_CNT_GROUP_PORT: begin
          counter_addr = {1'b0, cnt_sel_reg[3:0], cnt_sel_reg[`ALK_CSR_CNT_SEL_COUNTER]};
        end
        `ALK_CNT_GROUP_CLASS: begin
          counter_addr = {1'b0, cnt_sel_reg[6:0], cnt_sel_reg[17:16]};
        end
        default: counter_addr = cnt_sel_reg[`ALK_CSR_CNT_SEL_INDEX];
      endcase
    end
  end

  // the sampled word takes no reset, which keeps the core reset off the enable of its 32 bits
  always @(posedge clk) begin
    if (rd_sample) begin
      local_rdata_reg <= sched_rd_hit ? sched_rdata : local_rdata;
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      rd_state_reg  <= RD_IDLE;
      rd_source_reg <= SRC_LOCAL;
      rd_hit_reg    <= 1'b0;
      rresp_reg     <= RESP_OKAY;
      ts_rd_req     <= 1'b0;
      cnt_rd_start  <= 1'b0;
      cnt_hi_reg    <= 32'd0;
      cnt_ready_reg <= 1'b0;
    end else begin
      ts_rd_req <= 1'b0;
      cnt_rd_start <= 1'b0;
      if (!cnt_clearing) begin
        cnt_ready_reg <= 1'b1;
      end
      case (rd_state_reg)
        RD_IDLE: begin
          if (s_axil_arvalid && s_axil_arready) begin
            // the address is decoded as it is taken, so the sampling cycle only selects the word
            ar_addr_reg   <= {s_axil_araddr[15:2], 2'b00};
            ar_word_reg   <= word_index({s_axil_araddr[15:2], 2'b00});
            ar_mapped_reg <= mapped({s_axil_araddr[15:2], 2'b00});
            rd_state_reg  <= RD_SAMPLE;
          end
        end

        RD_SAMPLE: begin
          rd_hit_reg <= rd_hit;
          if (ts_hit) begin
            ts_rd_req     <= 1'b1;
            ts_rd_port    <= ar_addr_reg[6:3];
            ts_rd_dir     <= ar_addr_reg[2];
            rd_source_reg <= SRC_TS;
            rd_state_reg  <= RD_TS;
          end else if (counter_hit) begin
            cnt_rd_start  <= 1'b1;
            cnt_rd_group  <= counter_group;
            cnt_rd_addr   <= counter_addr;
            cnt_rd_lane   <= counter_lane;
            rd_source_reg <= SRC_COUNTER;
            rd_state_reg  <= RD_WAIT;
          end else begin
            rd_source_reg <= SRC_LOCAL;
            rd_state_reg  <= RD_COUNTER;
          end
        end

        // a counter read waits for a cycle in which its group has no update to make
        RD_WAIT: begin
          if (cnt_rd_valid) begin
            cnt_word_reg <= cnt_rd_data[31:0];
            cnt_hi_reg   <= cnt_rd_data[63:32];
            rd_state_reg <= RD_COUNTER;
          end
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
            rd_state_reg <= RD_COUNTER;
          end
        end

        RD_COUNTER: begin
          rresp_reg    <= rd_hit_reg ? RESP_OKAY : RESP_SLVERR;
          rd_state_reg <= RD_RESP;
          if (!rd_hit_reg) begin
            rdata_reg <= 32'd0;
          end else if (rd_source_reg == SRC_COUNTER) begin
            rdata_reg <= cnt_word_reg;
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

endmodule
