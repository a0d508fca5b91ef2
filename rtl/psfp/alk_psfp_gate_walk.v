`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_walk (
    input  wire                       clk,
    input  wire                       rst,
    input  wire                       visit,
    input  wire [ `ALK_SG_GATE_W-1:0] visit_gate,
    input  wire [  `ALK_SG_GATES-1:0] pend,
    input  wire [  `ALK_SG_GATES-1:0] switched,
    input  wire [               63:0] horizon,
    input  wire [               63:0] horizon_new,
    input  wire [               63:0] commit_time,
    input  wire                       commit_moved,
    input  wire                       step_pending,
    input  wire [               63:0] step_at,
    input  wire [               63:0] step_target,
    input  wire                       step_armed,
    input  wire                       step_applied,
    input  wire [   `ALK_EPOCH_W-1:0] sched_epoch,
    input  wire [   `ALK_EPOCH_W-1:0] step_epoch,
    input  wire [     `ALK_SGW_W-1:0] walk_rdata,
    input  wire [              127:0] adm0_rdata,
    input  wire [`ALK_SGP_CTRL_W-1:0] adm1_rdata,
    input  wire [               63:0] chg_rdata,
    input  wire [ `ALK_SG_STEP_W-1:0] step_rdata,
    input  wire [               68:0] pool_rdata,
    output wire                       pool_read,
    output wire [ `ALK_SG_POOL_W-1:0] pool_addr,
    output wire                       walk_write,
    output wire [     `ALK_SGW_W-1:0] walk_wdata,
    output wire [ `ALK_SG_GATE_W-1:0] out_gate,
    output wire                       out_emit,
    output wire                       out_switch,
    output wire                       out_stepped,
    output wire                       out_run,
    output wire [     `ALK_SGT_W-1:0] out_slot,
    output wire [     `ALK_SGO_W-1:0] out_oper
);

  localparam GW = `ALK_SG_GATE_W;
  localparam PW = `ALK_SG_POOL_W;
  localparam LW = `ALK_SG_LEN_W;
  localparam QW = `ALK_SG_SEQ_W;
  localparam EW = `ALK_EPOCH_W;
  localparam CTRL_W = `ALK_SGP_CTRL_W;
  localparam ENTRY_W = 69;
  localparam WALK_W = `ALK_SGW_W;
  localparam OPER_W = `ALK_SGO_W;
  localparam STEP_W = `ALK_SG_STEP_W;
  localparam SN_W = `ALK_SGS_W - QW;

  // stepped result: entry state, cycle end, next event, index, list and admin flags
  localparam ST_IDX = 165;
  localparam ST_RUN = 177;
  localparam ST_ADMIN = 178;

  localparam K_RUN = `ALK_SGW_RUN;
  localparam K_SEEN = `ALK_SGW_SEEN;
  localparam K_IDX = `ALK_SGW_IDX;
  localparam K_NEXT = `ALK_SGW_NEXT;
  localparam K_END = `ALK_SGW_END;
  localparam K_CYCLE = `ALK_SGW_CYCLE;
  localparam K_CE = `ALK_SGW_CE;
  localparam ADM_CYCLE = 64;
  localparam ADM_EXT = 96;
  localparam K_START = `ALK_SGW_START;
  localparam K_LEN = `ALK_SGW_LEN;
  localparam K_SEQ = `ALK_SGW_SEQ;
  localparam K_IDLE = `ALK_SGW_IDLE;

  // event kinds
  localparam [2:0] EV_NONE = 3'd0;
  localparam [2:0] EV_INIT = 3'd1;
  localparam [2:0] EV_SEEN = 3'd2;
  localparam [2:0] EV_LIST = 3'd3;
  localparam [2:0] EV_RESTART = 3'd4;
  localparam [2:0] EV_SWITCH = 3'd5;
  localparam [2:0] EV_STEP = 3'd6;
  localparam [2:0] EV_STEP_IDLE = 3'd7;

  `include "alk_psfp_cmp.vh"

  // the idle field holds the state inverted in its open bit, so a swept word reads open
  function [SN_W-1:0] idle_state;
    input [4:0] idle;
    begin
      idle_state = {32'd0, idle[4:1], !idle[0]};
    end
  endfunction

  // stage valids and gates, v_valid_reg[k] marks stage k+1
  reg [6:0] v_valid_reg;
  reg [GW-1:0] v_gate_reg[1:7];

  always @(posedge clk) begin
    if (rst) begin
      v_valid_reg <= 7'd0;
    end else begin
      v_valid_reg <= {v_valid_reg[5:0], visit};
    end
  end

  always @(posedge clk) begin
    v_gate_reg[1] <= visit_gate;
    v_gate_reg[2] <= v_gate_reg[1];
    v_gate_reg[3] <= v_gate_reg[2];
    v_gate_reg[4] <= v_gate_reg[3];
    v_gate_reg[5] <= v_gate_reg[4];
    v_gate_reg[6] <= v_gate_reg[5];
    v_gate_reg[7] <= v_gate_reg[6];
  end

  // stage 1, ram data and halves of every comparison
  wire [WALK_W-1:0] w1 = walk_rdata;
  wire [63:0] w1_next = w1[K_NEXT+:64];
  wire [63:0] w1_end = w1[K_END+:64];
  wire [63:0] chg1 = chg_rdata;
  wire switched1 = switched[v_gate_reg[1]];
  wire [63:0] hor1 = switched1 ? horizon_new : horizon;

  reg [WALK_W-1:0] w2_reg;
  reg [127:0] a0_2_reg;
  reg [CTRL_W-1:0] a1_2_reg;
  reg [63:0] chg2_reg;
  reg pend2_reg;
  reg [2:0] h_next_end_reg;
  reg [2:0] h_next_chg_reg;
  reg [2:0] h_end_chg_reg;
  reg [2:0] h_ct_chg_reg;
  reg [2:0] h_hor_next_reg;
  reg [2:0] h_hor_end_reg;
  reg [2:0] h_hor_chg_reg;
  reg [2:0] h_hor_ct_reg;
  reg [2:0] h_end_ct_reg;
  reg [STEP_W-1:0] st2_reg;
  reg switched2_reg;
  reg [2:0] h_hor_at_reg;
  reg [2:0] h_next_at_reg;
  reg [2:0] h_end_at_reg;
  reg [2:0] h_chg_at_reg;
  reg [2:0] h_ct_at_reg;
  reg [2:0] h_target_ct_reg;

  always @(posedge clk) begin
    st2_reg        <= step_rdata;
    switched2_reg  <= switched1;
    h_hor_at_reg   <= half_cmp(horizon, step_at);
    h_next_at_reg  <= half_cmp(w1_next, step_at);
    h_end_at_reg   <= half_cmp(w1_end, step_at);
    h_chg_at_reg   <= half_cmp(chg1, step_at);
    h_ct_at_reg    <= half_cmp(commit_time, step_at);
    h_target_ct_reg <= half_cmp(step_target, commit_time);
    w2_reg         <= w1;
    a0_2_reg       <= adm0_rdata;
    a1_2_reg       <= adm1_rdata;
    chg2_reg       <= chg1;
    pend2_reg      <= pend[v_gate_reg[1]];
    h_next_end_reg <= half_cmp(w1_next, w1_end);
    h_next_chg_reg <= half_cmp(w1_next, chg1);
    h_end_chg_reg  <= half_cmp(w1_end, chg1);
    h_ct_chg_reg   <= half_cmp(commit_time, chg1);
    h_hor_next_reg <= half_cmp(hor1, w1_next);
    h_hor_end_reg  <= half_cmp(hor1, w1_end);
    h_hor_chg_reg  <= half_cmp(hor1, chg1);
    h_hor_ct_reg   <= half_cmp(hor1, commit_time);
    h_end_ct_reg   <= half_cmp(w1_end, commit_time);
  end

  // stage 2, choice of the next event
  wire run2 = w2_reg[K_RUN];
  wire seen2 = w2_reg[K_SEEN];
  wire [LW-1:0] idx2 = w2_reg[K_IDX+:LW];
  wire [LW-1:0] len2 = w2_reg[K_LEN+:LW];
  wire list_ok2 = (idx2 < len2) && less(h_next_end_reg);
  wire chg_le_list2 = list_ok2 ? !less(h_next_chg_reg) : !less(h_end_chg_reg);
  reg [2:0] kind2;
  reg due2;
  reg [2:0] walk_kind2;
  reg walk_due2;
  reg walk_before2;

  always @(*) begin
    walk_kind2   = EV_NONE;
    walk_due2    = 1'b0;
    walk_before2 = 1'b0;
    if (pend2_reg && !seen2 && !run2) begin
      walk_kind2   = less(h_ct_chg_reg) ? EV_INIT : EV_SEEN;
      walk_due2    = less(h_ct_chg_reg) ? !less(h_hor_ct_reg) : 1'b1;
      walk_before2 = less(h_ct_at_reg);
    end else if (pend2_reg && (!run2 || chg_le_list2)) begin
      walk_kind2   = EV_SWITCH;
      walk_due2    = !less(h_hor_chg_reg);
      walk_before2 = less(h_chg_at_reg);
    end else if (run2 && list_ok2) begin
      walk_kind2   = EV_LIST;
      walk_due2    = !less(h_hor_next_reg);
      walk_before2 = less(h_next_at_reg);
    end else if (run2) begin
      walk_kind2   = EV_RESTART;
      walk_due2    = !less(h_hor_end_reg);
      walk_before2 = less(h_end_at_reg);
    end
  end

  // While a step is announced, the old walk writes only the events before its instant. A gate
  // takes the stepped walk once these are written and its horizon reaches the instant, and at
  // once after the step if it has not by then.
  // The times of a commit taken during the announcement are already in the new time, so only
  // the stepped walk writes its events.
  wire old_walk2 = step_pending && !switched2_reg;
  wire pend_kind2 = (walk_kind2 == EV_INIT) || (walk_kind2 == EV_SEEN) || (walk_kind2 == EV_SWITCH);
  wire before2 = walk_before2 && !(commit_moved && pend_kind2);
  wire step_due2 = step_armed && !switched2_reg && (step_applied || (!less(
      h_hor_at_reg
  ) && !(walk_due2 && before2)));

  // a stepped result from the admin list switches a gate still pending; a pending gate without
  // a list shows the admin initial state once the landing reaches the commit's CurrentTime
  wire step_switch2 = st2_reg[ST_ADMIN] && pend2_reg;
  wire step_init2 = pend2_reg && !less(h_target_ct_reg);

  always @(*) begin
    kind2 = walk_kind2;
    due2  = walk_due2 && !(old_walk2 && !before2);
    if (step_due2) begin
      kind2 = st2_reg[ST_RUN] ? EV_STEP : EV_STEP_IDLE;
      due2  = 1'b1;
    end
  end

  reg [WALK_W-1:0] w3_reg;
  reg [127:0] a0_3_reg;
  reg [CTRL_W-1:0] a1_3_reg;
  reg [63:0] chg3_reg;
  reg [2:0] kind3_reg;
  reg [63:0] time3_reg;
  reg [PW-1:0] pool_addr3_reg;
  reg [16:0] end_c_part3_reg[0:2];
  reg [16:0] end_ce_part3_reg[0:2];
  reg [16:0] adm_ce_part3_reg[0:2];
  reg ce_top3_reg;
  reg [31:0] end_hi_inc3_reg[1:2];
  reg end_after_ct3_reg;
  reg pend3_reg;
  reg new3_reg;
  reg step_switch3_reg;
  reg step_init3_reg;
  reg [STEP_W-1:0] st3_reg;

  always @(posedge clk) begin
    st3_reg           <= st2_reg;
    pend3_reg         <= pend2_reg;
    new3_reg          <= switched2_reg || step_due2;
    step_switch3_reg  <= step_switch2;
    step_init3_reg    <= step_init2;
    w3_reg            <= w2_reg;
    a0_3_reg          <= a0_2_reg;
    a1_3_reg          <= a1_2_reg;
    chg3_reg          <= chg2_reg;
    kind3_reg         <= due2 ? kind2 : EV_NONE;
    end_after_ct3_reg <= !less(h_end_ct_reg);
    end_c_part3_reg[0] <= {1'b0, w2_reg[K_END+:16]} + {1'b0, w2_reg[K_CYCLE+:16]};
    end_c_part3_reg[1] <= {1'b0, w2_reg[K_END+16+:16]} + {1'b0, w2_reg[K_CYCLE+16+:16]};
    end_c_part3_reg[2] <= {1'b0, w2_reg[K_END+16+:16]} + {1'b0, w2_reg[K_CYCLE+16+:16]} + 17'd1;
    end_ce_part3_reg[0] <= {1'b0, w2_reg[K_END+:16]} + {1'b0, w2_reg[K_CE+:16]};
    end_ce_part3_reg[1] <= {1'b0, w2_reg[K_END+16+:16]} + {1'b0, w2_reg[K_CE+16+:16]};
    end_ce_part3_reg[2] <= {1'b0, w2_reg[K_END+16+:16]} + {1'b0, w2_reg[K_CE+16+:16]} + 17'd1;
    ce_top3_reg <= w2_reg[K_CE+32];
    end_hi_inc3_reg[1] <= w2_reg[K_END+32+:32] + 32'd1;
    end_hi_inc3_reg[2] <= w2_reg[K_END+32+:32] + 32'd2;
    adm_ce_part3_reg[0] <= {1'b0, a0_2_reg[ADM_CYCLE+:16]} + {1'b0, a0_2_reg[ADM_EXT+:16]};
    adm_ce_part3_reg[1] <= {1'b0, a0_2_reg[ADM_CYCLE+16+:16]} + {1'b0, a0_2_reg[ADM_EXT+16+:16]};
    adm_ce_part3_reg[2] <= {1'b0, a0_2_reg[ADM_CYCLE+16+:16]} + {1'b0, a0_2_reg[ADM_EXT+16+:16]} +
        17'd1;
    case (kind2)
      EV_INIT:               time3_reg <= commit_time;
      EV_STEP, EV_STEP_IDLE: time3_reg <= step_target;
      EV_SWITCH:             time3_reg <= chg2_reg;
      EV_LIST:               time3_reg <= w2_reg[K_NEXT+:64];
      default:               time3_reg <= w2_reg[K_END+:64];
    endcase
    case (kind2)
      EV_SWITCH: pool_addr3_reg <= a1_2_reg[`ALK_SGP_START];
      EV_LIST:   pool_addr3_reg <= w2_reg[K_START+:PW] + idx2[PW-1:0];
      default:   pool_addr3_reg <= w2_reg[K_START+:PW];
    endcase
  end

  assign pool_read = v_valid_reg[2];
  assign pool_addr = pool_addr3_reg;

  // stage 3, pool read in an odd cycle; cycle end candidates joined
  reg [WALK_W-1:0] w4_reg;
  reg [127:0] a0_4_reg;
  reg [CTRL_W-1:0] a1_4_reg;
  reg [63:0] chg4_reg;
  reg [2:0] kind4_reg;
  reg [63:0] time4_reg;
  reg [63:0] end_ce4_reg;
  reg [63:0] end_c4_reg;
  reg [32:0] adm_ce4_reg;

  // cycle end candidates from their 16-bit parts, the upper half chosen by the carries
  wire [16:0] end_c_middle3 = end_c_part3_reg[0][16] ? end_c_part3_reg[2] : end_c_part3_reg[1];
  wire [31:0] end_c_hi3 = end_c_middle3[16] ? end_hi_inc3_reg[1] : w3_reg[K_END+32+:32];
  wire [16:0] end_ce_middle3 = end_ce_part3_reg[0][16] ? end_ce_part3_reg[2] : end_ce_part3_reg[1];
  reg [31:0] end_ce_hi3;
  wire [16:0] adm_ce_middle3 = adm_ce_part3_reg[0][16] ? adm_ce_part3_reg[2] : adm_ce_part3_reg[1];

  always @(*) begin
    case ({end_ce_middle3[16], ce_top3_reg})
      2'b00:   end_ce_hi3 = w3_reg[K_END+32+:32];
      2'b11:   end_ce_hi3 = end_hi_inc3_reg[2];
      default: end_ce_hi3 = end_hi_inc3_reg[1];
    endcase
  end
  reg end_after_ct4_reg;
  reg pend4_reg;
  reg new4_reg;
  reg step_switch4_reg;
  reg step_init4_reg;
  reg [STEP_W-1:0] st4_reg;

  always @(posedge clk) begin
    st4_reg <= st3_reg;
    pend4_reg <= pend3_reg;
    new4_reg <= new3_reg;
    step_switch4_reg <= step_switch3_reg;
    step_init4_reg <= step_init3_reg;
    w4_reg <= w3_reg;
    a0_4_reg <= a0_3_reg;
    a1_4_reg <= a1_3_reg;
    chg4_reg <= chg3_reg;
    kind4_reg <= kind3_reg;
    time4_reg <= time3_reg;
    end_after_ct4_reg <= end_after_ct3_reg;
    end_ce4_reg <= {end_ce_hi3, end_ce_middle3[15:0], end_ce_part3_reg[0][15:0]};
    end_c4_reg <= {end_c_hi3, end_c_middle3[15:0], end_c_part3_reg[0][15:0]};
    adm_ce4_reg <= {adm_ce_middle3, adm_ce_part3_reg[0][15:0]};
  end


  // stage 4, the pool request in its input register; restart rule
  wire [2:0] h_chg_ce4 = half_cmp(end_ce4_reg, chg4_reg);

  reg [WALK_W-1:0] w5_reg;
  reg [127:0] a0_5_reg;
  reg [CTRL_W-1:0] a1_5_reg;
  reg [63:0] chg5_reg;
  reg [2:0] kind5_reg;
  reg [63:0] time5_reg;
  reg [63:0] end_c5_reg;
  reg [2:0] h_chg_ce5_reg;
  reg end_after_ct5_reg;
  reg [16:0] chg_cycle_part5_reg[0:2];
  reg [31:0] chg_hi_inc5_reg;
  reg [32:0] adm_ce5_reg;
  reg pend5_reg;
  reg new5_reg;
  reg step_switch5_reg;
  reg step_init5_reg;
  reg [STEP_W-1:0] st5_reg;

  always @(posedge clk) begin
    st5_reg           <= st4_reg;
    pend5_reg         <= pend4_reg;
    new5_reg          <= new4_reg;
    step_switch5_reg  <= step_switch4_reg;
    step_init5_reg    <= step_init4_reg;
    w5_reg            <= w4_reg;
    a0_5_reg          <= a0_4_reg;
    a1_5_reg          <= a1_4_reg;
    chg5_reg          <= chg4_reg;
    kind5_reg         <= kind4_reg;
    time5_reg         <= time4_reg;
    end_c5_reg        <= end_c4_reg;
    h_chg_ce5_reg     <= h_chg_ce4;
    end_after_ct5_reg <= end_after_ct4_reg;
    chg_cycle_part5_reg[0] <= {1'b0, chg4_reg[15:0]} + {1'b0, a0_4_reg[ADM_CYCLE+:16]};
    chg_cycle_part5_reg[1] <= {1'b0, chg4_reg[31:16]} + {1'b0, a0_4_reg[ADM_CYCLE+16+:16]};
    chg_cycle_part5_reg[2] <= {1'b0, chg4_reg[31:16]} + {1'b0, a0_4_reg[ADM_CYCLE+16+:16]} + 17'd1;
    chg_hi_inc5_reg <= chg4_reg[63:32] + 32'd1;
    adm_ce5_reg       <= adm_ce4_reg;
  end

  // stage 5, pool entry; event time plus interval, low half; change plus cycle joined
  wire [16:0] chg_cycle_middle5 = chg_cycle_part5_reg[0][16] ? chg_cycle_part5_reg[2] :
      chg_cycle_part5_reg[1];
  wire [31:0] chg_cycle_hi5 = chg_cycle_middle5[16] ? chg_hi_inc5_reg : chg5_reg[63:32];
  wire [31:0] interval5 = pool_rdata[36:5];

  reg [WALK_W-1:0] w6_reg;
  reg [127:0] a0_6_reg;
  reg [CTRL_W-1:0] a1_6_reg;
  reg [63:0] chg6_reg;
  reg [2:0] kind6_reg;
  reg [63:0] time6_reg;
  reg [ENTRY_W-1:0] entry6_reg;
  reg [32:0] next_lo6_reg;
  reg [63:0] end_c6_reg;
  reg [2:0] h_chg_ce6_reg;
  reg end_after_ct6_reg;
  reg [63:0] chg_cycle6_reg;
  reg [32:0] adm_ce6_reg;
  reg pend6_reg;
  reg new6_reg;
  reg step_switch6_reg;
  reg step_init6_reg;
  reg [STEP_W-1:0] st6_reg;

  always @(posedge clk) begin
    st6_reg           <= st5_reg;
    pend6_reg         <= pend5_reg;
    new6_reg          <= new5_reg;
    step_switch6_reg  <= step_switch5_reg;
    step_init6_reg    <= step_init5_reg;
    w6_reg            <= w5_reg;
    a0_6_reg          <= a0_5_reg;
    a1_6_reg          <= a1_5_reg;
    chg6_reg          <= chg5_reg;
    kind6_reg         <= kind5_reg;
    time6_reg         <= time5_reg;
    entry6_reg        <= pool_rdata;
    next_lo6_reg      <= {1'b0, time5_reg[31:0]} + {1'b0, interval5};
    end_c6_reg        <= end_c5_reg;
    h_chg_ce6_reg     <= h_chg_ce5_reg;
    end_after_ct6_reg <= end_after_ct5_reg;
    chg_cycle6_reg <= {chg_cycle_hi5, chg_cycle_middle5[15:0], chg_cycle_part5_reg[0][15:0]};
    adm_ce6_reg       <= adm_ce5_reg;
  end

  // stage 6, high halves; new walk word and slot
  wire [63:0] next6 = {time6_reg[63:32] + {31'd0, next_lo6_reg[32]}, next_lo6_reg[31:0]};
  wire truncate6 = pend6_reg && end_after_ct6_reg && !less(h_chg_ce6_reg);
  wire adm_enable6 = a1_6_reg[`ALK_SGP_ENABLE];
  wire [4:0] adm_idle6 = {
    a1_6_reg[`ALK_SGP_INIT_IPV_EN], a1_6_reg[`ALK_SGP_INIT_IPV], !a1_6_reg[`ALK_SGP_INIT_OPEN]
  };
  wire unused_stage6 = &{1'b0, a1_6_reg[31:30], a1_6_reg[11], entry6_reg[36:5], st6_reg[ST_ADMIN:ST_RUN]};
  reg [WALK_W-1:0] walk_next6;
  reg emit6;
  reg [SN_W-1:0] state6;
  reg switch6;

  always @(*) begin
    walk_next6 = w6_reg;
    emit6      = 1'b0;
    switch6    = 1'b0;
    state6     = {entry6_reg[68:37], entry6_reg[4:0]};
    case (kind6_reg)
      EV_INIT: begin
        emit6 = 1'b1;
        walk_next6[K_SEEN] = 1'b1;
        state6 = idle_state(adm_idle6);
      end
      EV_SEEN: begin
        walk_next6[K_SEEN] = 1'b1;
      end
      EV_STEP: begin
        emit6                  = 1'b1;
        walk_next6[K_IDX+:LW]  = st6_reg[ST_IDX+:LW];
        walk_next6[K_NEXT+:64] = st6_reg[37+64+:64];
        walk_next6[K_END+:64]  = st6_reg[37+:64];
        state6                 = st6_reg[36:0];
      end
      EV_STEP_IDLE: begin
        emit6  = 1'b1;
        state6 = idle_state(w6_reg[K_IDLE+:5]);
        if (pend6_reg && !step_switch6_reg) begin
          walk_next6[K_SEEN] = step_init6_reg;
          if (step_init6_reg) begin
            state6 = idle_state(adm_idle6);
          end
        end
      end
      EV_LIST: begin
        emit6                  = 1'b1;
        walk_next6[K_IDX+:LW]  = w6_reg[K_IDX+:LW] + 1'b1;
        walk_next6[K_NEXT+:64] = next6;
      end
      EV_RESTART: begin
        emit6                  = 1'b1;
        walk_next6[K_IDX+:LW]  = {{(LW - 1) {1'b0}}, 1'b1};
        walk_next6[K_NEXT+:64] = next6;
        walk_next6[K_END+:64]  = truncate6 ? chg6_reg : end_c6_reg;
      end
      EV_SWITCH: begin
        emit6                   = 1'b1;
        switch6                 = 1'b1;
        walk_next6[K_SEEN]      = 1'b0;
        walk_next6[K_RUN]       = adm_enable6;
        walk_next6[K_IDX+:LW]   = {{(LW - 1) {1'b0}}, 1'b1};
        walk_next6[K_NEXT+:64]  = next6;
        walk_next6[K_END+:64]   = chg_cycle6_reg;
        walk_next6[K_CYCLE+:32] = a0_6_reg[`ALK_SGP_CYCLE];
        walk_next6[K_CE+:33]    = adm_ce6_reg;
        walk_next6[K_START+:PW] = a1_6_reg[`ALK_SGP_START];
        walk_next6[K_LEN+:LW]   = a1_6_reg[`ALK_SGP_LEN];
        if (!adm_enable6) begin
          walk_next6[K_IDLE+:5] = adm_idle6;
          state6 = idle_state(adm_idle6);
        end
      end
      default: begin
      end
    endcase
    if (step_switch6_reg && ((kind6_reg == EV_STEP) || (kind6_reg == EV_STEP_IDLE))) begin
      switch6                 = 1'b1;
      walk_next6[K_SEEN]      = 1'b0;
      walk_next6[K_RUN]       = adm_enable6;
      walk_next6[K_CYCLE+:32] = a0_6_reg[`ALK_SGP_CYCLE];
      walk_next6[K_CE+:33]    = adm_ce6_reg;
      walk_next6[K_START+:PW] = a1_6_reg[`ALK_SGP_START];
      walk_next6[K_LEN+:LW]   = a1_6_reg[`ALK_SGP_LEN];
      if (!adm_enable6) begin
        walk_next6[K_IDLE+:5] = adm_idle6;
        state6 = idle_state(adm_idle6);
      end
    end
    if (emit6) begin
      walk_next6[K_SEQ+:QW] = w6_reg[K_SEQ+:QW] + 1'b1;
    end
  end

  // stage 7, header slot write and walk write back in an odd cycle
  reg [WALK_W-1:0] w7_reg;
  reg emit7_reg;
  reg switch7_reg;
  reg stepped7_reg;
  reg run7_reg;
  reg [63:0] time7_reg;
  reg [SN_W-1:0] state7_reg;
  reg [EW-1:0] epoch7_reg;
  reg [OPER_W-1:0] oper7_reg;

  always @(posedge clk) begin
    if (rst) begin
      emit7_reg    <= 1'b0;
      switch7_reg  <= 1'b0;
      stepped7_reg <= 1'b0;
    end else begin
      emit7_reg    <= v_valid_reg[5] && emit6;
      switch7_reg  <= v_valid_reg[5] && switch6;
      stepped7_reg <= v_valid_reg[5] && ((kind6_reg == EV_STEP) || (kind6_reg == EV_STEP_IDLE));
    end
  end

  // events of the stepped walk are in the epoch that the step starts
  always @(posedge clk) begin
    w7_reg     <= walk_next6;
    run7_reg   <= walk_next6[K_RUN];
    time7_reg  <= time6_reg;
    state7_reg <= state6;
    epoch7_reg <= new6_reg ? step_epoch : sched_epoch;
    oper7_reg  <= {chg6_reg, a1_6_reg[`ALK_SGP_LEN], a1_6_reg[`ALK_SGP_START], a0_6_reg};
  end

  assign walk_write  = v_valid_reg[6];
  assign walk_wdata  = w7_reg;
  assign out_gate    = v_gate_reg[7];
  assign out_emit    = emit7_reg;
  assign out_switch  = switch7_reg;
  assign out_stepped = stepped7_reg;
  assign out_run     = run7_reg;
  assign out_slot    = {epoch7_reg, w7_reg[K_SEQ+:QW], state7_reg, time7_reg};
  assign out_oper    = oper7_reg;

endmodule
