`include "alk_defs.vh"
`include "alk_time.vh"

module alk_time #(
    parameter NUM_PORTS = 16
) (
    input  wire                              clk_core,
    input  wire                              rst_core,
    input  wire [             NUM_PORTS-1:0] mac_clk,
    input  wire [             NUM_PORTS-1:0] port_rst_mac,
    input  wire [             NUM_PORTS-1:0] port_rst_core,
    input  wire [           `ALK_INCR_W-1:0] cfg_incr,
    input  wire                              set_valid,
    input  wire [      `ALK_TIME_FULL_W-1:0] set_value,
    output wire [      `ALK_TIME_FULL_W-1:0] time_now,
    output wire [ NUM_PORTS*`ALK_TIME_W-1:0] mac_time,
    output wire [             NUM_PORTS-1:0] mac_time_valid,
    input  wire [             NUM_PORTS-1:0] s_rxts_valid,
    input  wire [NUM_PORTS*`ALK_TSREC_W-1:0] s_rxts_data,
    input  wire [             NUM_PORTS-1:0] s_txts_valid,
    input  wire [NUM_PORTS*`ALK_TSREC_W-1:0] s_txts_data,
    input  wire                              ts_rd_req,
    input  wire [           `ALK_PORT_W-1:0] ts_rd_port,
    input  wire                              ts_rd_dir,
    output wire                              ts_rd_valid,
    output wire [       `ALK_TBL_DATA_W-1:0] ts_rd_data,
    output wire [           2*NUM_PORTS-1:0] ts_pending,
    output wire [           2*NUM_PORTS-1:0] ts_overflow,
    output wire                              pps
);

  localparam N = NUM_PORTS;
  localparam IW = `ALK_INCR_W;
  localparam SW = `ALK_SEC_W;
  localparam RW = `ALK_TSREC_W;
  localparam HALF_W = 24;
  localparam [31:0] HALF_SECOND = 32'd500000000;
  localparam [32:0] NS_PER_SEC = {1'b0, `ALK_TM_NS_PER_SEC};

  reg  [    IW-1:0] incr_reg;
  reg  [      32:0] incr_minus_reg;
  reg  [      31:0] frac_reg;
  reg  [      31:0] ns_reg;
  reg  [    SW-1:0] sec_reg;
  reg               carry_reg;
  reg  [HALF_W-1:0] sec_plus_low_reg;
  reg               sec_low_full_reg;
  reg  [HALF_W-1:0] sec_plus_high_reg;
  reg               set_event_reg;
  reg               pps_reg;

  wire [      32:0] frac_sum;
  wire [      32:0] ns_wrapped;
  wire              wrap;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the carries of these sums are used
  wire [      33:0] frac_ahead;
  wire [       1:0] carry_ahead;
  wire [      32:0] ns_sum;
  wire [      32:0] set_frac_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [    SW-1:0] set_sec;
  wire [    IW-1:0] mac_incr;

  // master increment: the fraction carry of the next step is found one cycle ahead, so the
  // ns add never waits on the fraction add
  assign frac_sum     = {1'b0, frac_reg} + {1'b0, incr_reg[31:0]};
  assign frac_ahead   = {2'b0, frac_reg} + {2'b0, incr_reg[31:0]} + {2'b0, cfg_incr[31:0]};
  assign carry_ahead  = frac_ahead[33:32] - {1'b0, frac_sum[32]};
  assign ns_sum       = {1'b0, ns_reg} + {25'b0, incr_reg[IW-1:32]} + {32'b0, carry_reg};
  assign ns_wrapped   = {1'b0, ns_reg} + incr_minus_reg + {32'b0, carry_reg};
  assign wrap         = !ns_wrapped[32];

  assign set_frac_sum = {1'b0, set_value[31:0]} + {1'b0, cfg_incr[31:0]};
  assign set_sec      = set_value[`ALK_TIME_FULL_W-1:64];

  always @(posedge clk_core) begin
    incr_reg       <= cfg_incr;
    incr_minus_reg <= {25'b0, cfg_incr[IW-1:32]} - NS_PER_SEC;
  end

  always @(posedge clk_core) begin
    if (rst_core) begin
      frac_reg          <= 32'd0;
      ns_reg            <= 32'd0;
      sec_reg           <= {SW{1'b0}};
      carry_reg         <= 1'b0;
      sec_plus_low_reg  <= {{(HALF_W - 1) {1'b0}}, 1'b1};
      sec_low_full_reg  <= 1'b0;
      sec_plus_high_reg <= {HALF_W{1'b0}};
      set_event_reg     <= 1'b0;
    end else if (set_valid) begin
      frac_reg          <= set_value[31:0];
      ns_reg            <= set_value[63:32];
      sec_reg           <= set_sec;
      carry_reg         <= set_frac_sum[32];
      sec_plus_low_reg  <= set_sec[HALF_W-1:0] + 1'b1;
      sec_low_full_reg  <= &set_sec[HALF_W-1:0];
      sec_plus_high_reg <= set_sec[SW-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, &set_sec[HALF_W-1:0]};
      set_event_reg     <= 1'b1;
    end else begin
      frac_reg      <= frac_sum[31:0];
      ns_reg        <= wrap ? ns_wrapped[31:0] : ns_sum[31:0];
      carry_reg     <= carry_ahead[0];
      set_event_reg <= 1'b0;
      if (wrap) begin
        sec_reg <= {sec_plus_high_reg, sec_plus_low_reg};
      end
      // seconds plus one in two halves, settled two cycles after any change
      sec_plus_low_reg  <= sec_reg[HALF_W-1:0] + 1'b1;
      sec_low_full_reg  <= &sec_reg[HALF_W-1:0];
      sec_plus_high_reg <= sec_reg[SW-1:HALF_W] + {{(HALF_W - 1) {1'b0}}, sec_low_full_reg};
    end
  end

  assign time_now = {sec_reg, ns_reg, frac_reg};

  // pulse per second, high for the first half of every second
  always @(posedge clk_core) begin
    if (rst_core) begin
      pps_reg <= 1'b0;
    end else begin
      pps_reg <= (ns_reg < HALF_SECOND);
    end
  end

  assign pps = pps_reg;

  // MAC increment, shared by the replicas
  alk_time_scale u_scale (
      .clk     (clk_core),
      .rst     (rst_core),
      .cfg_incr(incr_reg),
      .mac_incr(mac_incr)
  );

  // replicas and time stamp queues
  wire [N-1:0]    rx_wr_ready;
  wire [N-1:0]    rx_rd_valid;
  wire [N*RW-1:0] rx_rd_data;
  wire [N-1:0]    tx_cross_raw;
  wire [N-1:0]    tx_cross_valid;
  wire [N*RW-1:0] tx_cross_data;
  wire [N-1:0]    tx_wr_ready;
  wire [N-1:0]    tx_rd_valid;
  wire [N*RW-1:0] tx_rd_data;
  wire [2*N-1:0]  pop;
  reg  [2*N-1:0]  overflow_reg;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_port
      wire                      mark_toggle;
      wire                      mark_src_valid;
      wire                      mark_src_ready;
      wire [`ALK_TM_MARK_W-1:0] mark_src_data;
      wire                      mark_dst_valid;
      wire [`ALK_TM_MARK_W-1:0] mark_dst_data;
      wire                      corr_src_valid;
      wire                      corr_src_ready;
      wire [`ALK_TM_CORR_W-1:0] corr_src_data;
      wire                      corr_dst_valid;
      wire [`ALK_TM_CORR_W-1:0] corr_dst_data;
      wire                      lock;

      alk_time_replica u_replica (
          .clk           (mac_clk[p]),
          .rst           (port_rst_mac[p]),
          .corr_valid    (corr_dst_valid),
          .corr_data     (corr_dst_data),
          .mark_valid    (mark_src_valid),
          .mark_ready    (mark_src_ready),
          .mark_data     (mark_src_data),
          .mark_toggle   (mark_toggle),
          .lock_core     (lock),
          .mac_time      (mac_time[p*`ALK_TIME_W+:`ALK_TIME_W]),
          .mac_time_valid(mac_time_valid[p])
      );

      alk_cdc_bundle #(
          .WIDTH(`ALK_TM_MARK_W)
      ) u_mark_cross (
          .src_clk  (mac_clk[p]),
          .src_rst  (port_rst_mac[p]),
          .src_valid(mark_src_valid),
          .src_ready(mark_src_ready),
          .src_data (mark_src_data),
          .dst_clk  (clk_core),
          .dst_rst  (port_rst_core[p]),
          .dst_valid(mark_dst_valid),
          .dst_data (mark_dst_data)
      );

      alk_time_loop u_loop (
          .clk        (clk_core),
          .rst        (port_rst_core[p]),
          .time_now   (time_now),
          .incr       (incr_reg),
          .mac_incr   (mac_incr),
          .set_event  (set_event_reg),
          .mark_toggle(mark_toggle),
          .mark_valid (mark_dst_valid),
          .mark_data  (mark_dst_data),
          .corr_valid (corr_src_valid),
          .corr_ready (corr_src_ready),
          .corr_data  (corr_src_data),
          .lock       (lock)
      );

      alk_cdc_bundle #(
          .WIDTH(`ALK_TM_CORR_W)
      ) u_corr_cross (
          .src_clk  (clk_core),
          .src_rst  (port_rst_core[p]),
          .src_valid(corr_src_valid),
          .src_ready(corr_src_ready),
          .src_data (corr_src_data),
          .dst_clk  (mac_clk[p]),
          .dst_rst  (port_rst_mac[p]),
          .dst_valid(corr_dst_valid),
          .dst_data (corr_dst_data)
      );

      // rx records arrive in the core domain
      /* verilator lint_off UNUSEDSIGNAL */
      // the queues report emptiness through rd_valid, the counts and the crossing's ready go unused
      wire [4:0] rx_count;
      wire [4:0] tx_count;
      wire       tx_cross_ready;
      /* verilator lint_on UNUSEDSIGNAL */

      alk_fifo #(
          .WIDTH (RW),
          .ADDR_W(4)
      ) u_rx_queue (
          .clk     (clk_core),
          .rst     (rst_core),
          .wr_valid(s_rxts_valid[p]),
          .wr_ready(rx_wr_ready[p]),
          .wr_data (s_rxts_data[p*RW+:RW]),
          .rd_valid(rx_rd_valid[p]),
          .rd_ready(pop[2*p]),
          .rd_data (rx_rd_data[p*RW+:RW]),
          .count   (rx_count)
      );

      // tx records cross from the MAC domain first; the crossing is drained every core cycle
      alk_async_fifo #(
          .WIDTH (RW),
          .ADDR_W(2)
      ) u_tx_cross (
          .wr_clk  (mac_clk[p]),
          .wr_rst  (port_rst_mac[p]),
          .wr_valid(s_txts_valid[p] && !port_rst_mac[p]),
          .wr_ready(tx_cross_ready),
          .wr_data (s_txts_data[p*RW+:RW]),
          .rd_clk  (clk_core),
          .rd_rst  (port_rst_core[p]),
          .rd_valid(tx_cross_raw[p]),
          .rd_ready(1'b1),
          .rd_data (tx_cross_data[p*RW+:RW])
      );

      assign tx_cross_valid[p] = tx_cross_raw[p] && !port_rst_core[p];

      alk_fifo #(
          .WIDTH (RW),
          .ADDR_W(4)
      ) u_tx_queue (
          .clk     (clk_core),
          .rst     (rst_core),
          .wr_valid(tx_cross_valid[p]),
          .wr_ready(tx_wr_ready[p]),
          .wr_data (tx_cross_data[p*RW+:RW]),
          .rd_valid(tx_rd_valid[p]),
          .rd_ready(pop[2*p+1]),
          .rd_data (tx_rd_data[p*RW+:RW]),
          .count   (tx_count)
      );

      assign pop[2*p]          = ts_rd_req && (ts_rd_port == p) && !ts_rd_dir;
      assign pop[2*p+1]        = ts_rd_req && (ts_rd_port == p) && ts_rd_dir;
      assign ts_pending[2*p]   = rx_rd_valid[p];
      assign ts_pending[2*p+1] = tx_rd_valid[p];

      always @(posedge clk_core) begin
        if (rst_core) begin
          overflow_reg[2*p+:2] <= 2'b00;
        end else begin
          overflow_reg[2*p]   <= s_rxts_valid[p] && !rx_wr_ready[p];
          overflow_reg[2*p+1] <= tx_cross_valid[p] && !tx_wr_ready[p];
        end
      end
    end
  endgenerate

  assign ts_overflow = overflow_reg;

  // record read, answered in the next cycle
  localparam SLOTS = 1 << `ALK_PORT_W;

  reg                        rd_valid_reg;
  reg  [`ALK_TBL_DATA_W-1:0] rd_data_reg;
  wire [        2*SLOTS-1:0] slot_valid;
  wire [     2*SLOTS*RW-1:0] slot_data;
  wire [      `ALK_PORT_W:0] slot;
  wire                       rd_found;
  wire [             RW-1:0] rd_record;

  genvar q;
  generate
    for (q = 0; q < SLOTS; q = q + 1) begin : g_slot
      if (q < N) begin : g_used
        assign slot_valid[2*q]           = rx_rd_valid[q];
        assign slot_valid[2*q+1]         = tx_rd_valid[q];
        assign slot_data[(2*q)*RW+:RW]   = rx_rd_data[q*RW+:RW];
        assign slot_data[(2*q+1)*RW+:RW] = tx_rd_data[q*RW+:RW];
      end else begin : g_empty
        assign slot_valid[2*q+:2]        = 2'b00;
        assign slot_data[(2*q)*RW+:2*RW] = {2 * RW{1'b0}};
      end
    end
  endgenerate

  assign slot      = {ts_rd_port, ts_rd_dir};
  assign rd_found  = slot_valid[slot];
  assign rd_record = slot_data[slot*RW+:RW];

  always @(posedge clk_core) begin
    if (rst_core) begin
      rd_valid_reg <= 1'b0;
      rd_data_reg  <= {`ALK_TBL_DATA_W{1'b0}};
    end else begin
      rd_valid_reg <= ts_rd_req;
      if (ts_rd_req) begin
        rd_data_reg <= {
          rd_found, {(`ALK_TBL_DATA_W - RW - 1) {1'b0}}, rd_found ? rd_record : {RW{1'b0}}
        };
      end
    end
  end

  assign ts_rd_valid = rd_valid_reg;
  assign ts_rd_data  = rd_data_reg;

endmodule
