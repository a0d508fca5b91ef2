`include "alk_defs.vh"

module alk_ibuf_admit #(
    parameter NUM_PORTS = 16,
    parameter CELLS     = 1024,
    parameter DESCS     = 2048,
    parameter CELL_W    = 10,
    parameter DESC_W    = 11,
    parameter CNT_W     = 6,
    parameter M1_W      = 5,
    parameter TAG_W     = 5,
    parameter REC_W     = 45
) (
    input  wire                           clk,
    input  wire                           rst,
    input  wire                           enable,
    input  wire                           s_verdict_valid,
    input  wire [         `ALK_VER_W-1:0] s_verdict_data,
    input  wire                           rec_valid,
    input  wire [              REC_W-1:0] rec_data,
    input  wire                           stage_valid,
    input  wire [              TAG_W-1:0] stage_tag,
    output wire                           enq_valid,
    input  wire                           enq_ready,
    output wire [        `ALK_PORT_W-1:0] enq_out,
    output wire [       `ALK_CLASS_W-1:0] enq_class,
    output wire [             CELL_W-1:0] enq_first,
    output wire [             CELL_W-1:0] enq_last,
    output wire [               M1_W-1:0] enq_cells_m1,
    output wire                           enq_single,
    output wire [         `ALK_LEN_W-1:0] enq_len,
    output wire                           enq_de,
    output wire                           enq_ptp,
    output wire                           free_valid,
    input  wire                           free_ready,
    input  wire [                    2:0] free_count,
    output wire [             CELL_W-1:0] free_first,
    output wire [             CELL_W-1:0] free_last,
    output wire [              CNT_W-1:0] free_cells,
    input  wire                           sent_valid,
    input  wire [        `ALK_PORT_W-1:0] sent_out,
    input  wire [       `ALK_CLASS_W-1:0] sent_class,
    input  wire                           desc_release,
    input  wire                           done_valid,
    input  wire [       `ALK_CLASS_W-1:0] done_class,
    input  wire [             CELL_W-1:0] done_first,
    input  wire [             CELL_W-1:0] done_last,
    input  wire [               M1_W-1:0] done_cells_m1,
    input  wire [   `ALK_NUM_CLASSES-1:0] cfg_lossless_mask,
    input  wire                           cfg_pause_mode,
    input  wire [`ALK_NUM_CLASSES*11-1:0] cfg_cell_min,
    input  wire [`ALK_NUM_CLASSES*11-1:0] cfg_cell_max,
    input  wire [`ALK_NUM_CLASSES*11-1:0] cfg_cell_xoff,
    input  wire [`ALK_NUM_CLASSES*11-1:0] cfg_cell_xon,
    input  wire [`ALK_NUM_CLASSES*12-1:0] cfg_desc_min,
    input  wire [`ALK_NUM_CLASSES*12-1:0] cfg_desc_max,
    input  wire [`ALK_NUM_CLASSES*12-1:0] cfg_desc_xoff,
    input  wire [`ALK_NUM_CLASSES*12-1:0] cfg_desc_xon,
    input  wire [                   10:0] cfg_de_limit,
    input  wire [                    3:0] cfg_voq_alpha,
    output wire                           evt_drop,
    output wire [       `ALK_CLASS_W-1:0] evt_drop_class,
    output wire                           evt_pfc,
    output wire                           evt_pause,
    output wire [   `ALK_NUM_CLASSES-1:0] xoff
);

  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;
  localparam LW = `ALK_LEN_W;
  localparam NV = NUM_PORTS * NC;
  localparam K_W = PW + 1;
  localparam CC_W = CELL_W + 1;
  localparam DC_W = DESC_W + 1;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CHECK = 2'd1;
  localparam [1:0] ST_DECIDE = 2'd2;
  localparam [1:0] ST_ENQ = 2'd3;
  localparam [CC_W:0] ALL_CELLS = CELLS;
  localparam [DC_W:0] ALL_DESCS = DESCS;
  localparam [`ALK_MAX_PORTS-1:0] PORT_MASK = (1 << NUM_PORTS) - 1;

  reg  [               1:0] state_reg;
  reg                       v_drop_reg;
  reg  [`ALK_MAX_PORTS-1:0] v_mask_reg;
  reg  [            CW-1:0] v_class_reg;
  reg                       v_de_reg;
  reg                       v_ptp_reg;
  reg  [        CELL_W-1:0] r_first_reg;
  reg  [        CELL_W-1:0] r_last_reg;
  reg  [         CNT_W-1:0] r_cells_reg;
  reg  [          M1_W-1:0] r_cells_m1_reg;
  reg                       r_single_reg;
  reg  [            LW-1:0] r_len_reg;
  reg                       r_error_reg;
  reg                       r_trunc_reg;
  reg                       r_runt_reg;
  reg  [           K_W-1:0] k_reg;
  reg                       fail_cell_reg;
  reg                       fail_desc_reg;
  reg                       no_desc_reg;
  reg                       drop_pulse_reg;
  reg  [            CW-1:0] drop_class_reg;

  // occupancy of accepted frames
  reg  [          CC_W-1:0] class_cells_reg   [0:NC-1];
  reg  [          DC_W-1:0] class_descs_reg   [0:NC-1];
  reg  [          CC_W-1:0] total_cells_reg;
  reg  [          DC_W-1:0] total_descs_reg;
  reg  [          CC_W-1:0] voq_cells_reg     [0:NV-1];

  // reference count decrement
  reg                       rc_wait_reg;
  reg  [            CW-1:0] rc_class_reg;
  reg  [        CELL_W-1:0] rc_first_reg;
  reg  [        CELL_W-1:0] rc_last_reg;
  reg  [          M1_W-1:0] rc_cells_m1_reg;

  reg  [            NC-1:0] xoff_reg;
  reg                       pause_reg;

  wire                      ver_valid;
  // reason and length are not needed, the byte count comes from the beats
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `ALK_VER_W-1:0] ver_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                      pend_valid;
  wire [         REC_W-1:0] pend_data;
  wire                      written;
  wire                      pend_runt;
  wire                      start;
  wire [         CNT_W-1:0] n_cells;
  wire [           K_W-1:0] k_now;
  wire [          CC_W-1:0] cell_count;
  wire [          DC_W-1:0] desc_count;
  wire [            CC_W:0] cell_sum;
  wire [            CC_W:0] de_sum;
  wire [            DC_W:0] desc_sum;
  wire [            DC_W:0] total_desc_sum;
  // Free cells, 1024 - C, kept beside C, and the VOQ limit computed from the count of the
  // next cycle, so the admission check starts from flops.
  reg  [          CC_W-1:0] uncommitted_reg;
  wire [          CC_W-1:0] uncommitted_next;
  reg  [          CC_W-1:0] voq_limit_reg;
  reg  [`ALK_MAX_PORTS-1:0] voq_over;
  wire                      in_cell_min;
  wire                      fail_cell;
  wire                      fail_desc;
  wire                      no_desc;
  wire                      lossy;
  wire                      forward_drop;
  wire                      admission_drop;
  wire                      release_frame;
  wire                      need_free;
  wire                      rc_busy;
  wire [          M1_W-1:0] rc_rdata;
  wire [          M1_W-1:0] rc_left;
  wire                      rc_zero;
  wire                      rc_wen;
  wire [        CELL_W-1:0] rc_waddr;
  wire [          M1_W-1:0] rc_wdata;
  wire                      decide_free;
  wire                      decide_done;
  wire                      accept;
  reg  [            PW-1:0] enq_port;
  wire [`ALK_MAX_PORTS-1:0] enq_bit;
  wire                      enq_step;
  // overflow of either FIFO is an assertion in the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      ver_wr_ready;
  wire                      pend_wr_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [               4:0] unused_ver_count;
  wire [               4:0] unused_pend_count;

  // verdicts and written frames, matched in order
  alk_fifo #(
      .WIDTH (`ALK_VER_W),
      .ADDR_W(4)
  ) u_verdicts (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(s_verdict_valid && enable),
      .wr_ready(ver_wr_ready),
      .wr_data (s_verdict_data),
      .rd_valid(ver_valid),
      .rd_ready(start && !pend_runt),
      .rd_data (ver_data),
      .count   (unused_ver_count)
  );

  alk_fifo #(
      .WIDTH (REC_W),
      .ADDR_W(4)
  ) u_frames (
      .clk     (clk),
      .rst     (rst),
      .wr_valid(rec_valid),
      .wr_ready(pend_wr_ready),
      .wr_data (rec_data),
      .rd_valid(pend_valid),
      .rd_ready(start),
      .rd_data (pend_data),
      .count   (unused_pend_count)
  );

  // A frame is looked at only once its last word has left the staging
  // buffer, so a granted cell never reads a word that is still in flight.
  assign written = !stage_valid || (stage_tag != pend_data[REC_W-1-:TAG_W]);
  assign pend_runt = pend_data[2*CELL_W+CNT_W+LW+2];
  assign start = (state_reg == ST_IDLE) && (ver_valid || pend_runt) && pend_valid && written;

  always @(posedge clk) begin
    if (start) begin
      v_drop_reg  <= ver_data[`ALK_VER_DROP];
      v_mask_reg  <= ver_data[`ALK_VER_MASK] & PORT_MASK;
      v_class_reg <= ver_data[`ALK_VER_CLASS];
      v_de_reg    <= ver_data[`ALK_VER_DE];
      v_ptp_reg   <= ver_data[`ALK_VER_PTP];
      r_first_reg <= pend_data[CELL_W-1:0];
      r_last_reg  <= pend_data[2*CELL_W-1:CELL_W];
      r_cells_reg <= pend_data[2*CELL_W+:CNT_W];
      r_cells_m1_reg <= pend_data[2*CELL_W+:M1_W] - 1'b1;
      r_single_reg <= pend_data[2*CELL_W+:CNT_W] == {{(CNT_W - 1) {1'b0}}, 1'b1};
      r_len_reg   <= pend_data[2*CELL_W+CNT_W+:LW];
      r_error_reg <= pend_data[2*CELL_W+CNT_W+LW];
      r_trunc_reg <= pend_data[2*CELL_W+CNT_W+LW+1];
      r_runt_reg  <= pend_runt;
    end else if (enq_step) begin
      v_mask_reg <= v_mask_reg & ~enq_bit;
    end
  end

  // admission check
  assign n_cells = r_cells_reg;
  reg [K_W-1:0] k_sum;
  integer m;
  always @(*) begin
    k_sum = {K_W{1'b0}};
    for (m = 0; m < `ALK_MAX_PORTS; m = m + 1) begin
      k_sum = k_sum + {{(K_W - 1) {1'b0}}, v_mask_reg[m]};
    end
  end

  assign k_now = k_sum;

  assign cell_count = class_cells_reg[v_class_reg];
  assign desc_count = class_descs_reg[v_class_reg];
  assign cell_sum = {1'b0, cell_count} + {{(CC_W + 1 - CNT_W) {1'b0}}, n_cells};
  assign de_sum = {1'b0, total_cells_reg} + {{(CC_W + 1 - CNT_W) {1'b0}}, n_cells};
  assign desc_sum = {1'b0, desc_count} + {{(DC_W + 1 - K_W) {1'b0}}, k_now};
  assign total_desc_sum = {1'b0, total_descs_reg} + {{(DC_W + 1 - K_W) {1'b0}}, k_now};

  integer o;
  always @(*) begin
    voq_over = {`ALK_MAX_PORTS{1'b0}};
    for (o = 0; o < NUM_PORTS; o = o + 1) begin
      voq_over[o] = v_mask_reg[o] &&
          (({1'b0, voq_cells_reg[o*NC+{29'd0, v_class_reg}]} + {{(CC_W + 1 - CNT_W) {1'b0}}, n_cells}) >
           {1'b0, voq_limit_reg});
    end
  end

  assign in_cell_min = cell_sum <= {1'b0, cfg_cell_min[v_class_reg*11+:11]};
  assign fail_cell = !in_cell_min && ((cell_sum > {1'b0, cfg_cell_max[v_class_reg*11+:11]}) ||
      (v_de_reg && (de_sum > {1'b0, cfg_de_limit})) || (|voq_over));
  assign fail_desc = (desc_sum > {1'b0, cfg_desc_min[v_class_reg*12+:12]}) &&
      (desc_sum > {1'b0, cfg_desc_max[v_class_reg*12+:12]});
  assign no_desc = total_desc_sum > ALL_DESCS;

  always @(posedge clk) begin
    if (state_reg == ST_CHECK) begin
      k_reg         <= k_now;
      fail_cell_reg <= fail_cell;
      fail_desc_reg <= fail_desc;
      no_desc_reg   <= no_desc;
    end
  end

  // verdict
  assign lossy = !cfg_lossless_mask[v_class_reg];
  assign forward_drop = r_runt_reg || v_drop_reg || r_error_reg || (k_reg == {K_W{1'b0}});
  assign admission_drop = !forward_drop &&
      (r_trunc_reg || no_desc_reg || (lossy && (fail_cell_reg || fail_desc_reg)));
  assign release_frame = forward_drop || admission_drop;
  assign need_free = (r_cells_reg != {CNT_W{1'b0}});

  // One free request slot is kept for the reference count path, which
  // cannot wait.
  assign decide_free = (state_reg == ST_DECIDE) && release_frame && need_free && !rc_zero &&
      free_ready && (free_count < 3'd3);
  assign decide_done = (state_reg == ST_DECIDE) && release_frame && (!need_free || decide_free);
  assign accept = (state_reg == ST_DECIDE) && !release_frame && !rc_busy;

  // descriptors, one destination per cycle from the lowest port up
  integer b;
  always @(*) begin
    enq_port = {PW{1'b0}};
    for (b = `ALK_MAX_PORTS - 1; b >= 0; b = b - 1) begin
      if (v_mask_reg[b]) begin
        enq_port = b[PW-1:0];
      end
    end
  end

  assign enq_bit      = {{(`ALK_MAX_PORTS - 1) {1'b0}}, 1'b1} << enq_port;
  assign enq_valid    = (state_reg == ST_ENQ);
  assign enq_step     = enq_valid && enq_ready;
  assign enq_out      = enq_port;
  assign enq_class    = v_class_reg;
  assign enq_first    = r_first_reg;
  assign enq_last     = r_last_reg;
  assign enq_cells_m1 = r_cells_m1_reg;
  assign enq_single   = r_single_reg;
  assign enq_len      = r_len_reg;
  assign enq_de       = v_de_reg;
  assign enq_ptp      = v_ptp_reg;

  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (start) begin
            state_reg <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          state_reg <= ST_DECIDE;
        end
        ST_DECIDE: begin
          if (decide_done) begin
            state_reg <= ST_IDLE;
          end else if (accept) begin
            state_reg <= ST_ENQ;
          end
        end
        default: begin
          if (enq_step && (v_mask_reg == enq_bit)) begin
            state_reg <= ST_IDLE;
          end
        end
      endcase
    end
  end


  always @(posedge clk) begin
    if (rst) begin
      drop_pulse_reg <= 1'b0;
    end else begin
      drop_pulse_reg <= decide_done && admission_drop;
    end
  end

  always @(posedge clk) begin
    if (decide_done) begin
      drop_class_reg <= v_class_reg;
    end
  end

  assign evt_drop = drop_pulse_reg;
  assign evt_drop_class = drop_class_reg;

  // reference counts, read at the end of a copy and written back a cycle later
  assign rc_left = rc_rdata - 1'b1;
  assign rc_zero = rc_wait_reg && (rc_left == {M1_W{1'b0}});
  assign rc_busy = rc_wait_reg;
  assign rc_wen = (rc_wait_reg && !rc_zero) || accept;
  assign rc_waddr = rc_wait_reg ? rc_first_reg : r_first_reg;
  assign rc_wdata = rc_wait_reg ? rc_left : k_reg[M1_W-1:0];

  alk_ram_1r1w #(
      .DEPTH (CELLS),
      .WIDTH (M1_W),
      .ADDR_W(CELL_W)
  ) u_refs (
      .clk  (clk),
      .ren  (done_valid),
      .raddr(done_first),
      .rdata(rc_rdata),
      .wen  (rc_wen),
      .waddr(rc_waddr),
      .wdata(rc_wdata)
  );

  always @(posedge clk) begin
    if (rst) begin
      rc_wait_reg <= 1'b0;
    end else begin
      rc_wait_reg <= done_valid;
    end
  end

  always @(posedge clk) begin
    if (done_valid) begin
      rc_class_reg    <= done_class;
      rc_first_reg    <= done_first;
      rc_last_reg     <= done_last;
      rc_cells_m1_reg <= done_cells_m1;
    end
  end

  // chains to the free list
  assign free_valid = rc_zero || decide_free;
  assign free_first = rc_zero ? rc_first_reg : r_first_reg;
  assign free_last  = rc_zero ? rc_last_reg : r_last_reg;
  assign free_cells = rc_zero ? ({1'b0, rc_cells_m1_reg} + 1'b1) : r_cells_reg;

  // The counters give back a freed chain a cycle after the reference count reaches zero, so
  // the reference count RAM's read data does not reach their adders.
  reg             free_taken_reg;
  reg [   CW-1:0] free_class_reg;
  reg [CNT_W-1:0] free_count_reg;

  always @(posedge clk) begin
    if (rst) begin
      free_taken_reg <= 1'b0;
    end else begin
      free_taken_reg <= rc_zero;
    end
  end

  always @(posedge clk) begin
    free_class_reg <= rc_class_reg;
    free_count_reg <= {1'b0, rc_cells_m1_reg} + 1'b1;
  end

  // occupancy counters
  wire [CC_W-1:0] add_cells = accept ? {{(CC_W - CNT_W) {1'b0}}, n_cells} : {CC_W{1'b0}};
  wire [CC_W-1:0] sub_cells = free_taken_reg ? {{(CC_W - CNT_W) {1'b0}}, free_count_reg} :
      {CC_W{1'b0}};
  wire [DC_W-1:0] add_descs = accept ? {{(DC_W - K_W) {1'b0}}, k_reg} : {DC_W{1'b0}};
  wire [DC_W-1:0] sub_descs = {{(DC_W - 1) {1'b0}}, desc_release};

  assign uncommitted_next = uncommitted_reg - add_cells + sub_cells;

  reg [NC-1:0] add_class;
  reg [NC-1:0] free_class;
  reg [NC-1:0] release_class;
  reg [NV-1:0] add_voq;
  reg [NV-1:0] sent_voq;

  // The 128 queue counters take an accepted frame a cycle late, from registers, which the
  // next admission check, three cycles after the accept at the earliest, never sees. Every
  // output has its own copy of the cell count, so no register feeds more than eight counters,
  // and the keep attribute stops synthesis from joining the copies.
  reg [`ALK_MAX_PORTS-1:0] voq_add_mask_reg;
  reg [NC-1:0] voq_add_class_reg;
  wire [NUM_PORTS*CNT_W-1:0] voq_add_cells;

  always @(posedge clk) begin
    if (rst) begin
      voq_add_mask_reg <= {`ALK_MAX_PORTS{1'b0}};
    end else begin
      voq_add_mask_reg <= accept ? v_mask_reg : {`ALK_MAX_PORTS{1'b0}};
    end
  end

  always @(posedge clk) begin
    voq_add_class_reg <= add_class;
  end

  genvar g;
  generate
    for (g = 0; g < NUM_PORTS; g = g + 1) begin : g_voq_add
      (* keep *) reg [CNT_W-1:0] cells_copy_reg;

      always @(posedge clk) begin
        cells_copy_reg <= n_cells;
      end

      assign voq_add_cells[g*CNT_W+:CNT_W] = cells_copy_reg;
    end
  endgenerate

  integer c;
  integer q;

  always @(*) begin
    for (c = 0; c < NC; c = c + 1) begin
      add_class[c]     = (v_class_reg == c[CW-1:0]);
      free_class[c]    = (free_class_reg == c[CW-1:0]);
      release_class[c] = (sent_class == c[CW-1:0]);
    end
    for (q = 0; q < NV; q = q + 1) begin
      add_voq[q]  = voq_add_mask_reg[q/NC] && voq_add_class_reg[q%NC];
      sent_voq[q] = sent_valid && ({sent_out, sent_class} == q[PW+CW-1:0]);
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      total_cells_reg <= {CC_W{1'b0}};
      uncommitted_reg <= ALL_CELLS[CC_W-1:0];
      voq_limit_reg   <= ALL_CELLS[CC_W-1:0];
      total_descs_reg <= {DC_W{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        class_cells_reg[c] <= {CC_W{1'b0}};
        class_descs_reg[c] <= {DC_W{1'b0}};
      end
      for (q = 0; q < NV; q = q + 1) begin
        voq_cells_reg[q] <= {CC_W{1'b0}};
      end
    end else begin
      total_cells_reg <= total_cells_reg + add_cells - sub_cells;
      uncommitted_reg <= uncommitted_next;
      voq_limit_reg   <= uncommitted_next >> cfg_voq_alpha;
      total_descs_reg <= total_descs_reg + add_descs - sub_descs;
      for (c = 0; c < NC; c = c + 1) begin
        class_cells_reg[c] <= class_cells_reg[c] + (add_class[c] ? add_cells : {CC_W{1'b0}}) -
            (free_class[c] ? sub_cells : {CC_W{1'b0}});
        class_descs_reg[c] <= class_descs_reg[c] + (add_class[c] ? add_descs : {DC_W{1'b0}}) -
            (release_class[c] ? sub_descs : {DC_W{1'b0}});
      end
      for (q = 0; q < NV; q = q + 1) begin
        voq_cells_reg[q] <= voq_cells_reg[q] +
            (add_voq[q] ? {{(CC_W - CNT_W) {1'b0}}, voq_add_cells[(q/NC)*CNT_W+:CNT_W]} :
            {CC_W{1'b0}}) -
            {{(CC_W - 1) {1'b0}}, sent_voq[q]};
      end
    end
  end

  // pause and priority flow control
  integer x;
  always @(posedge clk) begin
    if (rst) begin
      xoff_reg  <= {NC{1'b0}};
      pause_reg <= 1'b0;
    end else begin
      for (x = 0; x < NC; x = x + 1) begin
        if (!cfg_lossless_mask[x]) begin
          xoff_reg[x] <= 1'b0;
        end else if ((class_cells_reg[x] >= cfg_cell_xoff[x*11+:11]) ||
                     (class_descs_reg[x] >= cfg_desc_xoff[x*12+:12])) begin
          xoff_reg[x] <= 1'b1;
        end else if ((class_cells_reg[x] <= cfg_cell_xon[x*11+:11]) &&
                     (class_descs_reg[x] <= cfg_desc_xon[x*12+:12])) begin
          xoff_reg[x] <= 1'b0;
        end
      end
      if ((total_cells_reg >= cfg_cell_xoff[10:0]) || (total_descs_reg >= cfg_desc_xoff[11:0])) begin
        pause_reg <= 1'b1;
      end else if ((total_cells_reg <= cfg_cell_xon[10:0]) &&
                   (total_descs_reg <= cfg_desc_xon[11:0])) begin
        pause_reg <= 1'b0;
      end
    end
  end

  assign xoff = cfg_pause_mode ? {NC{pause_reg}} : xoff_reg;

  // raised requests, for the counters
  reg [NC-1:0] xoff_prev_reg;
  reg          pfc_pulse_reg;
  reg          pause_pulse_reg;

  always @(posedge clk) begin
    if (rst) begin
      xoff_prev_reg   <= {NC{1'b0}};
      pfc_pulse_reg   <= 1'b0;
      pause_pulse_reg <= 1'b0;
    end else begin
      xoff_prev_reg   <= xoff;
      pfc_pulse_reg   <= !cfg_pause_mode && |(xoff & ~xoff_prev_reg);
      pause_pulse_reg <= cfg_pause_mode && |(xoff & ~xoff_prev_reg);
    end
  end

  assign evt_pfc   = pfc_pulse_reg;
  assign evt_pause = pause_pulse_reg;

endmodule
