`include "alk_defs.vh"

module alk_ibuf_voq_props #(
    parameter int NUM_PORTS = 16,
    parameter int CELL_W    = 10,
    parameter int M1_W      = 5
) (
    input logic                    clk,
    input logic                    rst,
    input logic                    enq_valid,
    input logic                    enq_ready,
    input logic [ `ALK_PORT_W-1:0] enq_out,
    input logic [`ALK_CLASS_W-1:0] enq_class,
    input logic [      CELL_W-1:0] enq_first,
    input logic [      CELL_W-1:0] enq_last,
    input logic [        M1_W-1:0] enq_cells_m1,
    input logic [  `ALK_LEN_W-1:0] enq_len,
    input logic                    enq_de,
    input logic                    enq_ptp,
    input logic                    send_valid,
    input logic                    send_first,
    input logic                    send_last,
    input logic [`ALK_CLASS_W-1:0] send_class,
    input logic [ `ALK_PORT_W-1:0] send_out,
    input logic [  `ALK_LEN_W-1:0] send_len,
    input logic                    send_de,
    input logic                    send_ptp,
    input logic [      CELL_W-1:0] send_chain_first,
    input logic [      CELL_W-1:0] send_chain_last,
    input logic [        M1_W-1:0] send_cells_m1
);

  localparam int NV = NUM_PORTS * `ALK_NUM_CLASSES;
  localparam int PAY_W = 2 * CELL_W + M1_W + `ALK_LEN_W + 2;

  typedef logic [PAY_W-1:0] pay_t;

  // descriptors of every VOQ in enqueue order
  pay_t queue[NV][$];
  logic check;
  pay_t expected;
  logic empty_take;
  logic [NV-1:0] in_frame;
  logic [M1_W-1:0] cells_sent[NV];
  logic [M1_W-1:0] cells_m1[NV];
  logic cell_ok;
  logic last_check;
  logic [`ALK_PORT_W+`ALK_CLASS_W-1:0] last_voq;

  wire [`ALK_PORT_W+`ALK_CLASS_W-1:0] enq_voq = {enq_out, enq_class};
  wire [`ALK_PORT_W+`ALK_CLASS_W-1:0] send_voq = {send_out, send_class};
  pay_t enq_pay;
  pay_t send_pay;

  assign enq_pay = {enq_ptp, enq_de, enq_len, enq_cells_m1, enq_last, enq_first};
  assign send_pay = {send_ptp, send_de, send_len, send_cells_m1, send_chain_last, send_chain_first};

  // the units run from random state until their first reset
  logic reset_seen = 1'b0;

  always_ff @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  always_ff @(posedge clk) begin
    pay_t head;
    check      <= 1'b0;
    empty_take <= 1'b0;
    cell_ok    <= 1'b1;
    if (rst) begin
      for (int v = 0; v < NV; v++) queue[v].delete();
      in_frame <= '0;
    end else begin
      if (enq_valid && enq_ready) queue[enq_voq].push_back(enq_pay);

      // a first cell takes the oldest descriptor, whose fields follow a cycle later
      if (send_valid && send_first) begin
        if (queue[send_voq].size() == 0) begin
          empty_take <= 1'b1;
        end else begin
          head = queue[send_voq].pop_front();
          check              <= 1'b1;
          expected           <= head;
          cells_m1[send_voq] <= head[2*CELL_W+:M1_W];
        end
        cell_ok <= !in_frame[send_voq];
        in_frame[send_voq] <= !send_last;
        cells_sent[send_voq] <= '0;
        last_check <= send_last;
        last_voq <= send_voq;
      end else if (send_valid) begin
        cell_ok <= in_frame[send_voq] && (send_last == (cells_sent[send_voq] + 1'b1 == cells_m1[send_voq]));
        in_frame[send_voq] <= !send_last;
        cells_sent[send_voq] <= cells_sent[send_voq] + 1'b1;
      end
    end
  end

  wire single_ok = !check || (last_check == (cells_m1[last_voq] == '0));

  a_voq_no_extra :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen) !empty_take);

  a_voq_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen) check |-> send_pay == expected);

  a_voq_frame_whole :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen) cell_ok && single_ok);

endmodule

bind alk_ibuf_voq alk_ibuf_voq_props #(
    .NUM_PORTS(NUM_PORTS),
    .CELL_W   (CELL_W),
    .M1_W     (M1_W)
) u_alk_ibuf_voq_props (
    .clk             (clk),
    .rst             (rst),
    .enq_valid       (enq_valid),
    .enq_ready       (enq_ready),
    .enq_out         (enq_out),
    .enq_class       (enq_class),
    .enq_first       (enq_first),
    .enq_last        (enq_last),
    .enq_cells_m1    (enq_cells_m1),
    .enq_len         (enq_len),
    .enq_de          (enq_de),
    .enq_ptp         (enq_ptp),
    .send_valid      (send_valid),
    .send_first      (send_first),
    .send_last       (send_last),
    .send_class      (send_class),
    .send_out        (send_out),
    .send_len        (send_len),
    .send_de         (send_de),
    .send_ptp        (send_ptp),
    .send_chain_first(send_chain_first),
    .send_chain_last (send_chain_last),
    .send_cells_m1   (send_cells_m1)
);
