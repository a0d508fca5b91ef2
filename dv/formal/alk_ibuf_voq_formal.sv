`include "alk_defs.vh"

module alk_ibuf_voq_formal #(
    parameter NUM_PORTS = 4,
    parameter CELL_W    = 4,
    parameter DESCS     = 8,
    parameter DESC_W    = 3,
    parameter M1_W      = 5
) (
    input wire                                  clk,
    input wire [NUM_PORTS*`ALK_NUM_CLASSES-1:0] obuf_ready,
    input wire                                  grant_valid,
    input wire [               `ALK_PORT_W-1:0] grant_out,
    input wire [              `ALK_CLASS_W-1:0] grant_class,
    input wire                                  enq_valid,
    input wire [               `ALK_PORT_W-1:0] enq_out,
    input wire [              `ALK_CLASS_W-1:0] enq_class,
    input wire [                    CELL_W-1:0] enq_first,
    input wire [                    CELL_W-1:0] enq_last,
    input wire [                      M1_W-1:0] enq_cells_m1,
    input wire [                `ALK_LEN_W-1:0] enq_len,
    input wire                                  enq_de,
    input wire                                  enq_ptp,
    input wire [                    CELL_W-1:0] next_rdata,
    input wire                                  watch
);

  localparam NV = NUM_PORTS * `ALK_NUM_CLASSES;
  localparam OUT_W = $clog2(NUM_PORTS);
  localparam V_W = OUT_W + `ALK_CLASS_W;
  localparam PAY_W = 2 * CELL_W + M1_W + `ALK_LEN_W + 2;
  localparam SEQ_W = 6;

  reg                     rst = 1'b1;
  reg  [ `ALK_SLOT_W-1:0] slot_phase;

  wire                    init_done;
  wire [          NV-1:0] elig;
  wire [          NV-1:0] head_first;
  wire [          NV-1:0] head_last;
  wire [          NV-1:0] elig_after;
  wire                    enq_ready;
  wire                    next_ren;
  wire [      CELL_W-1:0] next_raddr;
  wire                    send_valid;
  wire [      CELL_W-1:0] send_cell;
  wire                    send_first;
  wire                    send_last;
  wire [`ALK_CLASS_W-1:0] send_class;
  wire [ `ALK_PORT_W-1:0] send_out;
  wire [  `ALK_LEN_W-1:0] send_len;
  wire                    send_de;
  wire                    send_ptp;
  wire [      CELL_W-1:0] send_chain_first;
  wire [      CELL_W-1:0] send_chain_last;
  wire [        M1_W-1:0] send_cells_m1;
  wire                    desc_release;

  alk_ibuf_voq #(
      .NUM_PORTS(NUM_PORTS),
      .CELL_W   (CELL_W),
      .DESC_W   (DESC_W),
      .DESCS    (DESCS),
      .M1_W     (M1_W)
  ) dut (
      .clk             (clk),
      .rst             (rst),
      .slot_phase      (slot_phase),
      .init_done       (init_done),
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
      .enq_single      (enq_cells_m1 == {M1_W{1'b0}}),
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

  // reset in the first cycle, then the slot phase runs freely
  always @(posedge clk) begin
    rst <= 1'b0;
    if (rst) begin
      slot_phase <= {`ALK_SLOT_W{1'b0}};
    end else begin
      slot_phase <= slot_phase + 1'b1;
    end
  end

  // the watched VOQ
  (* anyconst *)reg  [V_W-1:0] voq;

  wire [V_W-1:0] grant_voq = {grant_out[OUT_W-1:0], grant_class};
  wire [V_W-1:0] enq_voq = {enq_out[OUT_W-1:0], enq_class};
  wire [V_W-1:0] send_voq = {send_out[OUT_W-1:0], send_class};

  // grants only at phase 7 of a slot, to a VOQ that holds a frame, and only to ports of the build
  always @(*) begin
    if (!rst) begin
      assume (grant_out < NUM_PORTS);
      assume (enq_out < NUM_PORTS);
      if (grant_valid) begin
        assume (slot_phase == 3'd7);
        assume (head_first[grant_voq] || elig[grant_voq]);
      end
    end
  end

  // frames of the watched VOQ numbered at enqueue and at their first cell sent
  wire enq_fire = enq_valid && enq_ready && !rst;
  wire arrive = enq_fire && enq_voq == voq;
  wire depart = send_valid && send_first && send_voq == voq;
  wire [PAY_W-1:0] enq_pay = {enq_ptp, enq_de, enq_len, enq_cells_m1, enq_last, enq_first};
  wire [PAY_W-1:0] send_pay = {
    send_ptp, send_de, send_len, send_cells_m1, send_chain_last, send_chain_first
  };

  reg [SEQ_W-1:0] arrived_reg;
  reg [SEQ_W-1:0] departed_reg;
  reg watching_reg;
  reg [SEQ_W-1:0] watch_seq_reg;
  reg [PAY_W-1:0] watch_pay_reg;
  reg check_reg;
  reg left_reg;
  reg in_frame_reg;
  reg [M1_W-1:0] cells_sent_reg;

  wire depart_watched = depart && watching_reg && departed_reg == watch_seq_reg;
  wire cell_watched = send_valid && send_voq == voq && in_frame_reg;
  wire [M1_W-1:0] watch_cells_m1 = watch_pay_reg[2*CELL_W+:M1_W];

  always @(posedge clk) begin
    if (rst) begin
      arrived_reg  <= {SEQ_W{1'b0}};
      departed_reg <= {SEQ_W{1'b0}};
      watching_reg <= 1'b0;
      check_reg    <= 1'b0;
      left_reg     <= 1'b0;
      in_frame_reg <= 1'b0;
    end else begin
      arrived_reg  <= arrived_reg + {{(SEQ_W - 1) {1'b0}}, arrive};
      departed_reg <= departed_reg + {{(SEQ_W - 1) {1'b0}}, depart};
      if (arrive && watch && !watching_reg) begin
        watching_reg  <= 1'b1;
        watch_seq_reg <= arrived_reg;
        watch_pay_reg <= enq_pay;
      end
      check_reg <= depart_watched;
      if (check_reg) begin
        left_reg <= 1'b1;
      end
      if (depart_watched) begin
        in_frame_reg   <= !send_last;
        cells_sent_reg <= {{(M1_W - 1) {1'b0}}, 1'b1};
      end else if (cell_watched) begin
        in_frame_reg   <= !send_last;
        cells_sent_reg <= cells_sent_reg + 1'b1;
      end
    end
  end

  // No frame leaves that did not arrive, the watched frame leaves in its turn with its own descriptor,
  // and its cells follow its first cell with no other frame of the queue in between.
  always @(*) begin
    if (!rst) begin
      a_no_extra : assert (departed_reg <= arrived_reg);
      if (check_reg) begin
        a_order : assert (send_pay == watch_pay_reg);
      end
      if (depart_watched) begin
        a_single : assert (send_last == (watch_cells_m1 == {M1_W{1'b0}}));
      end
      if (cell_watched) begin
        a_whole : assert (!send_first && (send_last == (cells_sent_reg == watch_cells_m1)));
      end
      c_second : cover (left_reg && watch_seq_reg == 6'd1);
      c_second_long :
      cover (left_reg && watch_seq_reg == 6'd1 && !in_frame_reg && watch_cells_m1 == 5'd1);
    end
    assume (arrived_reg != {SEQ_W{1'b1}});
  end

endmodule
