module alk_time_replica_chk (
    input logic        clk,
    input logic        rst,
    input logic        mark_valid,
    input logic        mark_ready,
    input logic [105:0] mark_data,
    input logic [79:0] mac_time,
    input logic        mac_time_valid
);

  a_mark_held :
  assert property (@(posedge clk) disable iff (rst)
      mark_valid && !mark_ready |=> mark_valid && $stable(mark_data))
  else $error("replica mark withdrawn before the crossing took it");

  // the slew is limited so that a locked replica never runs backwards
  a_monotonic :
  assert property (@(posedge clk) disable iff (rst)
      mac_time_valid && $past(mac_time_valid) |-> mac_time > $past(mac_time) || mac_time == $past(mac_time))
  else $error("locked replica ran backwards");

  a_ns_range :
  assert property (@(posedge clk) disable iff (rst) mac_time[31:0] < 32'd1000000000)
  else $error("replica ns field out of range");

  a_invalid_in_reset :
  assert property (@(posedge clk) rst |=> !mac_time_valid)
  else $error("replica valid during port reset");

endmodule

module alk_time_loop_chk (
    input logic clk,
    input logic rst,
    input logic corr_valid,
    input logic corr_ready,
    input logic set_event,
    input logic lock
);

  a_corr_held :
  assert property (@(posedge clk) disable iff (rst) corr_valid && !corr_ready |=> corr_valid)
  else $error("correction request dropped before the crossing took it");

  a_set_unlocks :
  assert property (@(posedge clk) disable iff (rst) set_event |=> !lock)
  else $error("replica loop kept its lock across a time set");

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
  assert property (@(posedge clk_core) disable iff (rst_core) ts_rd_valid == $past(ts_rd_req))
  else $error("time stamp read not answered exactly one cycle later");

  a_read_empty :
  assert property (@(posedge clk_core) disable iff (rst_core)
      ts_rd_req && ({ts_rd_port, ts_rd_dir} >= 2 * NUM_PORTS || !ts_pending[{ts_rd_port, ts_rd_dir}])
      |=> !ts_rd_data[127])
  else $error("read of an empty time stamp queue returned a valid entry");

  a_read_full :
  assert property (@(posedge clk_core) disable iff (rst_core)
      ts_rd_req && {ts_rd_port, ts_rd_dir} < 2 * NUM_PORTS && ts_pending[{ts_rd_port, ts_rd_dir}]
      |=> ts_rd_data[127])
  else $error("read of a pending time stamp queue returned no entry");

  a_master_ns_range :
  assert property (@(posedge clk_core) disable iff (rst_core) time_now[63:32] < 32'd1000000000)
  else $error("master ns field out of range");

endmodule

bind alk_time_replica alk_time_replica_chk u_chk (.*);
bind alk_time_loop alk_time_loop_chk u_chk (.*);
bind alk_time alk_time_chk #(.NUM_PORTS(NUM_PORTS)) u_chk (.*);
