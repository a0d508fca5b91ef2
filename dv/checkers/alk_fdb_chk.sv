`include "alk_defs.vh"

module alk_fdb_chk #(
    parameter NUM_PORTS = 16
) (
    input logic                            clk,
    input logic                            rst,
    input logic                            init_done,
    input logic [           NUM_PORTS-1:0] s_hdr_valid,
    input logic [           NUM_PORTS-1:0] s_hdr_ready,
    input logic [NUM_PORTS*`ALK_HDR_W-1:0] s_hdr_data,
    input logic                            m_res_valid,
    input logic [          `ALK_RES_W-1:0] m_res_data,
    input logic                            s_learn_valid,
    input logic                            s_learn_ready,
    input logic [        `ALK_LEARN_W-1:0] s_learn_data,
    input logic                            lin_valid_reg,
    input logic [                     1:0] learn_push,
    input logic [                     1:0] learn_space,
    input logic                            queue_drop,
    input logic                            evt_learn_drop,
    input logic                            tbl_cmd_valid,
    input logic [       `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input logic                            tbl_done,
    input logic                            age_tick,
    input logic                            visit_start,
    input logic [                     2:0] visits_owed
);

  localparam int DEPTH = 16;

  // headers taken and not yet answered
  logic        [`ALK_PORT_W+95:0] pending     [DEPTH];
  int unsigned                    head_ptr;
  int unsigned                    tail_ptr;
  int unsigned                    outstanding;
  logic        [   NUM_PORTS-1:0] taken;
  logic        [ `ALK_PORT_W-1:0] taken_port;
  logic        [  `ALK_HDR_W-1:0] taken_hdr;
  logic        [`ALK_PORT_W+95:0] front;
  logic                           cmd_open;

  assign taken = s_hdr_valid & s_hdr_ready;
  assign front = pending[head_ptr%DEPTH];

  always_comb begin
    taken_port = '0;
    taken_hdr  = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (taken[p]) begin
        taken_port = p[`ALK_PORT_W-1:0];
        taken_hdr  = s_hdr_data[p*`ALK_HDR_W+:`ALK_HDR_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      head_ptr <= 0;
      tail_ptr <= 0;
      outstanding <= 0;
    end else begin
      if (|taken) begin
        pending[tail_ptr%DEPTH] <= {taken_port, taken_hdr[`ALK_HDR_SA], taken_hdr[`ALK_HDR_DA]};
        tail_ptr <= tail_ptr + 1;
      end
      if (m_res_valid) begin
        head_ptr <= head_ptr + 1;
      end
      outstanding <= outstanding + (|taken) - m_res_valid;
    end
  end

  // one header per cycle, none during reset or init
  a_one_take :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) $onehot0(taken));
  a_no_take_init :
  assert property (@(posedge clk) !init_done || rst |-> taken == '0);
  a_ready_needs_valid :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) (s_hdr_ready & ~s_hdr_valid) == '0);

  // one result per header, in intake order, within the pipeline depth
  a_result_has_header :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_res_valid |-> outstanding != 0);
  a_result_order :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_res_valid |->
      {m_res_data[`ALK_RES_PORT], m_res_data[`ALK_RES_SA], m_res_data[`ALK_RES_DA]} == front);
  a_result_latency :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) outstanding != 0 |-> ##[0:8] m_res_valid);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) outstanding <= 8);

  // result mask
  a_mask_no_source :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_res_valid |->
      ((m_res_data[`ALK_RES_MASK] >> m_res_data[`ALK_RES_PORT]) & 16'd1) == 16'd0);
  a_mask_in_range :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_res_valid |->
      (NUM_PORTS >= 16 || (m_res_data[`ALK_RES_MASK] >> NUM_PORTS) == 0));
  a_drop_empty :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_res_valid |->
      (m_res_data[`ALK_RES_DROP] == (m_res_data[`ALK_RES_MASK] == 0)));

  // learn queue handshake
  a_learn_ready :
  assert property (@(posedge clk) !$isunknown(rst) |-> s_learn_ready == (init_done && !rst));
  a_learn_hold :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) s_learn_valid && !s_learn_ready |=>
      s_learn_valid && $stable(
      s_learn_data
  ));
  a_learn_taken :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) s_learn_valid && s_learn_ready |=> lin_valid_reg);
  a_learn_queued_or_dropped :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) lin_valid_reg |-> $onehot(
      learn_push
  ) && (queue_drop == ((learn_push & learn_space) == 2'd0)));
  a_no_push_idle :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !lin_valid_reg |-> learn_push == 2'd0 && !queue_drop);
  a_queue_drop_counted :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) queue_drop |=> evt_learn_drop);

  // one answer per table command of this unit
  always_ff @(posedge clk) begin
    if (rst) begin
      cmd_open <= 1'b0;
    end else if (tbl_cmd_valid && (tbl_cmd_table == `ALK_TBL_MAC || tbl_cmd_table == `ALK_TBL_VLAN)) begin
      cmd_open <= 1'b1;
    end else if (tbl_done) begin
      cmd_open <= 1'b0;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) tbl_done |-> cmd_open);
  a_no_overlap :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) tbl_cmd_valid && cmd_open |-> 0);

  // owed aging visits, a tick is lost only with seven owed
  a_visit_owed :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) visit_start |-> visits_owed != 3'd0);
  a_tick_kept :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      !(age_tick && !visit_start && visits_owed == 3'd7) |=>
      int'(visits_owed) == int'($past(visits_owed)) + int'($past(age_tick)) - int'($past(visit_start)));

endmodule

module alk_fdb_bank_chk #(
    parameter SET_W = 10
) (
    input logic                             clk,
    input logic                             rst,
    input logic                             init_valid,
    input logic                             lk_en,
    input logic [                SET_W-1:0] lk_set,
    input logic                             ram_en,
    input logic                             ram_we,
    input logic [                SET_W-1:0] ram_addr,
    input logic [4*(`ALK_MACE_VALID+1)-1:0] ram_wdata,
    input logic                             evt_learn_pending,
    input logic                             evt_drop_pending,
    input logic                             d_valid,
    input logic                             d2_valid,
    input logic                             c_valid,
    input logic                             skid_valid
);

  localparam int ENTRY_W = `ALK_MACE_VALID + 1;

  function automatic logic has_duplicate(logic [4*ENTRY_W-1:0] word);
    logic [ENTRY_W-1:0] a;
    logic [ENTRY_W-1:0] b;
    has_duplicate = 1'b0;
    for (int i = 0; i < 4; i++) begin
      for (int j = i + 1; j < 4; j++) begin
        a = word[i*ENTRY_W+:ENTRY_W];
        b = word[j*ENTRY_W+:ENTRY_W];
        if (a[`ALK_MACE_VALID] && b[`ALK_MACE_VALID] && a[`ALK_MACE_MAC] == b[`ALK_MACE_MAC] &&
            a[`ALK_MACE_VID] == b[`ALK_MACE_VID]) begin
          has_duplicate = 1'b1;
        end
      end
    end
  endfunction

  // no set is ever written holding one key twice
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) ram_en && ram_we |-> !has_duplicate(ram_wdata));

  // a lookup always gets the bank
  a_lookup_first :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) lk_en && !init_valid |->
      ram_en && !ram_we && ram_addr == lk_set);

  // read data always finds the skid register empty, at most two reads wait for a place
  a_skid_free :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !(skid_valid && d2_valid));
  a_ops_in_flight :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      int'(d_valid) + int'(d2_valid) + int'(c_valid) + int'(skid_valid) <= 2);

  // a learn is either written or dropped, never both
  a_one_outcome :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) !(evt_learn_pending && evt_drop_pending));

endmodule

module alk_fdb_visit_chk #(
    parameter SET_W = 10
) (
    input logic             clk,
    input logic             rst,
    input logic             pick_any,
    input logic             pick_csr,
    input logic             f_done,
    input logic [SET_W-1:0] f_set,
    input logic [      3:0] removed,
    input logic             hit_a_valid,
    input logic [SET_W-1:0] hit_a_set,
    input logic [      1:0] hit_a_way,
    input logic             hit_b_valid,
    input logic [SET_W-1:0] hit_b_set,
    input logic [      1:0] hit_b_way,
    input logic             csr_valid,
    input logic             learn_push,
    input logic             learn_pop
);

  localparam int SLOTS = 4 << SET_W;

  longint now;
  longint last_hit[SLOTS];
  longint removed_at[SLOTS];
  longint pick_time[8];
  int pick_head;
  int pick_tail;
  longint learn_time[32];
  int learn_head;
  int learn_tail;
  longint command_time;
  logic csr_valid_prev;
  int slot;

  // An aging visit picked at P that removes a way at F must see no hit of that way from P + 1,
  // which its activity read missed, to F + 4, the last hit of a lookup that read the set before F.
  always_ff @(posedge clk) begin
    if (rst) begin
      now <= 64'd1;
      pick_head <= 0;
      pick_tail <= 0;
      learn_head <= 0;
      learn_tail <= 0;
      csr_valid_prev <= 1'b0;
      for (int i = 0; i < SLOTS; i++) begin
        last_hit[i]   <= 64'd0;
        removed_at[i] <= -64'd10;
      end
    end else begin
      now <= now + 64'd1;

      if (f_done) begin
        if (removed != 4'd0) begin
          for (int w = 0; w < 4; w++) begin
            if (removed[w]) begin
              slot = int'(f_set) * 4 + w;
              if (last_hit[slot] > pick_time[pick_head%8] ||
                  (hit_a_valid && hit_a_set == f_set && hit_a_way == w[1:0]) ||
                  (hit_b_valid && hit_b_set == f_set && hit_b_way == w[1:0])) begin
                $error("aging visit removed set %0d way %0d after a lookup hit it", f_set, w);
              end
              removed_at[slot] <= now;
            end
          end
        end
        pick_head <= pick_head + 1;
      end
      if (pick_any) begin
        pick_time[pick_tail%8] <= now;
        pick_tail <= pick_tail + 1;
      end

      if (hit_a_valid) begin
        slot = int'(hit_a_set) * 4 + int'(hit_a_way);
        if (now > removed_at[slot] && now <= removed_at[slot] + 4) begin
          $error("lookup read set %0d before the aging visit removed way %0d", hit_a_set,
                 hit_a_way);
        end
        last_hit[slot] <= now;
      end
      if (hit_b_valid) begin
        slot = int'(hit_b_set) * 4 + int'(hit_b_way);
        if (now > removed_at[slot] && now <= removed_at[slot] + 4) begin
          $error("lookup read set %0d before the aging visit removed way %0d", hit_b_set,
                 hit_b_way);
        end
        last_hit[slot] <= now;
      end

      // a table command goes after every learn that reached the bank before it
      csr_valid_prev <= csr_valid;
      if (csr_valid && !csr_valid_prev) begin
        command_time <= now;
      end
      if (pick_csr && learn_head != learn_tail && learn_time[learn_head%32] <= command_time) begin
        $error("table command picked ahead of a learn queued before it");
      end
      if (learn_push) begin
        learn_time[learn_tail%32] <= now;
        learn_tail <= learn_tail + 1;
      end
      if (learn_pop) begin
        learn_head <= learn_head + 1;
      end
    end
  end

  a_pick_queue :
  assert property (@(posedge clk) disable iff (rst) pick_tail - pick_head <= 8);

endmodule

bind alk_fdb alk_fdb_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_fdb_chk (
    .clk           (clk),
    .rst           (rst_local),
    .init_done     (init_done),
    .s_hdr_valid   (s_hdr_valid),
    .s_hdr_ready   (s_hdr_ready),
    .s_hdr_data    (s_hdr_data),
    .m_res_valid   (m_res_valid),
    .m_res_data    (m_res_data),
    .s_learn_valid (s_learn_valid),
    .s_learn_ready (s_learn_ready),
    .s_learn_data  (s_learn_data),
    .lin_valid_reg (lin_valid_reg),
    .learn_push    (learn_push),
    .learn_space   (learn_space),
    .queue_drop    (queue_drop),
    .evt_learn_drop(evt_learn_drop),
    .tbl_cmd_valid (tbl_cmd_valid),
    .tbl_cmd_table (tbl_cmd_table),
    .tbl_done      (tbl_done),
    .age_tick      (age_tick),
    .visit_start   (visit_start),
    .visits_owed   (visits_owed_reg)
);

bind alk_fdb_bank alk_fdb_bank_chk #(
    .SET_W(SET_W)
) u_alk_fdb_bank_chk (
    .clk              (clk),
    .rst              (rst),
    .init_valid       (init_valid),
    .lk_en            (lk_en),
    .lk_set           (lk_set),
    .ram_en           (ram_en),
    .ram_we           (ram_we),
    .ram_addr         (ram_addr),
    .ram_wdata        (ram_wdata),
    .evt_learn_pending(evt_learn_pending),
    .evt_drop_pending (evt_drop_pending),
    .d_valid          (d_valid_reg),
    .d2_valid         (d2_valid_reg),
    .c_valid          (c_valid_reg),
    .skid_valid       (skid_valid_reg)
);

bind alk_fdb_bank alk_fdb_visit_chk #(
    .SET_W(SET_W)
) u_alk_fdb_visit_chk (
    .clk        (clk),
    .rst        (rst),
    .pick_any   (pick_any),
    .pick_csr   (pick_csr),
    .f_done     (f_done),
    .f_set      (f_set_reg),
    .removed    (f_write ? remove_final : 4'd0),
    .hit_a_valid(hit_a_valid),
    .hit_a_set  (hit_a_set),
    .hit_a_way  (hit_a_way),
    .hit_b_valid(hit_b_valid),
    .hit_b_set  (hit_b_set),
    .hit_b_way  (hit_b_way),
    .csr_valid  (csr_valid),
    .learn_push (learn_valid && learn_ready),
    .learn_pop  (lq_ready)
);
