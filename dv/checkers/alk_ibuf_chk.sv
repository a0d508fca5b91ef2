`include "alk_defs.vh"

module alk_ibuf_chk #(
    parameter int NUM_PORTS = 16
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                                  init_done,
    input logic [               `ALK_SLOT_W-1:0] slot_phase,
    input logic                                  s_beat_valid,
    input logic                                  s_verdict_valid,
    input logic [NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input logic [NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input logic                                  grant_valid,
    input logic [               `ALK_PORT_W-1:0] grant_out,
    input logic [              `ALK_CLASS_W-1:0] grant_class,
    input logic                                  m_cell_valid,
    input logic                                  m_cell_first,
    // free list
    input logic [                          10:0] list_count,
    input logic [                           2:0] spare_count,
    input logic [                          10:0] used_count,
    input logic                                  alloc_take,
    input logic [                           9:0] alloc_cell,
    input logic                                  chain_we,
    input logic [                           9:0] chain_waddr,
    input logic [                           9:0] chain_wdata,
    input logic                                  append,
    input logic [                           9:0] append_first,
    input logic [                           9:0] append_last,
    input logic [                           5:0] append_cells,
    input logic                                  free_valid,
    input logic                                  free_ready,
    // verdicts and descriptors
    input logic                                  ver_wr_ready,
    input logic                                  rec_valid,
    input logic                                  pend_wr_ready,
    input logic [                           1:0] admit_state,
    input logic [            `ALK_MAX_PORTS-1:0] admit_mask,
    input logic [                          11:0] descs_held,
    input logic [                          11:0] pool_ram_count,
    input logic [                           1:0] pool_spare_count,
    input logic                                  pool_read_wait,
    input logic                                  enq_valid,
    input logic                                  enq_ready,
    input logic                                  take_valid,
    // flow control requests
    input logic                                  mac_clk,
    input logic                                  port_rst_mac,
    input logic [          `ALK_NUM_CLASSES-1:0] xoff_mac,
    input logic [          `ALK_NUM_CLASSES-1:0] pause_req
);

  localparam int CELLS = 1024;
  localparam int DESCS = 2048;
  localparam logic [1:0] ST_ENQ = 2'd3;

  // cell conservation
  a_cells_conserved :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      init_done |-> int'(list_count) + int'(spare_count) + int'(used_count) == CELLS);

  // descriptor conservation
  int pending_enq;
  always_comb begin
    pending_enq = 0;
    if (admit_state == ST_ENQ) pending_enq = $countones(admit_mask);
  end

  a_descs_conserved :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      init_done |-> int'(pool_ram_count) + int'(pool_spare_count) + int'(pool_read_wait) + int'(descs_held) -
      pending_enq == DESCS);

  a_enq_has_desc :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) enq_valid && enq_ready |-> take_valid);

  // FIFOs never overflow
  a_verdict_fifo :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) init_done && s_verdict_valid |-> ver_wr_ready);

  a_frame_fifo :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) rec_valid |-> pend_wr_ready);

  a_free_fifo :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) free_valid |-> free_ready);

  // inputs from the neighbours
  a_no_beat_in_init :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) s_beat_valid |-> init_done);

  a_grant_phase :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) grant_valid |-> slot_phase == 3'd7);

  a_grant_eligible :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      grant_valid |-> grant_out < NUM_PORTS && elig[{grant_out, grant_class}]);

  // granted cell leaves exactly eight cycles later, for eight cycles
  a_cell_timing :
  assert property (@(posedge clk) disable iff (rst !== 1'b0)
      grant_valid |-> ##8 (m_cell_valid && m_cell_first) ##1 (m_cell_valid && !m_cell_first) [* 7]);

  a_cell_start :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_cell_first |-> $past(grant_valid, 8));

  a_cell_valid :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) m_cell_valid |-> m_cell_first || $past(
      m_cell_valid
  ));

  // A grant shows in the VOQ's bits two cycles later. The head of the next frame comes from a
  // link read that answers a cycle later, so a grant that ends a frame shows after three.
  property p_grant_continues;
    int v;
    (grant_valid && !head_last[{grant_out, grant_class}],
    v = {grant_out, grant_class}
    ) |-> ##2 elig[v] && !head_first[v];
  endproperty

  property p_grant_ends_frame;
    int v;
    (grant_valid && head_last[{grant_out, grant_class}],
    v = {grant_out, grant_class}
    ) |-> ##3 head_first[v] || (!elig[v] && !head_last[v]);
  endproperty

  a_grant_continues :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) p_grant_continues);

  a_grant_ends_frame :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) p_grant_ends_frame);

  // Every cell is allocated once and freed once. A shadow of the chain links
  // lets a one-step chain free be walked here.
  logic [CELLS-1:0] held;
  int walk_errors = 0;

  // one broken free can repeat every cycle, so the walk gives up early
  function automatic void walk_error(string text);
    $error("%s", text);
    walk_errors++;
    if (walk_errors >= 20) $fatal(1, "cell ownership broken");
  endfunction
  logic [9:0] shadow_link[CELLS];

  always_ff @(posedge clk) begin
    if (rst) begin
      held <= '0;
    end else begin
      automatic logic [CELLS-1:0] next_held = held;
      if (append) begin
        automatic int at = append_first;
        automatic int steps = 0;
        while (1) begin
          if (!next_held[at]) walk_error($sformatf("cell %0d freed but not held", at));
          next_held[at] = 1'b0;
          steps++;
          if (at == append_last || steps > 32) break;
          at = shadow_link[at];
        end
        if (steps != append_cells)
          walk_error($sformatf(
                     "chain %0d..%0d freed as %0d cells, walked %0d",
                     append_first,
                     append_last,
                     append_cells,
                     steps
                     ));
      end
      if (alloc_take) begin
        if (next_held[alloc_cell]) walk_error($sformatf("cell %0d allocated twice", alloc_cell));
        next_held[alloc_cell] = 1'b1;
      end
      held <= next_held;
    end
  end

  always_ff @(posedge clk) begin
    if (chain_we) shadow_link[chain_waddr] <= chain_wdata;
  end

  a_held_matches_used :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) init_done |-> $countones(held) == used_count);

  // the request reads all ones in reset and takes only a value its synchronizers showed twice
  logic [`ALK_NUM_CLASSES-1:0] pause_last;
  logic [`ALK_NUM_CLASSES-1:0] xoff_last;
  logic [`ALK_NUM_CLASSES-1:0] xoff_before;
  logic                        mac_rst_last;

  always_ff @(posedge mac_clk) begin
    pause_last   <= pause_req;
    xoff_last    <= xoff_mac;
    xoff_before  <= xoff_last;
    mac_rst_last <= port_rst_mac;
  end

  a_pause_req_reset :
  assert property (@(posedge mac_clk) port_rst_mac |=> pause_req == '1);

  a_pause_req_settled :
  assert property (@(posedge mac_clk) disable iff (port_rst_mac !== 1'b0)
      !mac_rst_last && (pause_req != pause_last)
      |-> (pause_req == xoff_last) && (pause_req == xoff_before));

endmodule

bind alk_ibuf alk_ibuf_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_alk_ibuf_chk (
    .clk             (clk),
    .rst             (rst_local),
    .init_done       (init_done),
    .slot_phase      (slot_phase),
    .s_beat_valid    (s_beat_valid),
    .s_verdict_valid (s_verdict_valid),
    .elig            (elig),
    .head_first      (head_first),
    .head_last       (head_last),
    .grant_valid     (grant_valid),
    .grant_out       (grant_out),
    .grant_class     (grant_class),
    .m_cell_valid    (m_cell_valid),
    .m_cell_first    (m_cell_first),
    .list_count      (u_free.count_reg),
    .spare_count     (u_free.spare_level),
    .used_count      (u_free.used_reg),
    .alloc_take      (u_free.alloc_take),
    .alloc_cell      (u_free.alloc_cell),
    .chain_we        (u_free.chain_we),
    .chain_waddr     (u_free.chain_waddr),
    .chain_wdata     (u_free.chain_wdata),
    .append          (u_free.append),
    .append_first    (u_free.req_first),
    .append_last     (u_free.req_last),
    .append_cells    (u_free.req_cells),
    .free_valid      (u_free.free_valid),
    .free_ready      (u_free.free_ready),
    .ver_wr_ready    (u_admit.ver_wr_ready),
    .rec_valid       (u_admit.rec_valid),
    .pend_wr_ready   (u_admit.pend_wr_ready),
    .admit_state     (u_admit.state_reg),
    .admit_mask      (u_admit.v_mask_reg),
    .descs_held      (u_admit.total_descs_reg),
    .pool_ram_count  (u_voq.u_pool.ram_count_reg),
    .pool_spare_count(u_voq.u_pool.spare_count_reg),
    .pool_read_wait  (u_voq.u_pool.read_wait_reg),
    .enq_valid       (u_voq.enq_valid),
    .enq_ready       (u_voq.enq_ready),
    .take_valid      (u_voq.take_valid),
    .mac_clk         (mac_clk),
    .port_rst_mac    (port_rst_mac_local),
    .xoff_mac        (xoff_mac),
    .pause_req       (pause_req)
);

module alk_ibuf_voq_chk #(
    parameter int NV     = 128,
    parameter int DESC_W = 11
) (
    input logic              clk,
    input logic              rst,
    input logic [    NV-1:0] valid_reg,
    input logic [    NV-1:0] more_reg,
    input logic [DESC_W-1:0] head_reg [NV],
    input logic [DESC_W-1:0] tail_reg [NV]
);

  // the kept flag says whether a queue holds more than its head descriptor
  logic [NV-1:0] more_wrong;

  always_comb begin
    for (int v = 0; v < NV; v++) begin
      more_wrong[v] = valid_reg[v] && (more_reg[v] != (head_reg[v] != tail_reg[v]));
    end
  end

  a_more_matches :
  assert property (@(posedge clk) disable iff (rst !== 1'b0) more_wrong == '0);

endmodule

bind alk_ibuf_voq alk_ibuf_voq_chk #(
    .NV    (NV),
    .DESC_W(DESC_W)
) u_alk_ibuf_voq_chk (
    .clk      (clk),
    .rst      (rst),
    .valid_reg(valid_reg),
    .more_reg (more_reg),
    .head_reg (head_reg),
    .tail_reg (tail_reg)
);

module alk_ibuf_admit_chk #(
    parameter int CC_W = 11
) (
    input logic            clk,
    input logic            rst,
    input logic [CC_W-1:0] total_cells_reg,
    input logic [CC_W-1:0] uncommitted_reg
);

  // The unit's reset is a registered copy, which is unknown in the first cycle after power-up, so the
  // check waits for the first reset.
  logic reset_seen = 1'b0;

  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // the free count kept for the VOQ limit always complements the held count
  a_uncommitted :
  assert property (@(posedge clk) disable iff (rst !== 1'b0 || !reset_seen)
    int'(total_cells_reg) + int'(uncommitted_reg) == 1024);

endmodule

bind alk_ibuf_admit alk_ibuf_admit_chk #(
    .CC_W(CC_W)
) u_alk_ibuf_admit_chk (
    .clk            (clk),
    .rst            (rst),
    .total_cells_reg(total_cells_reg),
    .uncommitted_reg(uncommitted_reg)
);
