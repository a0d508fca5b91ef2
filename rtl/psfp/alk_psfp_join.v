`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_join #(
    parameter NUM_PORTS = 16
) (
    input  wire                                 clk,
    input  wire                                 rst,
    input  wire [                NUM_PORTS-1:0] s_queue_valid,
    input  wire [               `ALK_PSQ_W-1:0] s_queue_data,
    input  wire [                NUM_PORTS-1:0] s_tail_valid,
    output wire [                NUM_PORTS-1:0] s_tail_ready,
    input  wire [    NUM_PORTS*`ALK_TAIL_W-1:0] s_tail_data,
    input  wire                                 meter_grant_ok,
    input  wire                                 meter_grant_ok_next,
    input  wire                                 meter_hold_next,
    input  wire [               `ALK_MTR_W-1:0] meter_hold,
    input  wire [          `ALK_MTR_METERS-1:0] meter_busy,
    input  wire [           `ALK_MTR_DEPTH-1:0] meter_stage_metered,
    input  wire [`ALK_MTR_DEPTH*`ALK_MTR_W-1:0] meter_stage_meters,
    output wire                                 decide_valid,
    output wire [              `ALK_PORT_W-1:0] decide_port,
    output wire [              `ALK_TAIL_W-1:0] decide_tail,
    output wire [               `ALK_PSQ_W-1:0] decide_queue
);

  localparam N = NUM_PORTS;
  localparam PW = `ALK_PORT_W;
  localparam MW = `ALK_MTR_W;
  localparam DEPTH = `ALK_MTR_DEPTH;
  localparam QUEUE_W = `ALK_PSQ_W;
  localparam QUEUE_ADDR_W = 3;

  // per-port queues
  wire [                 N-1:0] queue_wr_ready;
  wire [                 N-1:0] queue_rd_valid;
  wire [                 N-1:0] queue_rd_ready;
  wire [         N*QUEUE_W-1:0] queue_rd_data;
  wire [N*(QUEUE_ADDR_W+1)-1:0] queue_count;

  genvar p;
  generate
    for (p = 0; p < N; p = p + 1) begin : g_queue
      alk_fifo #(
          .WIDTH (QUEUE_W),
          .ADDR_W(QUEUE_ADDR_W)
      ) u_queue (
          .clk     (clk),
          .rst     (rst),
          .wr_valid(s_queue_valid[p]),
          .wr_ready(queue_wr_ready[p]),
          .wr_data (s_queue_data),
          .rd_valid(queue_rd_valid[p]),
          .rd_ready(queue_rd_ready[p]),
          .rd_data (queue_rd_data[p*QUEUE_W+:QUEUE_W]),
          .count   (queue_count[p*(QUEUE_ADDR_W+1)+:QUEUE_ADDR_W+1])
      );
    end
  endgenerate

  // queue status, the busy meters and the grant slot of the cycle are watched by the bound
  // checker only
  wire unused_queue = &{1'b0, queue_wr_ready, queue_count, meter_busy, meter_grant_ok};

  reg decide_valid_reg;
  reg [PW-1:0] decide_port_reg;
  reg [`ALK_TAIL_W-1:0] decide_tail_reg;
  reg [QUEUE_W-1:0] decide_queue_reg;

  // Requests are formed a cycle ahead, for the grant slot and the meter pipeline of the next
  // cycle, so the arbiter starts from registers. A head frame's meter is busy in the next cycle
  // when it is in the first eleven stages now or in the frame being read now. A port granted in
  // this cycle asks again only in the cycle after the next, once its new heads are seen.
  wire [N-1:0] join_grant;
  wire [PW-1:0] join_idx;
  wire join_grant_any;
  reg [N-1:0] request_reg;

  generate
    for (p = 0; p < N; p = p + 1) begin : g_request
      wire    [MW-1:0] head_meter = queue_rd_data[p*QUEUE_W+`ALK_PSQ_METER+:MW];
      wire             head_metered = queue_rd_data[p*QUEUE_W+`ALK_PSQ_METER_EN];
      reg              head_busy;
      integer          st;

      always @(*) begin
        head_busy = (meter_hold_next && (meter_hold == head_meter)) ||
            (decide_valid_reg && decide_queue_reg[`ALK_PSQ_METER_EN] &&
            (decide_queue_reg[`ALK_PSQ_METER+:MW] == head_meter));
        for (st = 0; st < DEPTH - 1; st = st + 1) begin
          head_busy = head_busy || (meter_stage_metered[st] && (meter_stage_meters[st*MW+:MW] == head_meter));
        end
      end

      always @(posedge clk) begin
        if (rst) begin
          request_reg[p] <= 1'b0;
        end else begin
          request_reg[p] <= s_tail_valid[p] && queue_rd_valid[p] && !join_grant[p] &&
              (!head_metered || (meter_grant_ok_next && !head_busy));
        end
      end
    end
  endgenerate

  alk_rr_arb #(
      .N    (N),
      .IDX_W(PW)
  ) u_join_arb (
      .clk      (clk),
      .rst      (rst),
      .req      (request_reg),
      .advance  (join_grant_any),
      .grant    (join_grant),
      .grant_idx(join_idx),
      .grant_any(join_grant_any)
  );

  assign s_tail_ready   = join_grant;
  assign queue_rd_ready = join_grant;

  reg     [`ALK_TAIL_W-1:0] join_tail;
  reg     [    QUEUE_W-1:0] join_queue;
  integer                   i;

  always @(*) begin
    join_tail  = {`ALK_TAIL_W{1'b0}};
    join_queue = {QUEUE_W{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      join_tail = join_tail | (s_tail_data[i*`ALK_TAIL_W+:`ALK_TAIL_W] & {`ALK_TAIL_W{join_grant[i]}});
      join_queue = join_queue | (queue_rd_data[i*QUEUE_W+:QUEUE_W] & {QUEUE_W{join_grant[i]}});
    end
  end

  // joined frame, stage 0 of the tail
  always @(posedge clk) begin
    if (rst) begin
      decide_valid_reg <= 1'b0;
    end else begin
      decide_valid_reg <= join_grant_any;
    end
  end

  always @(posedge clk) begin
    if (join_grant_any) begin
      decide_port_reg  <= join_idx;
      decide_tail_reg  <= join_tail;
      decide_queue_reg <= join_queue;
    end
  end

  assign decide_valid = decide_valid_reg;
  assign decide_port  = decide_port_reg;
  assign decide_tail  = decide_tail_reg;
  assign decide_queue = decide_queue_reg;

endmodule
