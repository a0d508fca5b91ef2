module alk_time_replica_chk (
    input logic         clk,
    input logic         rst,
    input logic         mark_valid,
    input logic         mark_ready,
    input logic [109:0] mark_data,
    input logic [ 79:0] mac_time,
    input logic [ 63:0] mac_sched_ns,
    input logic [  3:0] mac_epoch,
    input logic         mac_step_pending,
    input logic [ 63:0] mac_step_at,
    input logic [210:0] step_data,
    input logic         load_now,
    input logic         apply,
    input logic         mac_time_valid
);

  a_mark_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      mark_valid && !mark_ready |=> mark_valid && $stable(mark_data))
  else $error("replica mark withdrawn before the crossing took it");

  // the slew is limited so that a locked replica never runs backwards within an epoch
  a_monotonic :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      mac_time_valid && $past(mac_time_valid) && mac_epoch == $past(mac_epoch)
      |-> mac_time > $past(mac_time) || mac_time == $past(mac_time))
  else $error("locked replica ran backwards");

  a_ns_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) mac_time[31:0] < 32'd1000000000)
  else $error("replica ns field out of range");

  a_invalid_in_reset :
  assert property (@(posedge clk) rst |=> !mac_time_valid)
  else $error("replica valid during port reset");

  // the old epoch never shows the step instant or later
  a_step_not_early :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      mac_time_valid && mac_step_pending |-> mac_sched_ns < mac_step_at)
  else $error("replica reached the step instant without applying the step");

  // a valid replica changes epoch only by its own step, by one, with the offset on its count
  a_epoch_by_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      mac_time_valid && $past(mac_time_valid) && mac_epoch != $past(mac_epoch)
      |-> $past(apply) && mac_epoch == $past(mac_epoch) + 4'd1
          && (mac_sched_ns - $past(mac_sched_ns) - step_data[127:64]) < 64'd256
          && $past(mac_sched_ns) < mac_step_at
          && mac_sched_ns - step_data[127:64] >= mac_step_at)
  else $error("replica epoch changed without its step, or the step was not exact");

  a_apply_pending :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) apply |-> mac_step_pending && !load_now)
  else $error("replica applied a step that does not follow its epoch");

  a_pending_ends :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) apply |=> !mac_step_pending)
  else $error("step still pending after the replica applied it");

  a_schedule_matches :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      mac_time_valid |-> mac_sched_ns == mac_time[79:32] * 64'd1000000000 + mac_time[31:0])
  else $error("replica schedule time differs from its seconds and ns");

endmodule

module alk_time_loop_chk (
    input logic clk,
    input logic rst,
    input logic corr_valid,
    input logic corr_ready,
    input logic set_event,
    input logic fresh,
    input logic take,
    input logic start_load,
    input logic straddle,
    input logic mismatch_reg,
    input logic s4_near_reg,
    input logic lock
);

  a_corr_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) corr_valid && !corr_ready |=> corr_valid)
  else $error("correction request dropped before the crossing took it");

  a_set_unlocks :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) set_event |=> !lock)
  else $error("replica loop kept its lock across a time set");

  a_straddle_dropped :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) take && straddle |-> mismatch_reg && start_load)
  else $error("a mark that straddles a step entered the loop");

  a_no_load_near_step :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) start_load |-> !s4_near_reg)
  else $error("replica load started from a sample close before a step");

  c_straddle : cover property (@(posedge clk) disable iff (rst !== 1'b0) fresh && straddle);

endmodule

module alk_time_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                   clk_core,
    input logic                   rst_core,
    input logic                   ts_rd_req,
    input logic                   ts_rd_valid,
    input logic [127:0]           ts_rd_data,
    input logic [2*NUM_PORTS-1:0] ts_pending,
    input logic [3:0]             ts_rd_port,
    input logic                   ts_rd_dir,
    input logic [111:0]           time_now
);

  a_read_answer :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) ts_rd_valid == $past(ts_rd_req))
  else $error("time stamp read not answered exactly one cycle later");

  a_read_empty :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      ts_rd_req && ({ts_rd_port, ts_rd_dir} >= 2 * NUM_PORTS || !ts_pending[{ts_rd_port, ts_rd_dir}])
      |=> !ts_rd_data[127])
  else $error("read of an empty time stamp queue returned a valid entry");

  a_read_full :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      ts_rd_req && {ts_rd_port, ts_rd_dir} < 2 * NUM_PORTS && ts_pending[{ts_rd_port, ts_rd_dir}]
      |=> ts_rd_data[127])
  else $error("read of a pending time stamp queue returned no entry");

  a_master_ns_range :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) time_now[63:32] < 32'd1000000000)
  else $error("master ns field out of range");

endmodule

// Egress time stamp records of every port, from the MAC half into the core. When the core half
// enters reset a drain's length after the MAC half, every record written must have been taken.
// The unit stages of the port slices are copied here.
module alk_time_drain_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                 clk_core,
    input logic [NUM_PORTS-1:0] mac_clk,
    input logic [NUM_PORTS-1:0] port_rst_mac,
    input logic [NUM_PORTS-1:0] port_rst_core,
    input logic [NUM_PORTS-1:0] s_txts_valid,
    input logic [NUM_PORTS-1:0] tx_cross_valid
);

  localparam int DRAIN = 16;

  logic [NUM_PORTS-1:0] core_local;

  always_ff @(posedge clk_core) core_local <= port_rst_core;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    logic mac_local;
    int   pushed;
    int   taken;
    int   mac_reset_cycles;
    bit   armed;

    initial armed = 1'b0;

    always_ff @(posedge mac_clk[p]) begin
      mac_local <= port_rst_mac[p];
      if (s_txts_valid[p] === 1'b1 && mac_local === 1'b0) pushed <= pushed + 1;
    end

    always_ff @(posedge clk_core) begin
      if (mac_local !== 1'b1) mac_reset_cycles <= 0;
      else mac_reset_cycles <= mac_reset_cycles + 1;
      if (core_local[p] === 1'b1 && mac_local === 1'b1) begin
        taken <= pushed;
        armed <= 1'b1;
      end else if (tx_cross_valid[p] === 1'b1) begin
        taken <= taken + 1;
      end
    end

    a_records_taken :
    assert property (@(posedge clk_core)
        armed && $rose(core_local[p]) && mac_reset_cycles >= DRAIN |->
        taken == pushed)
    else $error("port %0d: %0d egress time stamp records lost when the core half entered reset", p,
                pushed - taken);
  end

endmodule

bind alk_time_replica alk_time_replica_chk u_chk (.*);
bind alk_time_loop alk_time_loop_chk u_chk (.*);
bind alk_time alk_time_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_chk (
    .*,
    .rst_core(rst_core_local)
);

bind alk_time alk_time_drain_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_drain_chk (
    .*
);

module alk_list_timer_chk (
    input logic        clk,
    input logic        rst,
    input logic        calc_req_valid,
    input logic        calc_req_ready,
    input logic [63:0] calc_req_base,
    input logic [31:0] calc_req_cycle,
    input logic [63:0] calc_req_now,
    input logic        calc_resp_valid,
    input logic        cycle_valid,
    input logic        cycle_ready,
    input logic [63:0] cycle_start,
    input logic [63:0] cycle_end,
    input logic [63:0] cycle_from,
    input logic        cycle_idle,
    input logic [ 3:0] cycle_epoch,
    input logic        cut_valid,
    input logic        pending,
    input logic        bank_swap,
    input logic        evt_change_error,
    input logic        lock_req,
    input logic        lock_grant,
    input logic        act_drop,
    input logic        act_cut,
    input logic        act_next,
    input logic        act_set
);

  logic calc_outstanding;

  always_ff @(posedge clk) begin
    if (rst) calc_outstanding <= 1'b0;
    else if (calc_req_valid && calc_req_ready) calc_outstanding <= 1'b1;
    else if (calc_resp_valid) calc_outstanding <= 1'b0;
  end

  a_calc_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      calc_req_valid && !calc_req_ready |=> calc_req_valid && $stable({calc_req_base, calc_req_cycle, calc_req_now}))
  else $error("list timer withdrew or changed a calculator request");

  a_calc_one_at_a_time :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) calc_outstanding |-> !calc_req_valid)
  else $error("list timer asked the calculator again before its answer");

  a_calc_cycle_nonzero :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) calc_req_valid |-> calc_req_cycle != 32'd0)
  else $error("list timer asked the calculator with cycle 0");

  a_cycle_held :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      cycle_valid && !cycle_ready |=> cycle_valid && $stable({cycle_start, cycle_end, cycle_from, cycle_idle, cycle_epoch}))
  else $error("list timer changed a cycle before the walker took it");

  a_cycle_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      cycle_valid |-> cycle_start <= cycle_from && cycle_from < cycle_end)
  else $error("list timer handed out a cycle that ends before it begins");

  a_cut_alone :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) cut_valid |-> !cycle_valid)
  else $error("cut while a cycle is offered");

  a_pending_ends :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $fell(pending) |-> bank_swap || $past(evt_change_error))
  else $error("pending fell without a change or an error");

  // the change unit changes the sequencer's state only while it holds the lock
  a_act_locked :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      act_drop || act_cut || act_next || act_set |-> lock_req && lock_grant)
  else $error("list timer acted on its sequencer without the lock");

  a_lock_no_offer :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) lock_req && lock_grant |=> !$rose(cycle_valid))
  else $error("list timer offered a cycle while its sequencer was locked");

  // cycles keep coming while the calculator answers a commit or a step
  c_offer_during_calc : cover property (@(posedge clk) disable iff (rst !== 1'b0) calc_outstanding && $rose(cycle_valid));

endmodule

bind alk_list_timer alk_list_timer_chk u_chk (.*);

module alk_time_calc_chk #(
    parameter CLIENTS = 18
) (
    input logic               clk,
    input logic               rst,
    input logic [CLIENTS-1:0] req_valid,
    input logic [CLIENTS-1:0] req_ready,
    input logic [CLIENTS-1:0] resp_valid
);

  logic [CLIENTS-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (rst) outstanding <= '0;
    else outstanding <= (outstanding | (req_valid & req_ready)) & ~resp_valid;
  end

  a_ready_one_hot :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(req_ready))
  else $error("calculator took two requests at once");

  a_ready_to_valid :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (req_ready & ~req_valid) == '0)
  else $error("calculator took a request nobody made");

  a_one_answer :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(resp_valid) && (resp_valid & ~outstanding) == '0)
  else $error("calculator answered twice or answered a client with nothing outstanding");

  a_answer_in_time :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $rose(|outstanding) |-> ##[1:`ALK_CALC_LATENCY] |resp_valid)
  else $error("calculator took longer than its latency");

endmodule

module alk_time_step_chk (
    input logic clk,
    input logic rst,
    input logic step_pending,
    input logic step_apply,
    input logic set_apply,
    input logic [3:0] step_epoch,
    input logic [63:0] step_at,
    input logic step_ready,
    input logic [17:0] remain_after
);

  // the reach of step_at is decided a cycle ahead; it must match the direct test of the cycle
  a_reach_ahead :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      step_ready |-> step_apply == (remain_after[17] || remain_after == 18'd0))
  else $error("step apply differs from the reach of step_at in its cycle");

  a_apply_while_pending :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) step_apply |-> step_pending)
  else $error("step applied without a pending step");

  a_apply_once :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) step_apply |=> !step_pending)
  else $error("step still pending after it applied");

  a_pending_stable :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) step_pending && $past(step_pending) |-> $stable(step_at) && $stable(step_epoch))
  else $error("pending step changed its instant or epoch");

  a_no_step_with_set :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !(set_apply && step_apply))
  else $error("step and set applied together");

endmodule

bind alk_time_calc alk_time_calc_chk #(.CLIENTS(CLIENTS)) u_chk (.*);
bind alk_time_step alk_time_step_chk u_chk (.*);
