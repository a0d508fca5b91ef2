`include "alk_defs.vh"

module alk_tsel_walker #(
    parameter PORT_ID = 0
) (
    input  wire                          clk,
    input  wire                          rst,
    input  wire                          port_rst,
    input  wire [      `ALK_STIME_W-1:0] sched_now,
    input  wire [      `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                          step_pending,
    input  wire [      `ALK_STIME_W-1:0] step_at,
    input  wire [      `ALK_STIME_W-1:0] step_offset,
    input  wire [      `ALK_EPOCH_W-1:0] step_epoch,
    /* verilator lint_off UNUSEDSIGNAL */
    // the step is followed through step_pending and the epochs
    input  wire                          step_apply,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                          commit_valid,
    input  wire [      `ALK_STIME_W-1:0] commit_time,
    input  wire [      `ALK_STIME_W-1:0] adm_base,
    input  wire [      `ALK_CYCLE_W-1:0] adm_cycle,
    input  wire [      `ALK_CYCLE_W-1:0] adm_ext,
    input  wire [        `ALK_LEN_W-1:0] adm_len,
    input  wire [`ALK_SCH_ADMCTRL_W-1:0] adm_ctrl,
    output wire                          calc_req_valid,
    input  wire                          calc_req_ready,
    output wire [      `ALK_STIME_W-1:0] calc_req_base,
    output wire [      `ALK_CYCLE_W-1:0] calc_req_cycle,
    output wire [      `ALK_STIME_W-1:0] calc_req_now,
    input  wire                          calc_resp_valid,
    input  wire                          calc_resp_future,
    input  wire [      `ALK_STIME_W-1:0] calc_resp_start,
    input  wire                          tbl_cmd_valid,
    input  wire [     `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [     `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [  `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the ALK_GCE fields are stored
    input  wire [   `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                          tbl_done,
    output wire [     `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [  `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [   `ALK_TBL_DATA_W-1:0] tbl_rdata,
    output wire                          m_gev_valid,
    input  wire                          m_gev_ready,
    output wire [        `ALK_GEV_W-1:0] m_gev_data,
    output wire                          sch_pending,
    output wire [      `ALK_STIME_W-1:0] sch_change_time,
    output wire [      `ALK_STIME_W-1:0] sch_oper_base,
    output wire [      `ALK_CYCLE_W-1:0] sch_oper_cycle,
    output wire [      `ALK_CYCLE_W-1:0] sch_oper_ext,
    output wire [        `ALK_LEN_W-1:0] sch_oper_len,
    output wire                          sch_oper_valid,
    output wire                          evt_change_error
);

  localparam [3:0] PORT = PORT_ID;
  localparam LOOKAHEAD_NS = 2000;
  // the list timer looks this much less far ahead than the walker, so every event of the old epoch
  // before a step has been sent when the timer restarts the walk in the new epoch
  localparam RESTART_MARGIN_NS = 32;
  localparam ENTRY_W = 42;
  localparam LW = `ALK_LEN_W;
  localparam [LW-1:0] MAX_LEN = `ALK_GCE_ENTRIES;
  localparam [`ALK_CYCLE_W-1:0] MIN_INTERVAL = `ALK_GCE_MIN_NS;

  localparam [1:0] TBL_IDLE = 2'd0;
  localparam [1:0] TBL_WRITE = 2'd1;
  localparam [1:0] TBL_READ = 2'd2;
  localparam [1:0] TBL_DATA = 2'd3;

  // list timer
  wire cycle_valid;
  wire cycle_ready;
  wire [`ALK_STIME_W-1:0] cycle_start;
  wire [`ALK_STIME_W-1:0] cycle_end;
  wire [`ALK_STIME_W-1:0] cycle_from;
  wire cycle_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  // a list is at most 256 entries long, longer ones are refused at the commit
  wire [LW-1:0] cycle_len;
  /* verilator lint_on UNUSEDSIGNAL */
  wire cycle_idle;
  wire [`ALK_EPOCH_W-1:0] cycle_epoch;
  wire restart;
  wire cut_valid;
  wire [`ALK_STIME_W-1:0] cut_end;

  // The landing cycle of a step comes in order after the cut one, with the restart. A copy of it
  // comes early, so the entry in force at the landing is found during the step's lead.
  wire [`ALK_EPOCH_W-1:0] cut_epoch;
  wire land_valid;
  wire land_ready;
  wire [`ALK_STIME_W-1:0] land_start;
  wire [`ALK_STIME_W-1:0] land_end;
  wire [`ALK_STIME_W-1:0] land_from;
  wire land_bank;
  wire [LW-1:0] land_len;
  wire land_idle;
  wire [`ALK_EPOCH_W-1:0] land_epoch;
  wire find_req;
  wire [8:0] find_addr;
  wire found_valid;
  wire [`ALK_STIME_W-1:0] found_start;
  wire [`ALK_STIME_W-1:0] found_from;
  wire found_bank;
  wire [7:0] found_last;
  wire [`ALK_EPOCH_W-1:0] found_epoch;
  wire [7:0] found_index;
  wire [33:0] found_acc;
  wire unused_land = &{1'b0, cut_epoch, land_end, land_len[LW-1:8]};
  wire bank_swap;
  /* verilator lint_off UNUSEDSIGNAL */
  // the walker keeps its own view, a margin ahead of the timer's
  wire [`ALK_STIME_W-1:0] timer_view;
  wire [`ALK_EPOCH_W-1:0] timer_view_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire timer_change_error;

  // list RAM, admin and operational banks side by side
  wire exec_ren;
  wire [8:0] exec_raddr;
  wire [ENTRY_W-1:0] list_rdata;
  reg oper_bank_reg;

  // events
  wire event_full;
  wire event_write;
  wire [`ALK_GEV_W-1:0] event_data;

  // admin control of the last accepted commit gives the idle state
  reg [`ALK_SCH_ADMCTRL_W-1:0] ctrl_reg;
  wire adm_enable = adm_ctrl[`ALK_SCH_ENABLE];
  wire len_ok = !adm_enable || (adm_len <= MAX_LEN);
  wire commit_ok = commit_valid && len_ok;
  wire                commit_taken = commit_ok && !sch_pending && (adm_cycle != {`ALK_CYCLE_W{1'b0}}) &&
      !(adm_enable && adm_len == {LW{1'b0}});
  reg len_error_reg;
  wire [7:0] idle_states = ctrl_reg[`ALK_SCH_ENABLE] ? ctrl_reg[`ALK_SCH_GATE_STATES] : 8'hFF;

  // admin gate states from the commit time until the change, when no list runs
  reg inject_reg;
  reg [`ALK_STIME_W-1:0] inject_time_reg;
  reg inject_high_eq_reg;
  reg inject_low_eq_reg;
  wire inject_done;
  wire last_idle;

  // table access
  reg [1:0] tbl_state_reg;
  reg [7:0] tbl_entry_reg;
  reg tbl_oper_reg;
  reg [ENTRY_W-1:0] tbl_wdata_reg;
  reg done_reg;
  reg [`ALK_TBL_ST_W-1:0] status_reg;
  reg [`ALK_TBL_INDEX_W-1:0] index_reg;
  reg [`ALK_TBL_DATA_W-1:0] rdata_reg;

  wire for_port = tbl_cmd_valid && (tbl_cmd_table == `ALK_TBL_GCL) && (tbl_cmd_index[11:8] == PORT);
  wire [`ALK_CYCLE_W-1:0] cmd_interval = tbl_cmd_data[`ALK_GCE_INTERVAL];
  wire read_ok = (tbl_cmd_op == `ALK_TBL_OP_READ) && (tbl_cmd_index[14:12] == 3'd0);
  wire                write_ok = (tbl_cmd_op == `ALK_TBL_OP_WRITE) && (tbl_cmd_index[15:12] == 4'd0) &&
      !sch_pending && (tbl_cmd_data[`ALK_GCE_OP] != 2'd3) && (cmd_interval >= MIN_INTERVAL);
  wire tbl_ren = (tbl_state_reg == TBL_READ) && !exec_ren;

  function automatic [`ALK_TBL_DATA_W-1:0] widen(input [ENTRY_W-1:0] entry);
    begin
      widen = {`ALK_TBL_DATA_W{1'b0}};
      widen[`ALK_GCE_STATES] = entry[7:0];
      widen[`ALK_GCE_OP] = entry[9:8];
      widen[`ALK_GCE_INTERVAL] = entry[ENTRY_W-1:10];
    end
  endfunction

  alk_list_timer #(
      .LEN_W(LW),
      .LAND (2)
  ) u_timer (
      .clk             (clk),
      .rst             (rst),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .lookahead       (LOOKAHEAD_NS - RESTART_MARGIN_NS),
      .view_time       (timer_view),
      .view_epoch      (timer_view_epoch),
      .commit_valid    (commit_ok),
      .commit_time     (commit_time),
      .adm_base        (adm_base),
      .adm_cycle       (adm_cycle),
      .adm_ext         (adm_ext),
      .adm_len         (adm_len),
      .adm_enable      (adm_enable),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .cycle_valid     (cycle_valid),
      .cycle_ready     (cycle_ready),
      .cycle_start     (cycle_start),
      .cycle_end       (cycle_end),
      .cycle_from      (cycle_from),
      .cycle_bank      (cycle_bank),
      .cycle_len       (cycle_len),
      .cycle_idle      (cycle_idle),
      .cycle_epoch     (cycle_epoch),
      .cut_valid       (cut_valid),
      .cut_end         (cut_end),
      .cut_epoch       (cut_epoch),
      .restart         (restart),
      .land_valid      (land_valid),
      .land_ready      (land_ready),
      .land_start      (land_start),
      .land_end        (land_end),
      .land_from       (land_from),
      .land_bank       (land_bank),
      .land_len        (land_len),
      .land_idle       (land_idle),
      .land_epoch      (land_epoch),
      .pending         (sch_pending),
      .change_time     (sch_change_time),
      .oper_base       (sch_oper_base),
      .oper_cycle      (sch_oper_cycle),
      .oper_ext        (sch_oper_ext),
      .oper_len        (sch_oper_len),
      .oper_valid      (sch_oper_valid),
      .evt_change_error(timer_change_error),
      .bank_swap       (bank_swap)
  );

  // commit: a list longer than the RAM is refused as a change error
  always @(posedge clk) begin
    if (rst) begin
      ctrl_reg      <= {`ALK_SCH_ADMCTRL_W{1'b0}};
      len_error_reg <= 1'b0;
      oper_bank_reg <= 1'b0;
    end else begin
      len_error_reg <= commit_valid && !len_ok;
      if (commit_taken) begin
        ctrl_reg <= adm_ctrl;
      end
      if (bank_swap) begin
        oper_bank_reg <= !oper_bank_reg;
      end
    end
  end

  assign evt_change_error = timer_change_error || len_error_reg;

  // dropped when the change falls on the commit time itself, or the change is refused
  always @(posedge clk) begin
    if (rst) begin
      inject_reg <= 1'b0;
    end else if (commit_taken) begin
      inject_reg <= adm_enable && last_idle;
    end else if (inject_done || restart || !sch_pending || (inject_high_eq_reg && inject_low_eq_reg)) begin
      inject_reg <= 1'b0;
    end
  end

  // Clear the compares on a commit. For one cycle they would still compare the previous commit time
  // with the previous change time, which can be equal (both zero after a reset), and drop the new
  // injection.
  always @(posedge clk) begin
    if (commit_taken) begin
      inject_time_reg    <= commit_time;
      inject_high_eq_reg <= 1'b0;
      inject_low_eq_reg  <= 1'b0;
    end else begin
      inject_high_eq_reg <= sch_change_time[`ALK_STIME_W-1:32] == inject_time_reg[`ALK_STIME_W-1:32];
      inject_low_eq_reg  <= sch_change_time[31:0] == inject_time_reg[31:0];
    end
  end

  // the landing search reads only in cycles that the list execute and the table leave free
  wire find_grant = find_req && !exec_ren && !tbl_ren;

  alk_ram_1r1w #(
      .DEPTH (2 * `ALK_GCE_ENTRIES),
      .WIDTH (ENTRY_W),
      .ADDR_W(9)
  ) u_list (
      .clk(clk),
      .ren(exec_ren || tbl_ren || find_grant),
      .raddr(exec_ren ? exec_raddr : tbl_ren ? {tbl_oper_reg ? oper_bank_reg : !oper_bank_reg, tbl_entry_reg} :
             find_addr),
      .rdata(list_rdata),
      .wen(tbl_state_reg == TBL_WRITE),
      .waddr({!oper_bank_reg, tbl_entry_reg}),
      .wdata(tbl_wdata_reg)
  );

  alk_tsel_walker_land #(
      .ENTRY_W(ENTRY_W)
  ) u_land (
      .clk        (clk),
      .rst        (rst),
      .land_valid (land_valid),
      .land_ready (land_ready),
      .land_start (land_start),
      .land_from  (land_from),
      .land_bank  (land_bank),
      .land_last  (land_len[7:0] - 8'd1),
      .land_idle  (land_idle),
      .land_epoch (land_epoch),
      .read_req   (find_req),
      .read_addr  (find_addr),
      .read_grant (find_grant),
      .read_data  (list_rdata),
      .found_valid(found_valid),
      .found_start(found_start),
      .found_from (found_from),
      .found_bank (found_bank),
      .found_last (found_last),
      .found_epoch(found_epoch),
      .found_index(found_index),
      .found_acc  (found_acc)
  );

  alk_tsel_walker_exec #(
      .LOOKAHEAD_NS(LOOKAHEAD_NS),
      .ENTRY_W     (ENTRY_W)
  ) u_exec (
      .clk          (clk),
      .rst          (rst),
      .sched_now    (sched_now),
      .sched_epoch  (sched_epoch),
      .step_pending (step_pending),
      .step_at      (step_at),
      .step_offset  (step_offset),
      .step_epoch   (step_epoch),
      .cycle_valid  (cycle_valid),
      .cycle_ready  (cycle_ready),
      .cycle_start  (cycle_start),
      .cycle_end    (cycle_end),
      .cycle_from   (cycle_from),
      .cycle_bank   (cycle_bank),
      .cycle_last   (cycle_len[7:0] - 8'd1),
      .cycle_idle   (cycle_idle),
      .cycle_epoch  (cycle_epoch),
      .restart      (restart),
      .cut_valid    (cut_valid),
      .cut_end      (cut_end),
      .found_valid  (found_valid),
      .found_start  (found_start),
      .found_from   (found_from),
      .found_bank   (found_bank),
      .found_last   (found_last),
      .found_epoch  (found_epoch),
      .found_index  (found_index),
      .found_acc    (found_acc),
      .idle_states  (idle_states),
      .inject_valid (inject_reg),
      .inject_time  (inject_time_reg),
      .inject_states(ctrl_reg[`ALK_SCH_GATE_STATES]),
      .inject_done  (inject_done),
      .last_idle    (last_idle),
      .list_ren     (exec_ren),
      .list_raddr   (exec_raddr),
      .list_rdata   (list_rdata),
      .event_full   (event_full),
      .event_write  (event_write),
      .event_data   (event_data)
  );

  alk_tsel_walker_ring u_ring (
      .clk         (clk),
      .rst         (rst),
      .port_rst    (port_rst),
      .sched_now   (sched_now),
      .sched_epoch (sched_epoch),
      .step_pending(step_pending),
      .step_epoch  (step_epoch),
      .event_write (event_write),
      .event_data  (event_data),
      .event_full  (event_full),
      .m_gev_valid (m_gev_valid),
      .m_gev_ready (m_gev_ready),
      .m_gev_data  (m_gev_data)
  );

  // table 7: the walker has the read port first, a table read waits for a free cycle
  always @(posedge clk) begin
    if (rst) begin
      tbl_state_reg <= TBL_IDLE;
      done_reg      <= 1'b0;
    end else begin
      done_reg <= 1'b0;
      case (tbl_state_reg)
        TBL_IDLE: begin
          if (for_port && write_ok) begin
            tbl_state_reg <= TBL_WRITE;
          end else if (for_port && read_ok) begin
            tbl_state_reg <= TBL_READ;
          end else if (for_port) begin
            done_reg <= 1'b1;
          end
        end
        TBL_WRITE: begin
          tbl_state_reg <= TBL_IDLE;
          done_reg      <= 1'b1;
        end
        TBL_READ: begin
          if (tbl_ren) begin
            tbl_state_reg <= TBL_DATA;
          end
        end
        default: begin
          tbl_state_reg <= TBL_IDLE;
          done_reg      <= 1'b1;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    case (tbl_state_reg)
      TBL_IDLE: begin
        tbl_entry_reg <= tbl_cmd_index[7:0];
        tbl_oper_reg  <= tbl_cmd_index[15];
        tbl_wdata_reg <= {cmd_interval, tbl_cmd_data[`ALK_GCE_OP], tbl_cmd_data[`ALK_GCE_STATES]};
        index_reg     <= tbl_cmd_index;
        status_reg    <= `ALK_TBL_ST_REFUSED;
        rdata_reg     <= {`ALK_TBL_DATA_W{1'b0}};
      end
      TBL_WRITE: begin
        status_reg <= `ALK_TBL_ST_OK;
        rdata_reg  <= widen(tbl_wdata_reg);
      end
      TBL_DATA: begin
        status_reg <= `ALK_TBL_ST_OK;
        rdata_reg  <= widen(list_rdata);
      end
      default: begin
      end
    endcase
  end

  // zero outside the done cycle, so the answers of every port can be ORed
  assign tbl_done   = done_reg;
  assign tbl_status = done_reg ? status_reg : {`ALK_TBL_ST_W{1'b0}};
  assign tbl_index  = done_reg ? index_reg : {`ALK_TBL_INDEX_W{1'b0}};
  assign tbl_rdata  = done_reg ? rdata_reg : {`ALK_TBL_DATA_W{1'b0}};

endmodule
