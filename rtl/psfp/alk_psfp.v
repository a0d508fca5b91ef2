`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp #(
    parameter NUM_PORTS = 16
) (
    input  wire                                               clk,
    input  wire                                               rst,
    input  wire                                               s_res_valid,
    input  wire [                             `ALK_RES_W-1:0] s_res_data,
    input  wire [                              NUM_PORTS-1:0] s_tail_valid,
    output wire [                              NUM_PORTS-1:0] s_tail_ready,
    input  wire [                  NUM_PORTS*`ALK_TAIL_W-1:0] s_tail_data,
    output wire [                              NUM_PORTS-1:0] m_verdict_valid,
    output wire [                   NUM_PORTS*`ALK_VER_W-1:0] m_verdict_data,
    output wire                                               m_learn_valid,
    input  wire                                               m_learn_ready,
    output wire [                           `ALK_LEARN_W-1:0] m_learn_data,
    input  wire [NUM_PORTS*`ALK_NUM_CLASSES*`ALK_CLASS_W-1:0] cfg_pcp_map,
    input  wire                                               tbl_cmd_valid,
    input  wire [                          `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [                          `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [                       `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [                        `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                                               tbl_done,
    output wire [                          `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [                       `ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [                        `ALK_TBL_DATA_W-1:0] tbl_rdata,
    output wire                                               init_done,
    input  wire [                                       63:0] sched_now,
    input  wire                                               step_pending,
    input  wire [                                       63:0] step_at,
    input  wire                                               step_apply,
    input  wire [                                       63:0] step_offset,
    input  wire [                           `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire [                           `ALK_EPOCH_W-1:0] step_epoch,
    input  wire                                               commit_valid,
    input  wire [                              NUM_PORTS+1:0] commit_mask,
    input  wire [                                       63:0] commit_time,
    output wire                                               calc_req_valid,
    input  wire                                               calc_req_ready,
    output wire [                                       63:0] calc_req_base,
    output wire [                                       31:0] calc_req_cycle,
    output wire [                                       63:0] calc_req_now,
    input  wire                                               calc_resp_valid,
    input  wire                                               calc_resp_future,
    input  wire [                                       63:0] calc_resp_start,
    output wire                                               sch_pending,
    output wire                                               evt_change_error,
    output wire                                               pst_valid,
    output wire [                             `ALK_PST_W-1:0] pst_data,
    output wire                                               psfp_evt_blocked
);

  // reset stage
  wire rst_local;

  alk_reset_stage u_reset_stage (
      .clk    (clk),
      .rst_in (rst),
      .rst_out(rst_local)
  );

  localparam SID_ENTRY_W = 71;
  localparam SID_WAYS = 4;
  localparam SID_SET_W = 9;
  localparam SID_SET_BITS = SID_WAYS * SID_ENTRY_W;
  localparam FILTER_W = 36;
  localparam HANDLE_W = `ALK_PSQ_HANDLE_W;
  localparam SWEEP_W = `ALK_SG_POOL_W;
  localparam HEAD_SWEEP_W = HANDLE_W;
  localparam GW = `ALK_SG_GATE_W;
  localparam MW = `ALK_MTR_W;

  // init sweep, long enough for the gate list pool
  reg [SWEEP_W-1:0] sweep_reg;
  reg               init_done_reg;
  reg               gate_sweep_reg;

  // the head and the meter take copies of the sweep flag of their own, each driving the RAM
  // selects of one unit only
  (* keep *)reg               head_sweep_reg;
  (* keep *)reg               meter_sweep_reg;

  // The gate engine takes its own copy of the sweep flag because the flag selects the address
  // and data of every gate RAM, a load that would slow the flag of the other units.
  always @(posedge clk) begin
    if (rst_local) begin
      sweep_reg       <= {SWEEP_W{1'b0}};
      init_done_reg   <= 1'b0;
      gate_sweep_reg  <= 1'b1;
      head_sweep_reg  <= 1'b1;
      meter_sweep_reg <= 1'b1;
    end else if (!init_done_reg) begin
      sweep_reg <= sweep_reg + 1'b1;
      if (sweep_reg == {SWEEP_W{1'b1}}) begin
        init_done_reg   <= 1'b1;
        gate_sweep_reg  <= 1'b0;
        head_sweep_reg  <= 1'b0;
        meter_sweep_reg <= 1'b0;
      end
    end
  end

  assign init_done = init_done_reg;

  // header phase
  wire                    tbl_sid_en;
  wire                    tbl_sid_we;
  wire [   SID_SET_W-1:0] tbl_sid_addr;
  wire [SID_SET_BITS-1:0] tbl_sid_wdata;
  wire                    sid_free;
  wire [SID_SET_BITS-1:0] sid_rdata;
  wire                    tbl_filter_en;
  wire                    tbl_filter_we;
  wire [    HANDLE_W-1:0] tbl_filter_addr;
  wire [    FILTER_W-1:0] tbl_filter_wdata;
  wire                    filter_free;
  wire [    FILTER_W-1:0] filter_rdata;
  wire                    look_valid;
  wire [          GW-1:0] look_gate;
  wire [        4*GW-1:0] look_gate_copies;
  wire [            63:0] look_time;
  wire [`ALK_EPOCH_W-1:0] look_epoch;
  wire [  `ALK_SGS_W-1:0] look_state;
  wire [   NUM_PORTS-1:0] queue_valid;
  wire [  `ALK_PSQ_W-1:0] queue_data;

  alk_psfp_head #(
      .NUM_PORTS  (NUM_PORTS),
      .SID_ENTRY_W(SID_ENTRY_W),
      .SID_WAYS   (SID_WAYS),
      .SID_SET_W  (SID_SET_W),
      .FILTER_W   (FILTER_W),
      .SWEEP_W    (HEAD_SWEEP_W)
  ) u_head (
      .clk             (clk),
      .rst             (rst_local),
      .sweep_active    (head_sweep_reg),
      .sweep_index     (sweep_reg[HEAD_SWEEP_W-1:0]),
      .s_res_valid     (s_res_valid),
      .s_res_data      (s_res_data),
      .tbl_sid_en      (tbl_sid_en),
      .tbl_sid_we      (tbl_sid_we),
      .tbl_sid_addr    (tbl_sid_addr),
      .tbl_sid_wdata   (tbl_sid_wdata),
      .sid_free        (sid_free),
      .sid_rdata       (sid_rdata),
      .tbl_filter_en   (tbl_filter_en),
      .tbl_filter_we   (tbl_filter_we),
      .tbl_filter_addr (tbl_filter_addr),
      .tbl_filter_wdata(tbl_filter_wdata),
      .filter_free     (filter_free),
      .filter_rdata    (filter_rdata),
      .look_valid      (look_valid),
      .look_gate       (look_gate),
      .look_gate_copies(look_gate_copies),
      .look_time       (look_time),
      .look_epoch      (look_epoch),
      .look_state      (look_state),
      .m_queue_valid   (queue_valid),
      .m_queue_data    (queue_data)
  );

  // tail phase
  wire [         HANDLE_W-1:0] tbl_blocked_index;
  wire                         tbl_blocked_value;
  wire                         tbl_blocked_we;
  wire                         tbl_blocked_wvalue;
  wire                         meter_grant_ok;
  wire                         meter_grant_ok_next;
  wire                         meter_hold_next;
  wire [               MW-1:0] meter_hold;
  wire                         decide_valid;
  wire [      `ALK_PORT_W-1:0] decide_port;
  wire [      `ALK_TAIL_W-1:0] decide_tail;
  wire [       `ALK_PSQ_W-1:0] decide_queue;
  wire [  `ALK_MTR_METERS-1:0] meter_busy;
  wire [   `ALK_MTR_DEPTH-1:0] meter_stage_metered;
  wire [`ALK_MTR_DEPTH*MW-1:0] meter_stage_meters;
  wire                         meter_frame_valid;
  wire                         meter_frame_metered;
  wire [               MW-1:0] meter_frame_meter;
  wire [       `ALK_LEN_W-1:0] meter_frame_len;
  wire                         meter_frame_dei;
  wire                         meter_reach;
  wire [                  1:0] meter_color;
  wire                         meter_drop_yellow;
  wire [    `ALK_SG_GATES-1:0] gate_inv_rx_en;
  wire [    `ALK_SG_GATES-1:0] gate_octets_en;
  wire [    `ALK_SG_GATES-1:0] gate_inv_rx_flag;
  wire [    `ALK_SG_GATES-1:0] gate_octets_flag;
  wire                         gate_set_inv_rx;
  wire                         gate_set_octets;
  wire [               GW-1:0] gate_set_gate;
  wire                         gate_event_valid;
  wire [               GW-1:0] gate_event_gate;
  wire [    `ALK_SG_SEQ_W-1:0] gate_event_seq;

  alk_psfp_join #(
      .NUM_PORTS(NUM_PORTS)
  ) u_join (
      .clk                (clk),
      .rst                (rst_local),
      .s_queue_valid      (queue_valid),
      .s_queue_data       (queue_data),
      .s_tail_valid       (s_tail_valid),
      .s_tail_ready       (s_tail_ready),
      .s_tail_data        (s_tail_data),
      .meter_grant_ok     (meter_grant_ok),
      .meter_grant_ok_next(meter_grant_ok_next),
      .meter_hold_next    (meter_hold_next),
      .meter_hold         (meter_hold),
      .meter_busy         (meter_busy),
      .meter_stage_metered(meter_stage_metered),
      .meter_stage_meters (meter_stage_meters),
      .decide_valid       (decide_valid),
      .decide_port        (decide_port),
      .decide_tail        (decide_tail),
      .decide_queue       (decide_queue)
  );

  alk_psfp_tail #(
      .NUM_PORTS(NUM_PORTS)
  ) u_tail (
      .clk                (clk),
      .rst                (rst_local),
      .decide_valid       (decide_valid),
      .decide_port        (decide_port),
      .decide_tail        (decide_tail),
      .decide_queue       (decide_queue),
      .cfg_pcp_map        (cfg_pcp_map),
      .m_verdict_valid    (m_verdict_valid),
      .m_verdict_data     (m_verdict_data),
      .m_learn_valid      (m_learn_valid),
      .m_learn_ready      (m_learn_ready),
      .m_learn_data       (m_learn_data),
      .pst_valid          (pst_valid),
      .pst_data           (pst_data),
      .psfp_evt_blocked   (psfp_evt_blocked),
      .blocked_index      (tbl_blocked_index),
      .blocked_value      (tbl_blocked_value),
      .blocked_we         (tbl_blocked_we),
      .blocked_wvalue     (tbl_blocked_wvalue),
      .meter_frame_valid  (meter_frame_valid),
      .meter_frame_metered(meter_frame_metered),
      .meter_frame_meter  (meter_frame_meter),
      .meter_frame_len    (meter_frame_len),
      .meter_frame_dei    (meter_frame_dei),
      .meter_reach        (meter_reach),
      .meter_color        (meter_color),
      .meter_drop_yellow  (meter_drop_yellow),
      .inv_rx_en          (gate_inv_rx_en),
      .octets_en          (gate_octets_en),
      .inv_rx_flag        (gate_inv_rx_flag),
      .octets_flag        (gate_octets_flag),
      .set_inv_rx         (gate_set_inv_rx),
      .set_octets         (gate_set_octets),
      .set_gate           (gate_set_gate),
      .event_valid        (gate_event_valid),
      .event_gate         (gate_event_gate),
      .event_seq          (gate_event_seq)
  );

  // meters
  wire                        meter_tbl_done;
  wire [   `ALK_TBL_ST_W-1:0] meter_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0] meter_tbl_index;
  wire [ `ALK_TBL_DATA_W-1:0] meter_tbl_rdata;

  alk_psfp_meter u_meter (
      .clk              (clk),
      .rst              (rst_local),
      .sweep_active     (meter_sweep_reg),
      .sweep_index      (sweep_reg[MW-1:0]),
      .sched_now_lo     (sched_now[15:0]),
      .step_apply       (step_apply),
      .step_offset_lo   (step_offset[15:0]),
      .grant_ok         (meter_grant_ok),
      .grant_ok_next    (meter_grant_ok_next),
      .hold_next        (meter_hold_next),
      .hold_meter       (meter_hold),
      .busy             (meter_busy),
      .stage_metered    (meter_stage_metered),
      .stage_meters     (meter_stage_meters),
      .frame_valid      (meter_frame_valid),
      .frame_metered    (meter_frame_metered),
      .frame_meter      (meter_frame_meter),
      .frame_len        (meter_frame_len),
      .frame_dei        (meter_frame_dei),
      .frame_reach      (meter_reach),
      .frame_color      (meter_color),
      .frame_drop_yellow(meter_drop_yellow),
      .tbl_cmd_valid    (tbl_cmd_valid),
      .tbl_cmd_table    (tbl_cmd_table),
      .tbl_cmd_op       (tbl_cmd_op),
      .tbl_cmd_index    (tbl_cmd_index),
      .tbl_cmd_data     (tbl_cmd_data),
      .tbl_done         (meter_tbl_done),
      .tbl_status       (meter_tbl_status),
      .tbl_index        (meter_tbl_index),
      .tbl_rdata        (meter_tbl_rdata)
  );

  // stream gates
  wire                        gate_tbl_done;
  wire [   `ALK_TBL_ST_W-1:0] gate_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0] gate_tbl_index;
  wire [ `ALK_TBL_DATA_W-1:0] gate_tbl_rdata;
  wire                        unused_mask = &{1'b0, commit_mask};

  // The gate unit takes the reset a cycle late, through a stage of its own, to keep the unit's
  // reset off the data pins of its per-gate flags.
  wire                        gate_rst;

  alk_reset_stage u_gate_reset_stage (
      .clk    (clk),
      .rst_in (rst_local),
      .rst_out(gate_rst)
  );

  alk_psfp_gate u_gate (
      .clk             (clk),
      .rst             (gate_rst),
      .sweep_active    (gate_sweep_reg),
      .sweep_index     (sweep_reg),
      .sched_now       (sched_now),
      .sched_epoch     (sched_epoch),
      .step_pending    (step_pending),
      .step_at         (step_at),
      .step_offset     (step_offset),
      .step_epoch      (step_epoch),
      .step_apply      (step_apply),
      .commit_valid    (commit_valid && commit_mask[`ALK_SCH_SGATE]),
      .commit_time     (commit_time),
      .calc_req_valid  (calc_req_valid),
      .calc_req_ready  (calc_req_ready),
      .calc_req_base   (calc_req_base),
      .calc_req_cycle  (calc_req_cycle),
      .calc_req_now    (calc_req_now),
      .calc_resp_valid (calc_resp_valid),
      .calc_resp_future(calc_resp_future),
      .calc_resp_start (calc_resp_start),
      .sch_pending     (sch_pending),
      .evt_change_error(evt_change_error),
      .look_valid      (look_valid),
      .look_gate       (look_gate),
      .look_gate_copies(look_gate_copies),
      .look_time       (look_time),
      .look_epoch      (look_epoch),
      .look_state      (look_state),
      .inv_rx_en       (gate_inv_rx_en),
      .octets_en       (gate_octets_en),
      .inv_rx_flag     (gate_inv_rx_flag),
      .octets_flag     (gate_octets_flag),
      .set_inv_rx      (gate_set_inv_rx),
      .set_octets      (gate_set_octets),
      .set_gate        (gate_set_gate),
      .event_valid     (gate_event_valid),
      .event_gate      (gate_event_gate),
      .event_seq       (gate_event_seq),
      .tbl_cmd_valid   (tbl_cmd_valid),
      .tbl_cmd_table   (tbl_cmd_table),
      .tbl_cmd_op      (tbl_cmd_op),
      .tbl_cmd_index   (tbl_cmd_index),
      .tbl_cmd_data    (tbl_cmd_data),
      .tbl_done        (gate_tbl_done),
      .tbl_status      (gate_tbl_status),
      .tbl_index       (gate_tbl_index),
      .tbl_rdata       (gate_tbl_rdata)
  );

  // table access, one owner answers each command
  wire                        filter_tbl_done;
  wire [   `ALK_TBL_ST_W-1:0] filter_tbl_status;
  wire [`ALK_TBL_INDEX_W-1:0] filter_tbl_index;
  wire [ `ALK_TBL_DATA_W-1:0] filter_tbl_rdata;

  assign tbl_done = filter_tbl_done | meter_tbl_done | gate_tbl_done;
  assign tbl_status = ({`ALK_TBL_ST_W{filter_tbl_done}} & filter_tbl_status) |
      ({`ALK_TBL_ST_W{meter_tbl_done}} & meter_tbl_status) | ({`ALK_TBL_ST_W{gate_tbl_done}} & gate_tbl_status);
  assign tbl_index = ({`ALK_TBL_INDEX_W{filter_tbl_done}} & filter_tbl_index) |
      ({`ALK_TBL_INDEX_W{meter_tbl_done}} & meter_tbl_index) | ({`ALK_TBL_INDEX_W{gate_tbl_done}} & gate_tbl_index);
  assign tbl_rdata = ({`ALK_TBL_DATA_W{filter_tbl_done}} & filter_tbl_rdata) |
      ({`ALK_TBL_DATA_W{meter_tbl_done}} & meter_tbl_rdata) | ({`ALK_TBL_DATA_W{gate_tbl_done}} & gate_tbl_rdata);

  alk_psfp_tbl #(
      .SID_ENTRY_W(SID_ENTRY_W),
      .SID_WAYS   (SID_WAYS),
      .SID_SET_W  (SID_SET_W),
      .FILTER_W   (FILTER_W),
      .HANDLE_W   (HANDLE_W)
  ) u_tbl (
      .clk           (clk),
      .rst           (rst_local),
      .tbl_cmd_valid (tbl_cmd_valid),
      .tbl_cmd_table (tbl_cmd_table),
      .tbl_cmd_op    (tbl_cmd_op),
      .tbl_cmd_index (tbl_cmd_index),
      .tbl_cmd_data  (tbl_cmd_data),
      .tbl_done      (filter_tbl_done),
      .tbl_status    (filter_tbl_status),
      .tbl_index     (filter_tbl_index),
      .tbl_rdata     (filter_tbl_rdata),
      .sid_free      (sid_free),
      .sid_en        (tbl_sid_en),
      .sid_we        (tbl_sid_we),
      .sid_addr      (tbl_sid_addr),
      .sid_wdata     (tbl_sid_wdata),
      .sid_rdata     (sid_rdata),
      .filter_free   (filter_free),
      .filter_en     (tbl_filter_en),
      .filter_we     (tbl_filter_we),
      .filter_addr   (tbl_filter_addr),
      .filter_wdata  (tbl_filter_wdata),
      .filter_rdata  (filter_rdata),
      .blocked_index (tbl_blocked_index),
      .blocked_value (tbl_blocked_value),
      .blocked_we    (tbl_blocked_we),
      .blocked_wvalue(tbl_blocked_wvalue)
  );

endmodule
