`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_resv_fabric_formal #(
    parameter int NUM_PORTS = 4,
    parameter int WINDOWS   = 2,
    parameter int RECORDS_W = 1
) (
    input logic                                            clk,
    input logic                                            rst,
    input logic                                            tbl_cmd_valid,
    input logic [                       `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input logic [                    `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input logic [                     `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    input logic                                            pending,
    input logic                                            bank_swap,
    input logic [                                    11:0] offer_ahead,
    input logic [                                    11:0] offer_late,
    input logic [                                    11:0] offer_cycle,
    input logic [                          `ALK_LEN_W-1:0] offer_len,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input logic [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input logic [                           NUM_PORTS-1:0] s_cell_valid,
    input logic [                           NUM_PORTS-1:0] s_cell_first,
    input logic [                NUM_PORTS*`ALK_DATA_W-1:0] s_cell_data,
    input logic [                  NUM_PORTS*`ALK_CH_W-1:0] s_cell_hdr
);

  localparam int N = NUM_PORTS;
  localparam int NC = `ALK_NUM_CLASSES;
  localparam int PW = `ALK_PORT_W;
  localparam int CW = `ALK_CLASS_W;
  localparam int DW = `ALK_DATA_W;
  localparam int HW = `ALK_CH_W;
  localparam logic [2:0] SEL_PHASE = 3'((`ALK_L_IBUF + `ALK_CELL_BEATS - 1) % `ALK_CELL_BEATS);

  // table and walker in the environment of the walker proof, which also gives the window in
  // force at the time of each slot's first beat at the crossbar
  logic [`ALK_SLOT_W-1:0] walk_phase;
  logic                   resv_valid;
  logic [         NC-1:0] resv_classes;
  logic [        N*N-1:0] resv_map;
  logic                   exp_valid;
  logic [         NC-1:0] exp_classes;
  logic [        N*N-1:0] exp_map;

  alk_resv_walk_formal #(
      .NUM_PORTS(N),
      .WINDOWS  (WINDOWS),
      .RECORDS_W(RECORDS_W)
  ) u_walk_env (
      .clk          (clk),
      .rst          (rst),
      .tbl_cmd_valid(tbl_cmd_valid),
      .tbl_cmd_op   (tbl_cmd_op),
      .tbl_cmd_index(tbl_cmd_index),
      .tbl_cmd_data (tbl_cmd_data),
      .pending      (pending),
      .bank_swap    (bank_swap),
      .offer_ahead  (offer_ahead),
      .offer_late   (offer_late),
      .offer_cycle  (offer_cycle),
      .offer_len    (offer_len),
      .slot_phase   (walk_phase),
      .resv_valid   (resv_valid),
      .resv_classes (resv_classes),
      .resv_map     (resv_map),
      .exp_valid    (exp_valid),
      .exp_classes  (exp_classes),
      .exp_map      (exp_map)
  );

  // matcher and crossbar
  logic [`ALK_SLOT_W-1:0] slot_phase;
  logic [          N-1:0] grant_valid;
  logic [       N*PW-1:0] grant_out;
  logic [       N*CW-1:0] grant_class;
  logic [          N-1:0] xbar_sel_valid;
  logic [       N*PW-1:0] xbar_sel_in;
  logic [          N-1:0] m_cell_valid;
  logic [          N-1:0] m_cell_first;
  logic [       N*DW-1:0] m_cell_data;
  logic [       N*HW-1:0] m_cell_hdr;

  alk_sched_match #(
      .NUM_PORTS(N)
  ) u_match (
      .clk           (clk),
      .rst           (rst),
      .slot_phase    (slot_phase),
      .elig          (elig),
      .head_last     (head_last),
      .elig_after    (elig_after),
      .head_first    (head_first),
      .resv_valid    (resv_valid),
      .resv_classes  (resv_classes),
      .resv_map      (resv_map),
      .grant_valid   (grant_valid),
      .grant_out     (grant_out),
      .grant_class   (grant_class),
      .xbar_sel_valid(xbar_sel_valid),
      .xbar_sel_in   (xbar_sel_in)
  );

  alk_xbar #(
      .NUM_PORTS(N)
  ) u_xbar (
      .clk         (clk),
      .rst         (rst),
      .s_cell_valid(s_cell_valid),
      .s_cell_first(s_cell_first),
      .s_cell_data (s_cell_data),
      .s_cell_hdr  (s_cell_hdr),
      .sel_valid   (xbar_sel_valid),
      .sel_in      (xbar_sel_in),
      .m_cell_valid(m_cell_valid),
      .m_cell_first(m_cell_first),
      .m_cell_data (m_cell_data),
      .m_cell_hdr  (m_cell_hdr)
  );

  // last grant, as the matcher sees it at the next sample
  logic [   N-1:0] prev_valid;
  logic [N*PW-1:0] prev_out;
  logic [N*CW-1:0] prev_class;

  always @(posedge clk) begin
    if (rst) prev_valid <= '0;
    else prev_valid <= grant_valid;
    prev_out   <= grant_out;
    prev_class <= grant_class;
  end

  // pairs of the window in force that must be connected, with the highest class of the window's
  // set that has a corrected eligible cell
  logic [   N-1:0] want_valid;
  logic [N*PW-1:0] want_in;
  logic [N*CW-1:0] want_class;

  always_comb begin
    want_valid = '0;
    want_in    = '0;
    want_class = '0;
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (exp_map[o*N+i]) begin
          want_in[o*PW+:PW] = PW'(i);
          for (int c = 0; c < NC; c++) begin
            automatic int b = (i * N + o) * NC + c;
            automatic logic was_granted = prev_valid[i] && prev_out[i*PW+:PW] == PW'(o) &&
                prev_class[i*CW+:CW] == CW'(c);
            if (exp_valid && exp_classes[c] && (was_granted ? elig_after[b] : elig[b])) begin
              want_valid[o] = 1'b1;
              want_class[o*CW+:CW] = CW'(c);
            end
          end
        end
      end
    end
  end

  // the pairs follow their slot: sampled at phase 0, granted at phase 7, selected from the
  // following phase 7 for eight cycles and carried one cycle after that
  logic [   N-1:0] sample_valid;
  logic [N*PW-1:0] sample_in;
  logic [N*CW-1:0] sample_class;
  logic [   N-1:0] granted_valid;
  logic [N*PW-1:0] granted_in;
  logic [   N-1:0] select_valid;
  logic [N*PW-1:0] select_in;
  logic [   N-1:0] conn_valid;
  logic [N*PW-1:0] conn_in;
  logic [   N-1:0] carry_valid;
  logic [N*PW-1:0] carry_in;

  always @(posedge clk) begin
    if (rst) begin
      sample_valid  <= '0;
      granted_valid <= '0;
      select_valid  <= '0;
    end else begin
      if (slot_phase == 3'd0) begin
        sample_valid <= want_valid;
        sample_in    <= want_in;
        sample_class <= want_class;
      end
      if (slot_phase == SEL_PHASE) begin
        granted_valid <= sample_valid;
        granted_in    <= sample_in;
        select_valid  <= granted_valid;
        select_in     <= granted_in;
      end
    end
  end

  assign conn_valid = (slot_phase == SEL_PHASE) ? granted_valid : select_valid;
  assign conn_in    = (slot_phase == SEL_PHASE) ? granted_in : select_in;

  always @(posedge clk) begin
    if (rst) carry_valid <= '0;
    else carry_valid <= conn_valid;
    carry_in <= conn_in;
  end

  logic [   N-1:0] prev_cell_valid;
  logic [   N-1:0] prev_cell_first;
  logic [N*DW-1:0] prev_cell_data;
  logic [N*HW-1:0] prev_cell_hdr;

  always @(posedge clk) begin
    prev_cell_valid <= s_cell_valid;
    prev_cell_first <= s_cell_first;
    prev_cell_data  <= s_cell_data;
    prev_cell_hdr   <= s_cell_hdr;
  end

  // summaries
  logic grant_clash;
  logic sel_clash;
  logic resv_miss;
  logic select_miss;
  logic carry_miss;

  always_comb begin
    grant_clash = 1'b0;
    sel_clash   = 1'b0;
    resv_miss   = 1'b0;
    select_miss = 1'b0;
    carry_miss  = 1'b0;
    for (int a = 0; a < N; a++) begin
      for (int b = a + 1; b < N; b++) begin
        if (grant_valid[a] && grant_valid[b] && grant_out[a*PW+:PW] == grant_out[b*PW+:PW])
          grant_clash = 1'b1;
        if (xbar_sel_valid[a] && xbar_sel_valid[b] &&
            xbar_sel_in[a*PW+:PW] == xbar_sel_in[b*PW+:PW])
          sel_clash = 1'b1;
      end
    end
    for (int o = 0; o < N; o++) begin
      for (int i = 0; i < N; i++) begin
        if (sample_valid[o] && sample_in[o*PW+:PW] == PW'(i) &&
            !(grant_valid[i] && grant_out[i*PW+:PW] == PW'(o) &&
              grant_class[i*CW+:CW] == sample_class[o*CW+:CW]))
          resv_miss = 1'b1;
        if (conn_valid[o] && conn_in[o*PW+:PW] == PW'(i) &&
            !(xbar_sel_valid[o] && xbar_sel_in[o*PW+:PW] == PW'(i)))
          select_miss = 1'b1;
        if (carry_valid[o] && carry_in[o*PW+:PW] == PW'(i) &&
            (m_cell_valid[o] != prev_cell_valid[i] ||
             (prev_cell_valid[i] && (m_cell_first[o] != prev_cell_first[i] ||
                                     m_cell_data[o*DW+:DW] != prev_cell_data[i*DW+:DW] ||
                                     m_cell_hdr[o*HW+:HW] != prev_cell_hdr[i*HW+:HW]))))
          carry_miss = 1'b1;
      end
    end
  end

  // invariant 1: one-to-one matchings, and every reserved pair with an eligible cell granted in
  // its slot, selected for the slot's eight beats and carried through the crossbar
  always @(posedge clk) begin
    if (!rst) begin
      a_phase_agree : assert (slot_phase == walk_phase);
      a_grant_one_to_one : assert (!grant_clash);
      a_sel_one_to_one : assert (!sel_clash);
      a_resv_granted : assert (slot_phase != 3'd7 || !resv_miss);
      a_resv_selected : assert (!select_miss);
      a_resv_carried : assert (!carry_miss);
    end
  end

  always @(posedge clk) begin
    if (!rst) begin
      c_resv_carried : cover (carry_valid != '0 && m_cell_valid != '0);
      c_lent :
      cover (slot_phase == 3'd0 && exp_valid && exp_map != '0 && want_valid == '0);
    end
  end

endmodule
