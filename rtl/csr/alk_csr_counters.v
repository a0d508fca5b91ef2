`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_counters #(
    parameter NUM_PORTS = 16
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            clear,
    input  wire [           NUM_PORTS-1:0] verdict_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // mask, class and flags of the verdict are not counted
    input  wire [NUM_PORTS*`ALK_VER_W-1:0] verdict_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [           NUM_PORTS-1:0] rx_runt,
    input  wire [           NUM_PORTS-1:0] rx_runt_error,
    input  wire [           NUM_PORTS-1:0] ibuf_evt_drop,
    input  wire [         NUM_PORTS*3-1:0] ibuf_evt_class,
    input  wire [           NUM_PORTS-1:0] ibuf_evt_pfc,
    input  wire [           NUM_PORTS-1:0] ibuf_evt_pause,
    input  wire [           NUM_PORTS-1:0] obuf_evt_discard,
    input  wire [         NUM_PORTS*3-1:0] obuf_evt_class,
    input  wire [           NUM_PORTS-1:0] commit_valid,
    input  wire [         NUM_PORTS*3-1:0] commit_class,
    input  wire [NUM_PORTS*`ALK_LEN_W-1:0] commit_len,
    input  wire [           NUM_PORTS-1:0] tsel_evt_hold,
    input  wire [         NUM_PORTS*3-1:0] tsel_evt_hold_class,
    input  wire [           NUM_PORTS-1:0] tsel_evt_forced,
    input  wire                            pst_valid,
    input  wire [          `ALK_PST_W-1:0] pst_data,
    input  wire                            fdb_evt_learn,
    input  wire                            fdb_evt_learn_drop,
    input  wire                            fdb_evt_age,
    input  wire                            rd_start,
    input  wire [                     2:0] rd_group,
    input  wire [                     9:0] rd_addr,
    input  wire [                     2:0] rd_lane,
    output reg                             rd_valid,
    output reg  [                    63:0] rd_data,
    output wire                            clearing
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam LW = `ALK_LEN_W;
  localparam RLW = `ALK_RX_LEN_W;
  localparam PORT_SLOTS = 32;
  localparam WALK_COUNT = N * PORT_SLOTS;
  localparam WALK_ADDR_W = (N > 8) ? 9 : (N > 4) ? 8 : (N > 2) ? 7 : 6;
  localparam PORT_INC_W = RLW;
  // octets of the longest gap between visits, 684 verdicts of the largest length
  localparam ACC_W = 26;
  localparam STREAM_LANES = 6;
  localparam METER_LANES = 3;
  localparam GLOBAL_COUNTERS = 3;

  // octet counters of a port take the frame length, the others count one per event
  localparam [31:0] PORT_OCTET_MASK = (32'd1 << `ALK_CNT_RX_OCTETS) |
      (32'd1 << `ALK_CNT_TX_OCTETS) | (32'd1 << `ALK_CNT_DROP_OCTETS);

  // slots of the two reasons a runt is counted under
  localparam integer SLOT_RX_ERR = `ALK_CNT_REASON + {28'd0, `ALK_DROP_RX_ERR};
  localparam integer SLOT_RUNT = `ALK_CNT_REASON + {28'd0, `ALK_DROP_RUNT};

  // a runt and a verdict of one port can meet in a cycle, so these take two events at once
  localparam [31:0] PORT_PAIR_MASK = (32'd1 << `ALK_CNT_RX_FRAMES) |
      (32'd1 << `ALK_CNT_DROP_FRAMES) | (32'd1 << SLOT_RX_ERR) | (32'd1 << SLOT_RUNT);

  // registered events
  reg     [                    N-1:0] ver_reg;
  reg     [                    N-1:0] ver_drop_reg;
  reg     [      N*`ALK_REASON_W-1:0] ver_reason_reg;
  reg     [                N*RLW-1:0] ver_len_reg;
  reg     [                    N-1:0] runt_error_reg;
  reg     [                    N-1:0] runt_short_reg;
  reg     [                    N-1:0] tx_reg;
  reg     [       N*`ALK_CLASS_W-1:0] tx_class_reg;
  reg     [                 N*LW-1:0] tx_len_reg;
  reg     [                    N-1:0] ibuf_reg;
  reg     [       N*`ALK_CLASS_W-1:0] ibuf_class_reg;
  reg     [                    N-1:0] obuf_reg;
  reg     [       N*`ALK_CLASS_W-1:0] obuf_class_reg;
  reg     [                    N-1:0] pfc_reg;
  reg     [                    N-1:0] pause_reg;
  reg     [                    N-1:0] forced_reg;
  reg     [                    N-1:0] hold_reg;
  reg     [       N*`ALK_CLASS_W-1:0] hold_class_reg;
  reg                                 pst_reg;
  reg     [           `ALK_PST_W-1:0] pst_data_reg;
  reg     [                      2:0] global_event_reg;

  // increments of the two walked groups
  reg     [WALK_COUNT*PORT_INC_W-1:0] port_inc;
  reg     [           WALK_COUNT-1:0] class_inc;

  // group pipelines
  wire                                port_op_valid;
  wire    [          WALK_ADDR_W-1:0] port_op_addr;
  wire                                port_op_zero;
  wire    [                ACC_W-1:0] port_op_inc;
  wire                                port_walk_clearing;
  wire                                port_rd_blocked;
  wire                                port_rd_valid;
  wire    [                     63:0] port_rd_data;
  wire                                port_ram_clearing;
  wire                                class_op_valid;
  wire    [          WALK_ADDR_W-1:0] class_op_addr;
  wire                                class_op_zero;
  wire    [                ACC_W-1:0] class_op_inc;
  wire                                class_walk_clearing;
  wire                                class_rd_blocked;
  wire                                class_rd_valid;
  wire    [                     63:0] class_rd_data;
  wire                                class_ram_clearing;
  wire    [         STREAM_LANES-1:0] stream_inc;
  wire                                stream_rd_valid;
  wire    [      STREAM_LANES*64-1:0] stream_rd_data;
  wire                                stream_clearing;
  wire    [          METER_LANES-1:0] meter_inc;
  wire                                meter_rd_valid;
  wire    [       METER_LANES*64-1:0] meter_rd_data;
  wire                                meter_clearing;

  // register reads
  reg     [                      2:0] rd_group_reg;
  reg     [                      9:0] rd_addr_reg;
  reg     [                      2:0] rd_lane_reg;
  reg                                 global_rd_reg;
  reg     [   GLOBAL_COUNTERS*32-1:0] global_count_reg;

  integer                             p;
  integer                             k;
  genvar g;

  // events are registered once before the increments
  always @(posedge clk) begin
    if (rst) begin
      ver_reg          <= {N{1'b0}};
      ver_drop_reg     <= {N{1'b0}};
      runt_error_reg   <= {N{1'b0}};
      runt_short_reg   <= {N{1'b0}};
      tx_reg           <= {N{1'b0}};
      ibuf_reg         <= {N{1'b0}};
      obuf_reg         <= {N{1'b0}};
      pfc_reg          <= {N{1'b0}};
      pause_reg        <= {N{1'b0}};
      forced_reg       <= {N{1'b0}};
      hold_reg         <= {N{1'b0}};
      pst_reg          <= 1'b0;
      global_event_reg <= 3'b000;
    end else begin
      ver_reg <= verdict_valid;
      for (p = 0; p < N; p = p + 1) begin
        ver_drop_reg[p] <= verdict_valid[p] && verdict_data[p*`ALK_VER_W+`ALK_VER_DROP];
      end
      runt_error_reg   <= rx_runt & rx_runt_error;
      runt_short_reg   <= rx_runt & ~rx_runt_error;
      tx_reg           <= commit_valid;
      ibuf_reg         <= ibuf_evt_drop;
      obuf_reg         <= obuf_evt_discard;
      pfc_reg          <= ibuf_evt_pfc;
      pause_reg        <= ibuf_evt_pause;
      forced_reg       <= tsel_evt_forced;
      hold_reg         <= tsel_evt_hold;
      pst_reg          <= pst_valid;
      global_event_reg <= {fdb_evt_age, fdb_evt_learn_drop, fdb_evt_learn};
    end
    tx_class_reg   <= commit_class;
    tx_len_reg     <= commit_len;
    ibuf_class_reg <= ibuf_evt_class;
    obuf_class_reg <= obuf_evt_class;
    hold_class_reg <= tsel_evt_hold_class;
    pst_data_reg   <= pst_data;
  end

  generate
    for (g = 0; g < N; g = g + 1) begin : g_verdict
      /* verilator lint_off UNUSEDSIGNAL */
      // the reason and length fields only
      wire [`ALK_VER_W-1:0] word;
      /* verilator lint_on UNUSEDSIGNAL */

      assign word = verdict_data[g*`ALK_VER_W+:`ALK_VER_W];

      always @(posedge clk) begin
        ver_reason_reg[g*`ALK_REASON_W+:`ALK_REASON_W] <= word[`ALK_VER_REASON];
        ver_len_reg[g*RLW+:RLW] <= word[`ALK_VER_LEN];
      end
    end
  endgenerate

  // per port: slot k of port p is counter p*32+k
  // a runt is a received frame dropped for RX_ERR or RUNT and carries no length
  always @(*) begin
    port_inc = {(WALK_COUNT * PORT_INC_W) {1'b0}};
    for (p = 0; p < N; p = p + 1) begin
      port_inc[(p*PORT_SLOTS+`ALK_CNT_RX_FRAMES)*PORT_INC_W+:2] = {1'b0, ver_reg[p]} +
          {1'b0, runt_error_reg[p] || runt_short_reg[p]};
      port_inc[(p*PORT_SLOTS+`ALK_CNT_TX_FRAMES)*PORT_INC_W] = tx_reg[p];
      port_inc[(p*PORT_SLOTS+`ALK_CNT_IBUF_DROPS)*PORT_INC_W] = ibuf_reg[p];
      port_inc[(p*PORT_SLOTS+`ALK_CNT_OBUF_DISCARDS)*PORT_INC_W] = obuf_reg[p];
      port_inc[(p*PORT_SLOTS+`ALK_CNT_DROP_FRAMES)*PORT_INC_W+:2] = {1'b0, ver_drop_reg[p]} +
          {1'b0, runt_error_reg[p] || runt_short_reg[p]};
      port_inc[(p*PORT_SLOTS+`ALK_CNT_PFC)*PORT_INC_W] = pfc_reg[p];
      port_inc[(p*PORT_SLOTS+`ALK_CNT_PAUSE)*PORT_INC_W] = pause_reg[p];
      port_inc[(p*PORT_SLOTS+`ALK_CNT_PFC_FORCED)*PORT_INC_W] = forced_reg[p];
      if (ver_reg[p]) begin
        port_inc[(p*PORT_SLOTS+`ALK_CNT_RX_OCTETS)*PORT_INC_W+:RLW] = ver_len_reg[p*RLW+:RLW];
      end
      if (tx_reg[p]) begin
        port_inc[(p*PORT_SLOTS+`ALK_CNT_TX_OCTETS)*PORT_INC_W+:LW] = tx_len_reg[p*LW+:LW];
      end
      if (ver_drop_reg[p]) begin
        port_inc[(p*PORT_SLOTS+`ALK_CNT_DROP_OCTETS)*PORT_INC_W+:RLW] = ver_len_reg[p*RLW+:RLW];
      end
      for (k = 0; k < `ALK_NUM_REASONS; k = k + 1) begin
        port_inc[(p*PORT_SLOTS+`ALK_CNT_REASON+k)*PORT_INC_W] = ver_drop_reg[p] &&
            (ver_reason_reg[p*`ALK_REASON_W+:`ALK_REASON_W] == k[`ALK_REASON_W-1:0]);
      end
      port_inc[(p*PORT_SLOTS+SLOT_RX_ERR)*PORT_INC_W+:2] =
          {1'b0, ver_drop_reg[p] && ver_reason_reg[p*`ALK_REASON_W+:`ALK_REASON_W] ==
          `ALK_DROP_RX_ERR} + {1'b0, runt_error_reg[p]};
      port_inc[(p*PORT_SLOTS+SLOT_RUNT)*PORT_INC_W+:2] =
          {1'b0, ver_drop_reg[p] && ver_reason_reg[p*`ALK_REASON_W+:`ALK_REASON_W] ==
          `ALK_DROP_RUNT} + {1'b0, runt_short_reg[p]};
    end
  end

  // per port and class: counter (p*8+c)*4+j
  always @(*) begin
    class_inc = {WALK_COUNT{1'b0}};
    for (p = 0; p < N; p = p + 1) begin
      for (k = 0; k < NC; k = k + 1) begin
        class_inc[(p*NC+k)*4+`ALK_CNT_CLASS_TX] = tx_reg[p] &&
            (tx_class_reg[p*`ALK_CLASS_W+:`ALK_CLASS_W] == k[`ALK_CLASS_W-1:0]);
        class_inc[(p*NC+k)*4+`ALK_CNT_CLASS_IBUF] = ibuf_reg[p] &&
            (ibuf_class_reg[p*`ALK_CLASS_W+:`ALK_CLASS_W] == k[`ALK_CLASS_W-1:0]);
        class_inc[(p*NC+k)*4+`ALK_CNT_CLASS_OBUF] = obuf_reg[p] &&
            (obuf_class_reg[p*`ALK_CLASS_W+:`ALK_CLASS_W] == k[`ALK_CLASS_W-1:0]);
        class_inc[(p*NC+k)*4+`ALK_CNT_CLASS_HOLD] = hold_reg[p] &&
            (hold_class_reg[p*`ALK_CLASS_W+:`ALK_CLASS_W] == k[`ALK_CLASS_W-1:0]);
      end
    end
  end

  alk_csr_cnt_walk #(
      .COUNT    (WALK_COUNT),
      .ADDR_W   (WALK_ADDR_W),
      .INC_W    (PORT_INC_W),
      .WIDE_MASK(PORT_OCTET_MASK),
      .PAIR_MASK(PORT_PAIR_MASK),
      .WIDE_W   (ACC_W)
  ) u_port_walk (
      .clk     (clk),
      .rst     (rst),
      .clear   (clear),
      .inc     (port_inc),
      .pause   (port_rd_blocked),
      .op_valid(port_op_valid),
      .op_addr (port_op_addr),
      .op_zero (port_op_zero),
      .op_inc  (port_op_inc),
      .clearing(port_walk_clearing)
  );

  alk_csr_cnt_ram #(
      .DEPTH (WALK_COUNT),
      .ADDR_W(WALK_ADDR_W),
      .LANES (1),
      .INC_W (ACC_W),
      .SWEEP (0)
  ) u_port_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (1'b0),
      .op_valid  (port_op_valid),
      .op_addr   (port_op_addr),
      .op_zero   (port_op_zero),
      .op_inc    (port_op_inc),
      .rd_start  (rd_start && rd_group == `ALK_CNT_GROUP_PORT),
      .rd_addr   (rd_addr_reg[WALK_ADDR_W-1:0]),
      .rd_blocked(port_rd_blocked),
      .rd_valid  (port_rd_valid),
      .rd_data   (port_rd_data),
      .clearing  (port_ram_clearing)
  );

  alk_csr_cnt_walk #(
      .COUNT    (WALK_COUNT),
      .ADDR_W   (WALK_ADDR_W),
      .INC_W    (1),
      .WIDE_MASK(32'd0),
      .PAIR_MASK(32'd0),
      .WIDE_W   (ACC_W)
  ) u_class_walk (
      .clk     (clk),
      .rst     (rst),
      .clear   (clear),
      .inc     (class_inc),
      .pause   (class_rd_blocked),
      .op_valid(class_op_valid),
      .op_addr (class_op_addr),
      .op_zero (class_op_zero),
      .op_inc  (class_op_inc),
      .clearing(class_walk_clearing)
  );

  alk_csr_cnt_ram #(
      .DEPTH (WALK_COUNT),
      .ADDR_W(WALK_ADDR_W),
      .LANES (1),
      .INC_W (ACC_W),
      .SWEEP (0)
  ) u_class_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (1'b0),
      .op_valid  (class_op_valid),
      .op_addr   (class_op_addr),
      .op_zero   (class_op_zero),
      .op_inc    (class_op_inc),
      .rd_start  (rd_start && rd_group == `ALK_CNT_GROUP_CLASS),
      .rd_addr   (rd_addr_reg[WALK_ADDR_W-1:0]),
      .rd_blocked(class_rd_blocked),
      .rd_valid  (class_rd_valid),
      .rd_data   (class_rd_data),
      .clearing  (class_ram_clearing)
  );

  // per stream filter and per meter, one record per cycle at most
  assign stream_inc = {
    pst_data_reg[`ALK_PST_RED],
    !pst_data_reg[`ALK_PST_SDU_PASS],
    pst_data_reg[`ALK_PST_SDU_PASS],
    !pst_data_reg[`ALK_PST_PASS],
    pst_data_reg[`ALK_PST_PASS],
    1'b1
  };
  assign meter_inc = {
    pst_data_reg[`ALK_PST_COLOR] == `ALK_COLOR_RED,
    pst_data_reg[`ALK_PST_COLOR] == `ALK_COLOR_YELLOW,
    pst_data_reg[`ALK_PST_COLOR] == `ALK_COLOR_GREEN
  };

  alk_csr_cnt_ram #(
      .DEPTH (`ALK_CNT_STREAMS),
      .ADDR_W(10),
      .LANES (STREAM_LANES),
      .INC_W (1),
      .SWEEP (1),
      .MIRROR(1)
  ) u_stream_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (clear),
      .op_valid  (pst_reg),
      .op_addr   (pst_data_reg[`ALK_PST_FILTER]),
      .op_zero   (1'b0),
      .op_inc    (stream_inc),
      .rd_start  (rd_start && rd_group == `ALK_CNT_GROUP_STREAM),
      .rd_addr   (rd_addr_reg),
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_blocked(),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_valid  (stream_rd_valid),
      .rd_data   (stream_rd_data),
      .clearing  (stream_clearing)
  );

  alk_csr_cnt_ram #(
      .DEPTH (`ALK_CNT_METERS),
      .ADDR_W(8),
      .LANES (METER_LANES),
      .INC_W (1),
      .SWEEP (1),
      .MIRROR(1)
  ) u_meter_ram (
      .clk       (clk),
      .rst       (rst),
      .clear     (clear),
      .op_valid  (pst_reg && pst_data_reg[`ALK_PST_METER_EN]),
      .op_addr   (pst_data_reg[`ALK_PST_METER]),
      .op_zero   (1'b0),
      .op_inc    (meter_inc),
      .rd_start  (rd_start && rd_group == `ALK_CNT_GROUP_METER),
      .rd_addr   (rd_addr_reg[7:0]),
      /* verilator lint_off PINCONNECTEMPTY */
      .rd_blocked(),
      /* verilator lint_on PINCONNECTEMPTY */
      .rd_valid  (meter_rd_valid),
      .rd_data   (meter_rd_data),
      .clearing  (meter_clearing)
  );

  assign clearing = port_walk_clearing || port_ram_clearing || class_walk_clearing ||
      class_ram_clearing || stream_clearing || meter_clearing;

  // fdb counters stay 32-bit registers that wrap; a clear wins over an event of the same cycle
  always @(posedge clk) begin
    if (rst || clear) begin
      global_count_reg <= {(GLOBAL_COUNTERS * 32) {1'b0}};
    end else begin
      for (k = 0; k < GLOBAL_COUNTERS; k = k + 1) begin
        if (global_event_reg[k]) begin
          global_count_reg[k*32+:32] <= global_count_reg[k*32+:32] + 32'd1;
        end
      end
    end
  end

  // read: the selection is held from the start until the group answers
  always @(posedge clk) begin
    if (rst) begin
      global_rd_reg <= 1'b0;
      rd_valid      <= 1'b0;
    end else begin
      global_rd_reg <= rd_start && rd_group == `ALK_CNT_GROUP_GLOBAL;
      rd_valid <= port_rd_valid || class_rd_valid || stream_rd_valid || meter_rd_valid ||
          global_rd_reg;
    end
    if (rd_start) begin
      rd_group_reg <= rd_group;
      rd_addr_reg  <= rd_addr;
      rd_lane_reg  <= rd_lane;
    end
    case (rd_group_reg)
      `ALK_CNT_GROUP_PORT:  rd_data <= port_rd_data;
      `ALK_CNT_GROUP_CLASS: rd_data <= class_rd_data;
      `ALK_CNT_GROUP_STREAM: begin
        rd_data <= 64'd0;
        for (k = 0; k < STREAM_LANES; k = k + 1) begin
          if (rd_lane_reg == k[2:0]) begin
            rd_data <= stream_rd_data[k*64+:64];
          end
        end
      end
      `ALK_CNT_GROUP_METER: begin
        rd_data <= 64'd0;
        for (k = 0; k < METER_LANES; k = k + 1) begin
          if (rd_lane_reg == k[2:0]) begin
            rd_data <= meter_rd_data[k*64+:64];
          end
        end
      end
      default: begin
        rd_data <= 64'd0;
        for (k = 0; k < GLOBAL_COUNTERS; k = k + 1) begin
          if (rd_addr_reg[1:0] == k[1:0]) begin
            rd_data <= {32'd0, global_count_reg[k*32+:32]};
          end
        end
      end
    endcase
  end

endmodule
