`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                 clk,
    input logic                 rst,
    input logic                 init_done,
    input logic                 gate_sweep,
    input logic [NUM_PORTS-1:0] s_tail_valid,
    input logic [NUM_PORTS-1:0] s_tail_ready,
    input logic [NUM_PORTS*`ALK_TAIL_W-1:0] s_tail_data,
    input logic [NUM_PORTS-1:0] m_verdict_valid,
    input logic                 m_learn_valid,
    input logic                 m_learn_ready,
    input logic [         63:0] m_learn_data,
    input logic                 s_res_valid,
    input logic                 tbl_cmd_valid,
    input logic [          3:0] tbl_cmd_table,
    input logic                 tbl_done,
    input logic                 pst_valid
);

  logic [1:0] pending_reg;
  logic [3:0] joined_reg;

  // frames joined less verdicts sent, bounded by the stages of the tail phase
  always_ff @(posedge clk) begin
    if (rst) begin
      joined_reg <= 4'd0;
    end else begin
      joined_reg <= joined_reg + |(s_tail_valid & s_tail_ready) - |m_verdict_valid;
    end
  end

  a_one_verdict_per_frame :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) joined_reg <= 4'd13);

  always_ff @(posedge clk) begin
    if (rst) begin
      pending_reg <= 2'd0;
    end else begin
      pending_reg <= pending_reg + (tbl_cmd_valid && (tbl_cmd_table inside {4'd2, 4'd3, 4'd4, 4'd5, 4'd8}))
          - tbl_done;
    end
  end

  a_tail_ready_with_valid :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (s_tail_ready & ~s_tail_valid) == '0);

  a_one_join :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(s_tail_ready));

  a_one_verdict :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(m_verdict_valid));

  a_learn_stable :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      m_learn_valid && !m_learn_ready |=> m_learn_valid && $stable(
      m_learn_data
  ));

  // The unit's reset is a registered copy, which starts at 0 rather than X in a two-state build, so
  // the sweep check waits for the first reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_gate_sweep_copy :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen) gate_sweep == !init_done);

  a_no_result_in_init :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !init_done |-> !s_res_valid);

  a_done_answers_command :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) tbl_done |-> pending_reg == 2'd1);

  a_pst_with_verdict :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pst_valid |-> |m_verdict_valid);

  a_one_command_at_a_time :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pending_reg <= 2'd1);

  // the meter takes the forwarded length width, so a longer frame must come flagged too long
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tail_length
    logic [`ALK_TAIL_W-1:0] tail;

    assign tail = s_tail_data[p*`ALK_TAIL_W+:`ALK_TAIL_W];

    a_long_flagged :
    assert property (@(posedge clk) disable iff (rst !== 1'b0)
        s_tail_valid[p] && !tail[`ALK_TAIL_LONG] |-> tail[`ALK_TAIL_LEN] < (1 << `ALK_LEN_W));
  end

endmodule

module alk_psfp_head_chk (
    input logic clk,
    input logic rst,
    input logic h1_valid_reg,
    input logic h3_valid_reg,
    input logic tbl_sid_en,
    input logic tbl_filter_en
);

  // table access only takes memory cycles the lookups leave free
  a_sid_port_free :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) h1_valid_reg |-> !tbl_sid_en);

  a_filter_port_free :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) h3_valid_reg |-> !tbl_filter_en);

endmodule

module alk_psfp_tail_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                 clk,
    input logic                 rst,
    input logic [NUM_PORTS-1:0] queue_wr_valid,
    input logic [NUM_PORTS-1:0] queue_wr_ready,
    input logic [NUM_PORTS-1:0] tail_valid,
    input logic [NUM_PORTS-1:0] tail_ready,
    input logic [NUM_PORTS-1:0] queue_valid,
    input logic [NUM_PORTS-1:0] request,
    input logic                 meter_read,
    input logic                 meter_grant_ok,
    input logic                 meter_busy_hit
);

  // a tail report is held until taken, so a request formed a cycle ahead still finds its tail
  // and its queued result
  a_tail_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) ($past(
      tail_valid & ~tail_ready
  ) & ~tail_valid) == '0);

  a_request_current :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (request & ~(tail_valid & queue_valid)) == '0);

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (queue_wr_valid & ~queue_wr_ready) == '0);

  // a metered frame reads its meter only in a free cycle and never while the meter is updated
  a_meter_read_slot :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) meter_read |-> $past(
      meter_grant_ok
  ) && !$past(
      meter_busy_hit
  ));

endmodule

module alk_psfp_gate_step_chk (
    input logic       clk,
    input logic       rst,
    input logic       scan,
    input logic [7:0] scan_gate,
    input logic       commit_busy,
    input logic [7:0] commit_gate
);

  // the step sequencer works on no gate that the commit sequencer has yet to reach
  a_step_behind_commit :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) scan && commit_busy && (commit_gate <= scan_gate) |=> scan);

endmodule

module alk_psfp_gate_chk (
    input logic clk,
    input logic rst,
    input logic step_pending,
    input logic step_apply,
    input logic step_armed,
    input logic all_switched,
    input logic phase,
    input logic sum_pool_grant,
    input logic sum_clean,
    input logic sum_read,
    input logic tbl_pool_write
);

  // every gate has taken its stepped walk when an announced step applies
  a_step_ready :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) step_apply && step_pending |-> step_armed && all_switched);

  // the sums are read only while they match the pool, and the pool does not change under a step
  a_sum_read_clean :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) sum_read |-> sum_clean);

  a_no_pool_write_in_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) step_pending |-> !tbl_pool_write);

  a_sum_pool_even :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) sum_pool_grant |-> !phase);

endmodule


module alk_psfp_meter_chk (
    input logic       clk,
    input logic       rst,
    input logic       sweep_active,
    input logic       frame_read,
    input logic [7:0] frame_meter,
    input logic       tbl_waiting,
    input logic       tbl_write,
    input logic [7:0] tbl_meter
);

  // once a meter write waits, frames of its meter read only after the write
  a_meter_write_first :
  assert property (@(posedge clk) disable iff (rst) frame_read && tbl_waiting && $past(
      tbl_waiting
  ) && tbl_write |-> frame_meter != tbl_meter)
  else $error("frame of meter %0d read while a write to it waited", tbl_meter);

  // a meter write waits for one write back and one grant
  a_meter_write_bounded :
  assert property (@(posedge clk) disable iff (rst || sweep_active) tbl_waiting [* 16] |=> !tbl_waiting)
  else $error("meter table access waited more than 16 cycles");

endmodule

bind alk_psfp alk_psfp_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_psfp_chk (
    .clk(clk),
    .rst(rst_local),
    .init_done(init_done),
    .gate_sweep(gate_sweep_reg),
    .s_tail_valid(s_tail_valid),
    .s_tail_ready(s_tail_ready),
    .s_tail_data(s_tail_data),
    .m_verdict_valid(m_verdict_valid),
    .m_learn_valid(m_learn_valid),
    .m_learn_ready(m_learn_ready),
    .m_learn_data(m_learn_data),
    .s_res_valid(s_res_valid),
    .tbl_cmd_valid(tbl_cmd_valid),
    .tbl_cmd_table(tbl_cmd_table),
    .tbl_done(tbl_done),
    .pst_valid(pst_valid)
);

bind alk_psfp_head alk_psfp_head_chk u_head_chk (
    .clk(clk),
    .rst(rst),
    .h1_valid_reg(h1_valid_reg),
    .h3_valid_reg(h3_valid_reg),
    .tbl_sid_en(tbl_sid_en),
    .tbl_filter_en(tbl_filter_en)
);

bind alk_psfp_join alk_psfp_tail_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_tail_chk (
    .clk(clk),
    .rst(rst),
    .queue_wr_valid(s_queue_valid),
    .queue_wr_ready(queue_wr_ready),
    .tail_valid(s_tail_valid),
    .tail_ready(s_tail_ready),
    .queue_valid(queue_rd_valid),
    .request(request_reg),
    .meter_read(decide_valid_reg && decide_queue_reg[`ALK_PSQ_METER_EN]),
    .meter_grant_ok(meter_grant_ok),
    .meter_busy_hit(join_grant_any && join_queue[`ALK_PSQ_METER_EN] && meter_busy[join_queue[`ALK_PSQ_METER+:MW]])
);

bind alk_psfp_gate alk_psfp_gate_chk u_gate_chk (
    .clk(clk),
    .rst(rst),
    .step_pending(step_pending),
    .step_apply(step_apply),
    .step_armed(step_armed),
    .all_switched(&switched_reg),
    .phase(phase_reg),
    .sum_pool_grant(sum_pool_grant),
    .sum_clean(sum_clean),
    .sum_read(sum_read),
    .tbl_pool_write(tbl_pool_grant && tbl_write)
);

bind alk_psfp_gate_step alk_psfp_gate_step_chk u_step_chk (
    .clk(clk),
    .rst(rst),
    .scan(a_state_reg == A_SCAN),
    .scan_gate(a_gate_reg),
    .commit_busy(commit_busy),
    .commit_gate(commit_gate)
);

bind alk_psfp_meter alk_psfp_meter_chk u_meter_chk (
    .clk(clk),
    .rst(rst),
    .sweep_active(sweep_active),
    .frame_read(frame_read),
    .frame_meter(8'(frame_meter)),
    .tbl_waiting(tbl_state_reg == T_WAIT),
    .tbl_write(tbl_write),
    .tbl_meter(8'(tbl_meter))
);
