module alk_psfp_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 init_done,
    input logic [NUM_PORTS-1:0] queue_wr_valid,
    input logic [NUM_PORTS-1:0] queue_wr_ready,
    input logic [NUM_PORTS-1:0] s_tail_valid,
    input logic [NUM_PORTS-1:0] s_tail_ready,
    input logic [NUM_PORTS-1:0] m_verdict_valid,
    input logic                 m_learn_valid,
    input logic                 m_learn_ready,
    input logic [         63:0] m_learn_data,
    input logic                 s_res_valid,
    input logic                 h1_valid_reg,
    input logic                 h3_valid_reg,
    input logic                 tbl_sid_en,
    input logic                 tbl_filter_en,
    input logic                 tbl_cmd_valid,
    input logic [          3:0] tbl_cmd_table,
    input logic                 tbl_done
);

  logic [1:0] pending_reg;
  logic [2:0] joined_reg;

  // frames joined less verdicts sent, bounded by the two verdict stages
  always_ff @(posedge clk) begin
    if (rst) begin
      joined_reg <= 3'd0;
    end else begin
      joined_reg <= joined_reg + |(s_tail_valid & s_tail_ready) - |m_verdict_valid;
    end
  end

  a_one_verdict_per_frame :
  assert property (@(posedge clk) disable iff (rst) joined_reg <= 3'd2);

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_reg <= 2'd0;
    end else begin
      pending_reg <= pending_reg + (tbl_cmd_valid && (tbl_cmd_table == 4'd2 || tbl_cmd_table == 4'd3))
          - tbl_done;
    end
  end

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst) (queue_wr_valid & ~queue_wr_ready) == '0);

  a_tail_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst) (s_tail_ready & ~s_tail_valid) == '0);

  a_one_join :
  assert property (@(posedge clk) disable iff (rst) $onehot0(s_tail_ready));

  a_one_verdict :
  assert property (@(posedge clk) disable iff (rst) $onehot0(m_verdict_valid));

  a_learn_stable :
  assert property (@(posedge clk) disable iff (rst)
      m_learn_valid && !m_learn_ready |=> m_learn_valid && $stable(
      m_learn_data
  ));

  a_no_result_in_init :
  assert property (@(posedge clk) disable iff (rst) !init_done |-> !s_res_valid);

  // table access only takes memory cycles the lookups leave free
  a_sid_port_free :
  assert property (@(posedge clk) disable iff (rst) h1_valid_reg |-> !tbl_sid_en);

  a_filter_port_free :
  assert property (@(posedge clk) disable iff (rst) h3_valid_reg |-> !tbl_filter_en);

  a_done_answers_command :
  assert property (@(posedge clk) disable iff (rst) tbl_done |-> pending_reg == 2'd1);

  a_one_command_at_a_time :
  assert property (@(posedge clk) disable iff (rst) pending_reg <= 2'd1);

endmodule

bind alk_psfp alk_psfp_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_psfp_chk (
    .clk            (clk),
    .rst            (rst),
    .init_done      (init_done),
    .queue_wr_valid (queue_wr_valid),
    .queue_wr_ready (queue_wr_ready),
    .s_tail_valid   (s_tail_valid),
    .s_tail_ready   (s_tail_ready),
    .m_verdict_valid(m_verdict_valid),
    .m_learn_valid  (m_learn_valid),
    .m_learn_ready  (m_learn_ready),
    .m_learn_data   (m_learn_data),
    .s_res_valid    (s_res_valid),
    .h1_valid_reg   (h1_valid_reg),
    .h3_valid_reg   (h3_valid_reg),
    .tbl_sid_en     (tbl_sid_en),
    .tbl_filter_en  (tbl_filter_en),
    .tbl_cmd_valid  (tbl_cmd_valid),
    .tbl_cmd_table  (tbl_cmd_table),
    .tbl_done       (tbl_done)
);
