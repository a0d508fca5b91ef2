`include "alk_defs.vh"

module alk_csr_chk (
    input logic        clk_core,
    input logic        rst_core,
    input logic        init_done,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        tbl_cmd_valid,
    input logic        tbl_busy,
    input logic        time_set_valid,
    input logic        sch_commit_valid,
    input logic [17:0] sch_commit_mask,
    input logic [17:0] sch_pending,
    input logic        step_req,
    input logic        step_pending,
    input logic        commit_lead,
    input logic        time_set_busy,
    input logic        tbl_finish,
    input logic [15:0] tbl_index,
    input logic [127:0] tbl_data
);

  logic read_open;
  logic write_open;

  // one transaction per direction between the address handshake and the response handshake
  always_ff @(posedge clk_core) begin
    if (rst_core) begin
      read_open  <= 1'b0;
      write_open <= 1'b0;
    end else begin
      if (s_axil_arvalid && s_axil_arready) read_open <= 1'b1;
      else if (s_axil_rvalid && s_axil_rready) read_open <= 1'b0;
      if (s_axil_awvalid && s_axil_awready) write_open <= 1'b1;
      else if (s_axil_bvalid && s_axil_bready) write_open <= 1'b0;
    end
  end

  // master side: valid held until ready, payload stable
  a_aw_hold :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("awvalid dropped or awaddr changed before awready");

  a_w_hold :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("wvalid dropped or write data changed before wready");

  a_ar_hold :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("arvalid dropped or araddr changed before arready");

  // slave side
  a_b_hold :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("bvalid dropped or bresp changed before bready");

  a_r_hold :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("rvalid dropped or read data changed before rready");

  a_no_accept_before_init :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      !init_done |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("a request was accepted before init_done");

  a_one_read :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) read_open |-> !s_axil_arready)
  else $error("a second read was accepted while one is open");

  a_one_write :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) write_open |-> !s_axil_awready)
  else $error("a second write address was accepted while one is open");

  a_b_after_write :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) s_axil_bvalid |-> write_open)
  else $error("write response without a write");

  a_r_after_read :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) s_axil_rvalid |-> read_open)
  else $error("read response without a read");

  a_resp_codes :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10}) and
      (s_axil_rvalid |-> s_axil_rresp inside {2'b00, 2'b10}))
  else $error("response code other than OKAY or SLVERR");

  a_slverr_zero :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      s_axil_rvalid && s_axil_rresp == 2'b10 |-> s_axil_rdata == 32'd0)
  else $error("SLVERR read with nonzero data");

  // one table command at a time, and strobes one cycle long
  a_tbl_one :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) tbl_cmd_valid |=> !tbl_cmd_valid)
  else $error("table command held for more than one cycle");

  a_tbl_busy :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) tbl_cmd_valid |-> tbl_busy)
  else $error("table command issued while the engine is idle");

  a_set_pulse :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) time_set_valid |=> !time_set_valid)
  else $error("time_set_valid longer than one cycle");

  // a commit goes out only with a schedule in its mask and none pending when it was written
  a_commit_pulse :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) sch_commit_valid |=> !sch_commit_valid)
  else $error("sch_commit_valid longer than one cycle");

  a_commit_mask :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) sch_commit_valid |-> sch_commit_mask != 0)
  else $error("commit with an empty mask");

  a_commit_idle :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      sch_commit_valid |-> $past(sch_pending == 0, 2))
  else $error("commit accepted while a schedule was pending");

  a_step_pulse :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) step_req |=> !step_req)
  else $error("step_req longer than one cycle");

  // a step and a commit never meet in each other's lead
  a_no_step_in_commit_lead :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) step_req |-> !$past(commit_lead))
  else $error("step request sent during a commit's lead");

  a_no_commit_while_stepping :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0)
      sch_commit_valid |-> !$past(step_pending, 2) && !$past(step_req, 2))
  else $error("commit accepted while a step was pending");

  // a time set never lands in the lead of a step or of an earlier set
  a_no_set_while_stepping :
  assert property (@(posedge clk_core) disable iff (rst_core)
      time_set_valid |-> !$past(step_pending) && !$past(step_req) && !$past(commit_lead))
  else $error("time set sent while a step was pending or requested");

  a_no_set_in_set_lead :
  assert property (@(posedge clk_core) disable iff (rst_core)
      time_set_valid |-> !$past(time_set_busy) && !$past(time_set_valid) && !$past(time_set_valid, 2))
  else $error("time set sent in the lead of an earlier set");

  // the shadow registers belong to the running command until its finish cycle
  a_shadow_index_held :
  assert property (@(posedge clk_core) disable iff (rst_core) $past(tbl_busy) |-> $stable(tbl_index))
  else $error("TBL_INDEX changed while a table command was busy");

  a_shadow_data_held :
  assert property (@(posedge clk_core) disable iff (rst_core)
      $past(tbl_busy) && !$past(tbl_finish) |-> $stable(tbl_data))
  else $error("TBL_DATA changed while a table command was busy");

  a_commit_opens_lead :
  assert property (@(posedge clk_core) disable iff (rst_core !== 1'b0) sch_commit_valid |-> commit_lead)
  else $error("commit sent without its lead");

endmodule

// counter walk: a register read costs the walk one cycle, at most once in four
module alk_csr_cnt_walk_chk #(
    parameter COUNT  = 512,
    parameter ADDR_W = 9
) (
    input logic              clk,
    input logic              rst,
    input logic              pause,
    input logic              op_valid,
    input logic [ADDR_W-1:0] op_addr
);

  a_pause_spacing :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) pause |=> !pause [* 3])
  else $error("walk paused twice within four cycles");

  a_walk_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) op_valid |-> op_addr < COUNT)
  else $error("walk beyond its counters");

endmodule

// counter pipeline: one read at a time, answered four cycles after it takes the port
module alk_csr_cnt_ram_chk #(
    parameter DEPTH  = 1024,
    parameter ADDR_W = 10,
    parameter MIRROR = 0
) (
    input logic              clk,
    input logic              rst,
    input logic              rd_start,
    input logic              rd_pending_reg,
    input logic              rd_take,
    input logic              rd_valid,
    input logic              op_valid,
    input logic              write_valid,
    input logic [ADDR_W-1:0] write_addr
);

  a_one_read :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rd_start |-> !rd_pending_reg)
  else $error("counter read started while another waits");

  a_read_answer :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rd_take |-> ##4 rd_valid)
  else $error("counter read not answered four cycles after it took the port");

  a_read_after_ops :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rd_take && MIRROR == 0 |-> !op_valid)
  else $error("counter read took the port from an update");

  a_mirror_read_at_once :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rd_start && MIRROR != 0 |=> rd_take)
  else $error("counter read of a mirrored group waited for the port");

  a_write_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) write_valid |-> write_addr < DEPTH)
  else $error("counter write beyond the group");

endmodule

bind alk_csr alk_csr_chk u_alk_csr_chk (
    .clk_core      (clk_core),
    .rst_core      (rst_core_local),
    .init_done     (init_done),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .tbl_cmd_valid (tbl_cmd_valid),
    .tbl_busy      (tbl_busy),
    .time_set_valid(time_set_valid),
    .sch_commit_valid(sch_commit_valid),
    .sch_commit_mask(18'(sch_commit_mask)),
    .sch_pending(18'(sch_pending)),
    .step_req(step_req),
    .step_pending(step_pending),
    .commit_lead(u_sched.commit_lead_reg),
    .time_set_busy(time_set_busy),
    .tbl_finish(tbl_finish),
    .tbl_index(16'(tbl_index)),
    .tbl_data(128'(tbl_data))
);

bind alk_csr_cnt_walk alk_csr_cnt_walk_chk #(
    .COUNT (COUNT),
    .ADDR_W(ADDR_W)
) u_alk_csr_cnt_walk_chk (
    .clk     (clk),
    .rst     (rst),
    .pause   (pause),
    .op_valid(op_valid),
    .op_addr (op_addr)
);

bind alk_csr_cnt_ram alk_csr_cnt_ram_chk #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .MIRROR(MIRROR)
) u_alk_csr_cnt_ram_chk (
    .clk           (clk),
    .rst           (rst),
    .rd_start      (rd_start),
    .rd_pending_reg(rd_pending_reg),
    .rd_take       (rd_take),
    .rd_valid      (rd_valid),
    .op_valid      (op_valid),
    .write_valid   (valid_reg[4]),
    .write_addr    (addr_reg[4*ADDR_W+:ADDR_W])
);
