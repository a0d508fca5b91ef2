`include "alk_defs.vh"

module alk_csr_counters #(
    parameter NUM_PORTS = 16
) (
    input  wire                            clk,
    input  wire                            rst,
    input  wire                            clear,
    input  wire [           NUM_PORTS-1:0] verdict_valid,
    input  wire [NUM_PORTS*`ALK_VER_W-1:0] verdict_data,
    input  wire [           NUM_PORTS-1:0] ibuf_evt_drop,
    input  wire [           NUM_PORTS-1:0] obuf_evt_discard,
    input  wire [           NUM_PORTS-1:0] commit_valid,
    input  wire                            fdb_evt_learn,
    input  wire                            fdb_evt_learn_drop,
    input  wire                            fdb_evt_age,
    input  wire                            rd_start,
    input  wire [                     3:0] rd_port,
    input  wire                            rd_global,
    input  wire [                     4:0] rd_index,
    output reg  [                    31:0] rd_data
);

  localparam N = NUM_PORTS;
  localparam NR = `ALK_NUM_REASONS;
  localparam PORT_COUNTERS = 4 + NR;

  // counter index within a port
  localparam IDX_RX = 0;
  localparam IDX_TX = 1;
  localparam IDX_IBUF_DROP = 2;
  localparam IDX_OBUF_DISCARD = 3;
  localparam IDX_REASON = 4;

  localparam GLOBAL_COUNTERS = 3;

  reg     [                 N-1:0] rx_event_reg;
  reg     [                 N-1:0] drop_event_reg;
  reg     [   N*`ALK_REASON_W-1:0] reason_reg;
  reg     [                 N-1:0] ibuf_event_reg;
  reg     [                 N-1:0] obuf_event_reg;
  reg     [                 N-1:0] tx_event_reg;
  reg     [                   2:0] global_event_reg;

  reg     [N*PORT_COUNTERS*32-1:0] port_count_reg;
  reg     [GLOBAL_COUNTERS*32-1:0] global_count_reg;
  reg     [  PORT_COUNTERS*32-1:0] port_slice_reg;
  reg     [GLOBAL_COUNTERS*32-1:0] global_slice_reg;
  reg                              global_sel_reg;
  reg     [                   4:0] index_reg;
  reg                              select_valid_reg;

  integer                          p;
  integer                          k;

  // events are registered once before the adders
  always @(posedge clk) begin
    if (rst) begin
      rx_event_reg     <= {N{1'b0}};
      drop_event_reg   <= {N{1'b0}};
      reason_reg       <= {(N * `ALK_REASON_W) {1'b0}};
      ibuf_event_reg   <= {N{1'b0}};
      obuf_event_reg   <= {N{1'b0}};
      tx_event_reg     <= {N{1'b0}};
      global_event_reg <= 3'b000;
    end else begin
      for (p = 0; p < N; p = p + 1) begin
        rx_event_reg[p] <= verdict_valid[p];
        drop_event_reg[p] <= verdict_valid[p] && verdict_data[p*`ALK_VER_W+`ALK_VER_DROP];
        reason_reg[p*`ALK_REASON_W+:`ALK_REASON_W] <= verdict_data[p*`ALK_VER_W+1+:`ALK_REASON_W];
      end
      ibuf_event_reg   <= ibuf_evt_drop;
      obuf_event_reg   <= obuf_evt_discard;
      tx_event_reg     <= commit_valid;
      global_event_reg <= {fdb_evt_age, fdb_evt_learn_drop, fdb_evt_learn};
    end
  end

  // counters wrap at 2**32; a clear wins over an event of the same cycle
  always @(posedge clk) begin
    if (rst || clear) begin
      for (k = 0; k < N * PORT_COUNTERS; k = k + 1) begin
        port_count_reg[k*32+:32] <= 32'd0;
      end
      global_count_reg <= {(GLOBAL_COUNTERS * 32) {1'b0}};
    end else begin
      for (p = 0; p < N; p = p + 1) begin
        if (rx_event_reg[p]) begin
          port_count_reg[(p*PORT_COUNTERS+IDX_RX)*32+:32] <=
              port_count_reg[(p*PORT_COUNTERS+IDX_RX)*32+:32] + 32'd1;
        end
        if (tx_event_reg[p]) begin
          port_count_reg[(p*PORT_COUNTERS+IDX_TX)*32+:32] <=
              port_count_reg[(p*PORT_COUNTERS+IDX_TX)*32+:32] + 32'd1;
        end
        if (ibuf_event_reg[p]) begin
          port_count_reg[(p*PORT_COUNTERS+IDX_IBUF_DROP)*32+:32] <=
              port_count_reg[(p*PORT_COUNTERS+IDX_IBUF_DROP)*32+:32] + 32'd1;
        end
        if (obuf_event_reg[p]) begin
          port_count_reg[(p*PORT_COUNTERS+IDX_OBUF_DISCARD)*32+:32] <=
              port_count_reg[(p*PORT_COUNTERS+IDX_OBUF_DISCARD)*32+:32] + 32'd1;
        end
        for (k = 0; k < NR; k = k + 1) begin
          if (drop_event_reg[p] && reason_reg[p*`ALK_REASON_W+:`ALK_REASON_W] == k[`ALK_REASON_W-1:0]) begin
            port_count_reg[(p*PORT_COUNTERS+IDX_REASON+k)*32+:32] <=
                port_count_reg[(p*PORT_COUNTERS+IDX_REASON+k)*32+:32] + 32'd1;
          end
        end
      end
      for (k = 0; k < GLOBAL_COUNTERS; k = k + 1) begin
        if (global_event_reg[k]) begin
          global_count_reg[k*32+:32] <= global_count_reg[k*32+:32] + 32'd1;
        end
      end
    end
  end

  // read in two registered steps: the port first, then the counter within it
  always @(posedge clk) begin
    if (rst) begin
      select_valid_reg <= 1'b0;
      global_sel_reg   <= 1'b0;
      index_reg        <= 5'd0;
      rd_data          <= 32'd0;
    end else begin
      select_valid_reg <= rd_start;
      if (rd_start) begin
        port_slice_reg <= {(PORT_COUNTERS * 32) {1'b0}};
        for (p = 0; p < N; p = p + 1) begin
          if (rd_port == p[3:0]) begin
            port_slice_reg <= port_count_reg[p*PORT_COUNTERS*32+:PORT_COUNTERS*32];
          end
        end
        global_slice_reg <= global_count_reg;
        global_sel_reg   <= rd_global;
        index_reg        <= rd_index;
      end
      if (select_valid_reg) begin
        rd_data <= 32'd0;
        if (global_sel_reg) begin
          for (k = 0; k < GLOBAL_COUNTERS; k = k + 1) begin
            if (index_reg == k[4:0]) begin
              rd_data <= global_slice_reg[k*32+:32];
            end
          end
        end else begin
          for (k = 0; k < PORT_COUNTERS; k = k + 1) begin
            if (index_reg == k[4:0]) begin
              rd_data <= port_slice_reg[k*32+:32];
            end
          end
        end
      end
    end
  end

endmodule
