`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        sweep_active,
    input  wire [  `ALK_SG_POOL_W-1:0] sweep_index,
    input  wire [                63:0] sched_now,
    input  wire [    `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                        step_pending,
    input  wire [                63:0] step_at,
    input  wire [                63:0] step_offset,
    input  wire [    `ALK_EPOCH_W-1:0] step_epoch,
    input  wire                        step_apply,
    input  wire                        commit_valid,
    input  wire [                63:0] commit_time,
    output wire                        calc_req_valid,
    input  wire                        calc_req_ready,
    output wire [                63:0] calc_req_base,
    output wire [                31:0] calc_req_cycle,
    output wire [                63:0] calc_req_now,
    input  wire                        calc_resp_valid,
    input  wire                        calc_resp_future,
    input  wire [                63:0] calc_resp_start,
    output wire                        sch_pending,
    output wire                        evt_change_error,
    input  wire                        look_valid,
    input  wire [  `ALK_SG_GATE_W-1:0] look_gate,
    input  wire [4*`ALK_SG_GATE_W-1:0] look_gate_copies,
    input  wire [                63:0] look_time,
    input  wire [    `ALK_EPOCH_W-1:0] look_epoch,
    output wire [      `ALK_SGS_W-1:0] look_state,
    output wire [   `ALK_SG_GATES-1:0] inv_rx_en,
    output wire [   `ALK_SG_GATES-1:0] octets_en,
    output wire [   `ALK_SG_GATES-1:0] inv_rx_flag,
    output wire [   `ALK_SG_GATES-1:0] octets_flag,
    input  wire                        set_inv_rx,
    input  wire                        set_octets,
    input  wire [  `ALK_SG_GATE_W-1:0] set_gate,
    output wire                        event_valid,
    output wire [  `ALK_SG_GATE_W-1:0] event_gate,
    output wire [   `ALK_SG_SEQ_W-1:0] event_seq,
    input  wire                        tbl_cmd_valid,
    input  wire [   `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [   `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [`ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output wire                        tbl_done,
    output wire [   `ALK_TBL_ST_W-1:0] tbl_status,
    output wire [`ALK_TBL_INDEX_W-1:0] tbl_index,
    output wire [ `ALK_TBL_DATA_W-1:0] tbl_rdata
);

  localparam GW = `ALK_SG_GATE_W;
  localparam GN = `ALK_SG_GATES;
  localparam PW = `ALK_SG_POOL_W;
  localparam LW = `ALK_SG_LEN_W;
  localparam QW = `ALK_SG_SEQ_W;
  localparam CTRL_W = `ALK_SGP_CTRL_W;
  localparam ENTRY_W = 69;
  localparam WALK_W = `ALK_SGW_W;
  localparam OPER_W = `ALK_SGO_W;
  localparam STEP_W = `ALK_SG_STEP_W;
  localparam [63:0] LOOKAHEAD = `ALK_SG_LOOKAHEAD_NS;
  localparam [ENTRY_W-1:0] CLEARED_ENTRY = {32'd0, 32'd`ALK_SG_MIN_NS, 5'd1};

  // visit slot: gate g is read in an even cycle and written back seven cycles later
  reg phase_reg;
  reg [GW-1:0] visit_gate_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg      <= 1'b0;
      visit_gate_reg <= {GW{1'b0}};
    end else begin
      phase_reg <= !phase_reg;
      if (phase_reg) begin
        visit_gate_reg <= visit_gate_reg + 1'b1;
      end
    end
  end

  wire visit = !phase_reg && !sweep_active;

  // time step: every gate takes its stepped walk before the step, and the step ends a lap after
  // it applies
  wire step_armed;
  wire [63:0] step_target;
  reg step_applied_reg;
  reg [9:0] step_lap_reg;
  reg step_finish_reg;

  always @(posedge clk) begin
    if (rst) begin
      step_applied_reg <= 1'b0;
      step_lap_reg     <= 10'd0;
      step_finish_reg  <= 1'b0;
    end else begin
      step_finish_reg <= 1'b0;
      if (step_apply && step_armed) begin
        step_applied_reg <= 1'b1;
      end
      if (step_applied_reg) begin
        step_lap_reg <= step_lap_reg + 1'b1;
        if (step_lap_reg == 10'd600) begin
          step_finish_reg  <= 1'b1;
          step_applied_reg <= 1'b0;
          step_lap_reg     <= 10'd0;
        end
      end
      // a step dropped before it applies leaves the stepped walks
      if (step_armed && !step_pending && !step_applied_reg && !step_apply) begin
        step_finish_reg <= 1'b1;
      end
    end
  end

  // horizons: events up to the time plus the lookahead are written; gates on their stepped walk
  // see the new time, which until the step is the time plus the offset
  reg [63:0] new_addend_reg;
  reg [32:0] horizon_lo_reg;
  reg [31:0] horizon_hi_reg;
  reg [63:0] horizon_reg;
  reg [16:0] horizon_new_part_reg[0:3];
  reg [16:0] horizon_new_carry_reg[1:3];
  reg [63:0] horizon_new_reg;
  reg [32:0] addend_lo_reg;
  reg [31:0] offset_hi_reg;
  reg [63:0] now_reg;
  reg        applied_reg;
  reg        applied_late_reg;
  integer    q;

  // The time is taken through a register before its adds, so both horizons run a cycle later,
  // and the flag of the applied step is delayed alike. The stepped sum is formed beside the
  // plain one, in 16-bit parts with and without a carry in, and the flag picks one of them, to
  // keep its fan-out out of the adders.
  wire [3:1] horizon_new_carry;

  assign horizon_new_carry[1] = horizon_new_part_reg[0][16];
  assign horizon_new_carry[2] = horizon_new_carry[1] ? horizon_new_carry_reg[1][16] :
      horizon_new_part_reg[1][16];
  assign horizon_new_carry[3] = horizon_new_carry[2] ? horizon_new_carry_reg[2][16] :
      horizon_new_part_reg[2][16];

  always @(posedge clk) begin
    now_reg <= sched_now;
    addend_lo_reg <= {1'b0, step_offset[31:0]} + {1'b0, LOOKAHEAD[31:0]};
    offset_hi_reg <= step_offset[63:32];
    new_addend_reg <= {offset_hi_reg + {31'd0, addend_lo_reg[32]}, addend_lo_reg[31:0]};
    horizon_lo_reg <= {1'b0, now_reg[31:0]} + {1'b0, LOOKAHEAD[31:0]};
    horizon_hi_reg <= now_reg[63:32];
    horizon_reg <= {horizon_hi_reg + {31'd0, horizon_lo_reg[32]}, horizon_lo_reg[31:0]};
    for (q = 0; q < 4; q = q + 1) begin
      horizon_new_part_reg[q] <= {1'b0, now_reg[q*16+:16]} + {1'b0, new_addend_reg[q*16+:16]};
    end
    for (q = 1; q < 4; q = q + 1) begin
      horizon_new_carry_reg[q] <= {1'b0, now_reg[q*16+:16]} + {1'b0, new_addend_reg[q*16+:16]} + 17'd1;
    end
    applied_reg <= step_applied_reg;
    applied_late_reg <= applied_reg;
    if (applied_late_reg) begin
      horizon_new_reg <= {horizon_hi_reg + {31'd0, horizon_lo_reg[32]}, horizon_lo_reg[31:0]};
    end else begin
      horizon_new_reg <= {
        horizon_new_carry[3] ? horizon_new_carry_reg[3][15:0] : horizon_new_part_reg[3][15:0],
        horizon_new_carry[2] ? horizon_new_carry_reg[2][15:0] : horizon_new_part_reg[2][15:0],
        horizon_new_carry[1] ? horizon_new_carry_reg[1][15:0] : horizon_new_part_reg[1][15:0],
        horizon_new_part_reg[0][15:0]
      };
    end
  end

  // ram ports
  wire [127:0] adm0_rdata;
  wire [CTRL_W-1:0] adm1_rdata;
  wire [63:0] chg_rdata;
  wire [WALK_W-1:0] walk_rdata;
  wire [OPER_W-1:0] oper_rdata;
  wire [ENTRY_W-1:0] pool_rdata;
  wire [STEP_W-1:0] step_rdata;

  // engine
  reg [GN-1:0] pend_reg;
  reg [GN-1:0] dirty_reg;
  reg [GN-1:0] run_reg;
  reg [GN-1:0] switched_reg;
  reg [GN-1:0] inv_rx_en_reg;
  reg [GN-1:0] octets_en_reg;
  reg [GN-1:0] inv_rx_flag_reg;
  reg [GN-1:0] octets_flag_reg;
  wire commit_busy;
  wire [63:0] commit_current;
  wire commit_moved;
  wire engine_pool_read;
  wire [PW-1:0] engine_pool_addr;
  wire walk_write;
  wire [WALK_W-1:0] walk_wdata;
  wire [GW-1:0] out_gate;
  wire out_emit;
  wire out_switch;
  wire out_stepped;
  wire out_run;
  wire [`ALK_SGT_W-1:0] out_slot;
  wire [OPER_W-1:0] out_oper;

  alk_psfp_gate_walk u_walk (
      .clk         (clk),
      .rst         (rst),
      .visit       (visit),
      .visit_gate  (visit_gate_reg),
      .pend        (pend_reg),
      .switched    (switched_reg),
      .horizon     (horizon_reg),
      .horizon_new (horizon_new_reg),
      .commit_time (commit_current),
      .commit_moved(commit_moved),
      .step_pending(step_pending),
      .step_at     (step_at),
      .step_target (step_target),
      .step_armed  (step_armed),
      .step_applied(step_applied_reg),
      .sched_epoch (sched_epoch),
      .step_epoch  (step_epoch),
      .walk_rdata  (walk_rdata),
      .adm0_rdata  (adm0_rdata),
      .adm1_rdata  (adm1_rdata),
      .chg_rdata   (chg_rdata),
      .step_rdata  (step_rdata),
      .pool_rdata  (pool_rdata),
      .pool_read   (engine_pool_read),
      .pool_addr   (engine_pool_addr),
      .walk_write  (walk_write),
      .walk_wdata  (walk_wdata),
      .out_gate    (out_gate),
      .out_emit    (out_emit),
      .out_switch  (out_switch),
      .out_stepped (out_stepped),
      .out_run     (out_run),
      .out_slot    (out_slot),
      .out_oper    (out_oper)
  );

  assign event_valid = out_emit;
  assign event_gate  = out_gate;
  assign event_seq   = out_slot[`ALK_SGT_W-`ALK_EPOCH_W-1-:QW];

  // header-side table
  alk_psfp_gate_look u_look (
      .clk         (clk),
      .rst         (rst),
      .sweep_active(sweep_active),
      .sweep_index (sweep_index[GW-1:0]),
      .write_valid (out_emit),
      .write_gate  (out_gate),
      .write_slot  (out_slot),
      .look_valid  (look_valid),
      .look_gate   (look_gate),
      .look_copies (look_gate_copies),
      .look_time   (look_time),
      .look_epoch  (look_epoch),
      .look_state  (look_state)
  );

  // calculator: one request of the unit at a time, the commit before the step
  localparam [1:0] OWN_NONE = 2'd0;
  localparam [1:0] OWN_COMMIT = 2'd1;
  localparam [1:0] OWN_STEP = 2'd2;

  reg [1:0] calc_owner_reg;
  wire commit_calc_want;
  wire [63:0] commit_calc_base;
  wire [31:0] commit_calc_cycle;
  wire step_calc_want;
  wire [63:0] step_calc_base;
  wire [31:0] step_calc_cycle;
  wire calc_owner_commit = calc_owner_reg == OWN_COMMIT;
  wire calc_owner_step = calc_owner_reg == OWN_STEP;

  always @(posedge clk) begin
    if (rst) begin
      calc_owner_reg <= OWN_NONE;
    end else if (calc_owner_reg == OWN_NONE) begin
      if (commit_calc_want) begin
        calc_owner_reg <= OWN_COMMIT;
      end else if (step_calc_want) begin
        calc_owner_reg <= OWN_STEP;
      end
    end else if (calc_resp_valid) begin
      calc_owner_reg <= OWN_NONE;
    end
  end

  assign calc_req_valid = (calc_owner_commit && commit_calc_want) || (calc_owner_step && step_calc_want);
  assign calc_req_base = calc_owner_step ? step_calc_base : commit_calc_base;
  assign calc_req_cycle = calc_owner_step ? step_calc_cycle : commit_calc_cycle;
  assign calc_req_now = calc_owner_step ? step_target : commit_current;

  // commit sequencer
  wire commit_start;
  wire commit_adm_read;
  wire commit_chg_write;
  wire [GW-1:0] commit_gate;
  wire [63:0] commit_change;

  alk_psfp_gate_commit u_commit (
      .clk         (clk),
      .rst         (rst),
      .phase       (phase_reg),
      .commit_valid(commit_valid),
      .commit_time (commit_time),
      .step_pending(step_pending),
      .step_at     (step_at),
      .step_offset (step_offset),
      .pending     (sch_pending),
      .dirty       (dirty_reg),
      .adm0_rdata  (adm0_rdata),
      .adm1_rdata  (adm1_rdata),
      .calc_want   (commit_calc_want),
      .calc_ready  (calc_req_ready && calc_owner_commit),
      .calc_resp   (calc_resp_valid && calc_owner_commit),
      .calc_future (calc_resp_future),
      .calc_start  (calc_resp_start),
      .calc_base   (commit_calc_base),
      .calc_cycle  (commit_calc_cycle),
      .busy        (commit_busy),
      .start       (commit_start),
      .adm_read    (commit_adm_read),
      .change_write(commit_chg_write),
      .gate        (commit_gate),
      .change_time (commit_change),
      .current_time(commit_current),
      .moved       (commit_moved),
      .change_error(evt_change_error)
  );

  // table access
  wire tbl_want;
  wire tbl_grant;
  wire tbl_pool;
  wire tbl_oper;
  wire tbl_write;
  wire tbl_word1;
  wire [GW-1:0] tbl_gate;
  wire [PW-1:0] tbl_pool_index;
  wire [`ALK_TBL_DATA_W-1:0] tbl_data;

  alk_psfp_gate_tbl u_tbl (
      .clk          (clk),
      .rst          (rst),
      .tbl_cmd_valid(tbl_cmd_valid),
      .tbl_cmd_table(tbl_cmd_table),
      .tbl_cmd_op   (tbl_cmd_op),
      .tbl_cmd_index(tbl_cmd_index),
      .tbl_cmd_data (tbl_cmd_data),
      .tbl_done     (tbl_done),
      .tbl_status   (tbl_status),
      .tbl_index    (tbl_index),
      .tbl_rdata    (tbl_rdata),
      .sch_pending  (sch_pending),
      .step_pending (step_pending),
      .want         (tbl_want),
      .grant        (tbl_grant),
      .for_pool     (tbl_pool),
      .for_oper     (tbl_oper),
      .write        (tbl_write),
      .word1        (tbl_word1),
      .gate         (tbl_gate),
      .pool_index   (tbl_pool_index),
      .data         (tbl_data),
      .pool_rdata   (pool_rdata),
      .oper_rdata   (oper_rdata),
      .adm0_rdata   (adm0_rdata),
      .adm1_rdata   (adm1_rdata),
      .chg_rdata    (chg_rdata),
      .gate_inv_rx  (inv_rx_flag_reg[tbl_gate]),
      .gate_octets  (octets_flag_reg[tbl_gate]),
      .gate_pending (pend_reg[tbl_gate]),
      .gate_run     (run_reg[tbl_gate])
  );

  // step sequencer and the interval sums it searches
  wire step_oper_want;
  wire [GW-1:0] step_oper_gate;
  wire step_adm_want;
  wire step_pool_want;
  wire [PW-1:0] step_pool_addr;
  wire step_save_want;
  wire [GW-1:0] step_save_gate;
  wire [STEP_W-1:0] step_save_data;
  wire sum_pool_want;
  wire [PW-1:0] sum_pool_addr;
  wire sum_clean;
  wire sum_read;
  wire [PW-1:0] sum_addr;
  wire [`ALK_SG_SUM_W-1:0] sum_rdata;

  // even cycles serve the pool to the step, the table and the sums in turn, odd ones the engine
  wire step_oper_grant = step_oper_want && !phase_reg && !sweep_active;
  wire step_adm_grant = step_adm_want && phase_reg && !commit_adm_read && !commit_chg_write && !sweep_active;
  wire step_pool_grant = step_pool_want && !phase_reg && !sweep_active;
  wire step_save_grant = step_save_want && phase_reg && !sweep_active;
  wire tbl_pool_grant = tbl_want && tbl_pool && !phase_reg && !step_pool_want && !sweep_active;
  wire sum_pool_grant = sum_pool_want && !phase_reg && !step_pool_want && !(tbl_want && tbl_pool) &&
      !sweep_active;
  wire tbl_oper_grant = tbl_want && !tbl_pool && tbl_oper && !phase_reg && !step_oper_want && !sweep_active;
  wire tbl_adm_grant = tbl_want && !tbl_pool && !tbl_oper && phase_reg && !commit_adm_read && !commit_chg_write &&
      !step_adm_want && !sweep_active;

  assign tbl_grant = tbl_pool_grant || tbl_oper_grant || tbl_adm_grant;

  alk_psfp_gate_step u_step (
      .clk           (clk),
      .rst           (rst),
      .step_pending  (step_pending),
      .step_at       (step_at),
      .step_offset   (step_offset),
      .finish        (step_finish_reg),
      .run           (run_reg),
      .pend          (pend_reg),
      .commit_busy   (commit_busy),
      .commit_gate   (commit_gate),
      .armed         (step_armed),
      .target        (step_target),
      .calc_want     (step_calc_want),
      .calc_ready    (calc_req_ready && calc_owner_step),
      .calc_resp     (calc_resp_valid && calc_owner_step),
      .calc_future   (calc_resp_future),
      .calc_start    (calc_resp_start),
      .calc_base     (step_calc_base),
      .calc_cycle    (step_calc_cycle),
      .oper_want     (step_oper_want),
      .oper_grant    (step_oper_grant),
      .oper_gate     (step_oper_gate),
      .oper_change   (oper_rdata[`ALK_SGO_CHANGE+:64]),
      .oper_cycle    (oper_rdata[`ALK_SGP_CYCLE]),
      .oper_start    (oper_rdata[`ALK_SGO_START+:PW]),
      .oper_len      (oper_rdata[`ALK_SGO_LEN+:LW]),
      .adm_want      (step_adm_want),
      .adm_grant     (step_adm_grant),
      .adm_init      (adm1_rdata[`ALK_SGP_INIT_IPV_EN:`ALK_SGP_INIT_OPEN]),
      .adm_cycle     (adm0_rdata[`ALK_SGP_CYCLE]),
      .adm_start     (adm1_rdata[`ALK_SGP_START]),
      .adm_len       (adm1_rdata[`ALK_SGP_LEN]),
      .adm_enable    (adm1_rdata[`ALK_SGP_ENABLE]),
      .adm_change    (chg_rdata),
      .pool_want     (step_pool_want),
      .pool_grant    (step_pool_grant),
      .pool_addr     (step_pool_addr),
      .pool_state    (pool_rdata[4:0]),
      .pool_interval (pool_rdata[36:5]),
      .pool_octet_max(pool_rdata[68:37]),
      .sum_clean     (sum_clean),
      .sum_read      (sum_read),
      .sum_addr      (sum_addr),
      .sum_rdata     (sum_rdata),
      .save_want     (step_save_want),
      .save_grant    (step_save_grant),
      .save_gate     (step_save_gate),
      .save_data     (step_save_data)
  );

  alk_psfp_gate_sum u_sum (
      .clk               (clk),
      .rst               (rst),
      .sweep_active      (sweep_active),
      .sweep_index       (sweep_index),
      .pool_written      (tbl_pool_grant && tbl_write),
      .pool_written_index(tbl_pool_index),
      .pool_want         (sum_pool_want),
      .pool_grant        (sum_pool_grant),
      .pool_addr         (sum_pool_addr),
      .pool_interval     (pool_rdata[36:5]),
      .clean             (sum_clean),
      .read_valid        (sum_read),
      .read_addr         (sum_addr),
      .read_data         (sum_rdata)
  );

  // per-gate flags
  wire tbl_param_write = tbl_adm_grant && tbl_write;

  always @(posedge clk) begin
    if (rst) begin
      pend_reg        <= {GN{1'b0}};
      dirty_reg       <= {GN{1'b0}};
      run_reg         <= {GN{1'b0}};
      switched_reg    <= {GN{1'b0}};
      inv_rx_en_reg   <= {GN{1'b0}};
      octets_en_reg   <= {GN{1'b0}};
      inv_rx_flag_reg <= {GN{1'b0}};
      octets_flag_reg <= {GN{1'b0}};
    end else if (!sweep_active) begin
      if (commit_start) begin
        dirty_reg <= {GN{1'b0}};
      end
      if (commit_chg_write) begin
        pend_reg[commit_gate] <= 1'b1;
      end
      if (out_switch) begin
        pend_reg[out_gate] <= 1'b0;
      end
      if (walk_write) begin
        run_reg[out_gate] <= out_run;
      end
      if (step_finish_reg) begin
        switched_reg <= {GN{1'b0}};
      end else if (out_stepped) begin
        switched_reg[out_gate] <= 1'b1;
      end
      if (tbl_param_write) begin
        dirty_reg[tbl_gate] <= 1'b1;
      end
      if (tbl_param_write && tbl_word1) begin
        inv_rx_en_reg[tbl_gate] <= tbl_data[`ALK_SGP_INV_RX_EN];
        octets_en_reg[tbl_gate] <= tbl_data[`ALK_SGP_OCTETS_EN];
        if (tbl_data[`ALK_SGP_INV_RX]) begin
          inv_rx_flag_reg[tbl_gate] <= 1'b0;
        end
        if (tbl_data[`ALK_SGP_OCTETS]) begin
          octets_flag_reg[tbl_gate] <= 1'b0;
        end
      end
      if (set_inv_rx) begin
        inv_rx_flag_reg[set_gate] <= 1'b1;
      end
      if (set_octets) begin
        octets_flag_reg[set_gate] <= 1'b1;
      end
    end
  end

  assign sch_pending = commit_busy || (|pend_reg);
  assign inv_rx_en   = inv_rx_en_reg;
  assign octets_en   = octets_en_reg;
  assign inv_rx_flag = inv_rx_flag_reg;
  assign octets_flag = octets_flag_reg;

  // ram port selection
  reg adm_en;
  reg adm0_we;
  reg adm1_we;
  reg [GW-1:0] adm_addr;
  reg chg_en;
  reg chg_we;
  reg [GW-1:0] chg_addr;
  reg walk_en;
  reg walk_we;
  reg [GW-1:0] walk_addr;
  reg oper_en;
  reg oper_we;
  reg [GW-1:0] oper_addr;
  reg pool_en;
  reg pool_we;
  reg [PW-1:0] pool_addr;

  always @(*) begin
    adm_en = sweep_active || visit || commit_adm_read || step_adm_grant || tbl_adm_grant;
    adm0_we = sweep_active || (tbl_adm_grant && tbl_write && !tbl_word1);
    adm1_we = sweep_active || (tbl_adm_grant && tbl_write && tbl_word1);
    adm_addr = visit_gate_reg;
    chg_en = sweep_active || visit || commit_chg_write || step_adm_grant || (tbl_adm_grant && !tbl_write);
    chg_we = sweep_active || commit_chg_write;
    chg_addr = visit_gate_reg;
    walk_en = sweep_active || visit || walk_write;
    walk_we = sweep_active || walk_write;
    walk_addr = walk_write ? out_gate : visit_gate_reg;
    oper_en = sweep_active || out_switch || step_oper_grant || tbl_oper_grant;
    oper_we = sweep_active || out_switch;
    oper_addr = out_gate;
    pool_en   = sweep_active || engine_pool_read || step_pool_grant || tbl_pool_grant || sum_pool_grant;
    pool_we = sweep_active || (tbl_pool_grant && tbl_write);
    pool_addr = engine_pool_addr;
    if (sweep_active) begin
      adm_addr  = sweep_index[GW-1:0];
      chg_addr  = sweep_index[GW-1:0];
      walk_addr = sweep_index[GW-1:0];
      oper_addr = sweep_index[GW-1:0];
      pool_addr = sweep_index;
    end else begin
      if (commit_adm_read || commit_chg_write) begin
        adm_addr = commit_gate;
        chg_addr = commit_gate;
      end
      if (step_adm_grant) begin
        adm_addr = step_oper_gate;
        chg_addr = step_oper_gate;
      end
      if (tbl_adm_grant) begin
        adm_addr = tbl_gate;
        chg_addr = tbl_gate;
      end
      if (step_oper_grant) begin
        oper_addr = step_oper_gate;
      end
      if (tbl_oper_grant) begin
        oper_addr = tbl_gate;
      end
      if (step_pool_grant) begin
        pool_addr = step_pool_addr;
      end
      if (tbl_pool_grant) begin
        pool_addr = tbl_pool_index;
      end
      if (sum_pool_grant) begin
        pool_addr = sum_pool_addr;
      end
    end
  end

  wire [CTRL_W-1:0] adm1_wdata = sweep_active ? ({{(CTRL_W - 1) {1'b0}}, 1'b1} << `ALK_SGP_INIT_OPEN) :
      tbl_data[CTRL_W-1:0];
  wire [ENTRY_W-1:0] pool_wdata = sweep_active ? CLEARED_ENTRY :
      {tbl_data[`ALK_SGE_OCTET_MAX], tbl_data[`ALK_SGE_INTERVAL], tbl_data[4:0]};

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (128),
      .ADDR_W(GW)
  ) u_adm0 (
      .clk  (clk),
      .en   (adm_en),
      .we   (adm0_we),
      .addr (adm_addr),
      .wdata(sweep_active ? 128'd0 : tbl_data),
      .rdata(adm0_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (CTRL_W),
      .ADDR_W(GW)
  ) u_adm1 (
      .clk  (clk),
      .en   (adm_en),
      .we   (adm1_we),
      .addr (adm_addr),
      .wdata(adm1_wdata),
      .rdata(adm1_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (64),
      .ADDR_W(GW)
  ) u_chg (
      .clk  (clk),
      .en   (chg_en),
      .we   (chg_we),
      .addr (chg_addr),
      .wdata(sweep_active ? 64'd0 : commit_change),
      .rdata(chg_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (WALK_W),
      .ADDR_W(GW)
  ) u_walk_ram (
      .clk  (clk),
      .en   (walk_en),
      .we   (walk_we),
      .addr (walk_addr),
      .wdata(sweep_active ? {WALK_W{1'b0}} : walk_wdata),
      .rdata(walk_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (OPER_W),
      .ADDR_W(GW)
  ) u_oper (
      .clk  (clk),
      .en   (oper_en),
      .we   (oper_we),
      .addr (oper_addr),
      .wdata(sweep_active ? {OPER_W{1'b0}} : out_oper),
      .rdata(oper_rdata)
  );

  // the pool registers its requests, so its data arrive two cycles after them
  alk_ram_sp #(
      .DEPTH    (`ALK_SG_POOL),
      .WIDTH    (ENTRY_W),
      .ADDR_W   (PW),
      .INPUT_REG(1)
  ) u_pool (
      .clk  (clk),
      .en   (pool_en),
      .we   (pool_we),
      .addr (pool_addr),
      .wdata(pool_wdata),
      .rdata(pool_rdata)
  );

  alk_ram_sp #(
      .DEPTH (GN),
      .WIDTH (STEP_W),
      .ADDR_W(GW)
  ) u_stepped (
      .clk  (clk),
      .en   (sweep_active || visit || step_save_grant),
      .we   (sweep_active || step_save_grant),
      .addr (sweep_active ? sweep_index[GW-1:0] : (visit ? visit_gate_reg : step_save_gate)),
      .wdata(sweep_active ? {STEP_W{1'b0}} : step_save_data),
      .rdata(step_rdata)
  );

endmodule
