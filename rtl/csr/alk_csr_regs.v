`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_regs #(
    parameter NUM_PORTS = 16
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        wr_en,
    input  wire [                15:0] wr_addr,
    input  wire                        wr_low_byte,
    /* verilator lint_off UNUSEDSIGNAL */
    // words as the write leaves them, read at the register fields only
    input  wire [           32*32-1:0] wr_image,
    input  wire [            8*32-1:0] wr_tbl_image,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                31:0] wr_set,
    output wire                        tbl_start,
    output reg  [`ALK_TBL_INDEX_W-1:0] tbl_index,
    output reg  [ `ALK_TBL_DATA_W-1:0] tbl_data,
    input  wire                        tbl_busy,
    input  wire                        tbl_finish,
    input  wire [   `ALK_TBL_ST_W-1:0] tbl_finish_status,
    input  wire [`ALK_TBL_INDEX_W-1:0] tbl_finish_index,
    input  wire [ `ALK_TBL_DATA_W-1:0] tbl_finish_rdata,
    input  wire                        tbl_finish_load,
    input  wire                        tbl_finish_timeout,
    input  wire                        irq_ts_pending,
    input  wire                        irq_ts_overflow,
    input  wire                        evt_commit_done,
    input  wire                        evt_commit_refused,
    input  wire [       NUM_PORTS+1:0] evt_change_error,
    input  wire                        evt_step_applied,
    input  wire                        evt_step_refused,
    input  wire                        replica_irq,
    input  wire                        psfp_evt_blocked,
    input  wire                        fdb_evt_learn_drop,
    input  wire                        pps,
    input  wire                        tsel_evt_forced,
    output wire                        change_error_flag,
    output wire                        irq,
    output reg                         counter_clear,
    output reg  [           32*32-1:0] image,
    output wire [            8*32-1:0] tbl_image,
    output wire                        cfg_age_enable,
    output wire [                31:0] cfg_age_period,
    output wire [  `ALK_MAX_PORTS-1:0] cfg_mgmt_mask,
    output wire [`ALK_NUM_CLASSES-1:0] cfg_lossless_mask,
    output wire                        cfg_pause_mode,
    output wire [                10:0] cfg_de_limit,
    output wire [                 3:0] cfg_voq_alpha
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam [7:0] NC_BYTE = NC;
  localparam [7:0] N_BYTE = N[7:0];
  localparam IRQ_W = `ALK_CSR_IRQ_W;

  // reset values of the ibuf limits
  localparam [10:0] RST_DE_LIMIT = 11'd768;
  localparam [3:0] RST_VOQ_ALPHA = 4'd1;

  reg                         age_enable_reg;
  reg                         pause_mode_reg;
  reg  [                31:0] scratch_reg;
  reg  [                31:0] age_period_reg;
  reg  [  `ALK_MAX_PORTS-1:0] mgmt_mask_reg;
  reg  [              NC-1:0] lossless_mask_reg;
  reg  [                10:0] de_limit_reg;
  reg  [                 3:0] voq_alpha_reg;
  reg  [           IRQ_W-1:0] irq_enable_reg;
  reg  [   `ALK_TBL_ID_W-1:0] tbl_table_reg;
  reg  [   `ALK_TBL_OP_W-1:0] tbl_op_reg;
  reg                         tbl_done_reg;
  reg  [   `ALK_TBL_ST_W-1:0] tbl_status_reg;
  reg                         tbl_timeout_reg;
  reg  [`ALK_TBL_INDEX_W-1:0] tbl_result_reg;
  reg                         shadow_refused_reg;
  wire                        shadow_write;

  // interrupt flags
  reg                         irq_tbl_done_reg;
  reg                         irq_tbl_refused_reg;
  reg                         irq_commit_done_reg;
  reg                         irq_commit_refused_reg;
  reg                         irq_change_error_reg;
  reg                         irq_step_applied_reg;
  reg                         irq_step_refused_reg;
  reg                         irq_blocked_reg;
  reg                         irq_learn_drop_reg;
  reg                         irq_pps_reg;
  reg                         irq_forced_reg;
  reg                         pps_prev_reg;
  reg                         irq_reg;
  wire [           IRQ_W-1:0] irq_status;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the bits of the write-one-to-clear flags kept here
  wire [                31:0] irq_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tbl_start = wr_en && (wr_addr == `ALK_CSR_TBL_CMD) && wr_low_byte && !tbl_busy;
  assign shadow_write = wr_en && ((wr_addr == `ALK_CSR_TBL_DATA0) || (wr_addr == `ALK_CSR_TBL_DATA1) ||
      (wr_addr == `ALK_CSR_TBL_DATA2) || (wr_addr == `ALK_CSR_TBL_DATA3) ||
      (wr_addr == `ALK_CSR_TBL_INDEX));

  // global and table registers
  always @(posedge clk) begin
    if (rst) begin
      age_enable_reg      <= 1'b1;
      pause_mode_reg      <= 1'b0;
      scratch_reg         <= 32'd0;
      age_period_reg      <= `ALK_CSR_RST_AGE_PERIOD;
      mgmt_mask_reg       <= {`ALK_MAX_PORTS{1'b0}};
      lossless_mask_reg   <= {NC{1'b0}};
      de_limit_reg        <= RST_DE_LIMIT;
      voq_alpha_reg       <= RST_VOQ_ALPHA;
      irq_enable_reg      <= {IRQ_W{1'b0}};
      irq_tbl_done_reg    <= 1'b0;
      irq_tbl_refused_reg <= 1'b0;
      counter_clear       <= 1'b0;
      tbl_data            <= {`ALK_TBL_DATA_W{1'b0}};
      tbl_index           <= {`ALK_TBL_INDEX_W{1'b0}};
      tbl_table_reg       <= {`ALK_TBL_ID_W{1'b0}};
      tbl_op_reg          <= {`ALK_TBL_OP_W{1'b0}};
      tbl_done_reg        <= 1'b0;
      tbl_status_reg      <= `ALK_TBL_ST_OK;
      tbl_timeout_reg     <= 1'b0;
      tbl_result_reg      <= {`ALK_TBL_INDEX_W{1'b0}};
      shadow_refused_reg  <= 1'b0;
    end else begin
      counter_clear <= 1'b0;

      if (wr_en && wr_addr == `ALK_CSR_IRQ_STATUS && wr_set[`ALK_CSR_IRQ_TBL_DONE]) begin
        irq_tbl_done_reg <= 1'b0;
      end
      if (wr_en && wr_addr == `ALK_CSR_IRQ_STATUS && wr_set[`ALK_CSR_IRQ_TBL_REFUSED]) begin
        irq_tbl_refused_reg <= 1'b0;
      end
      if (tbl_finish) begin
        irq_tbl_done_reg <= 1'b1;
      end
      if (wr_en && wr_addr == `ALK_CSR_TBL_CMD && wr_low_byte && tbl_busy) begin
        irq_tbl_refused_reg <= 1'b1;
      end

      // the running command owns the shadow registers until its finish cycle
      if (shadow_write && tbl_busy) begin
        irq_tbl_refused_reg <= 1'b1;
        shadow_refused_reg  <= 1'b1;
      end else if (shadow_write) begin
        case (wr_addr)
          `ALK_CSR_TBL_DATA0: tbl_data[31:0] <= wr_tbl_image[0*32+:32];
          `ALK_CSR_TBL_DATA1: tbl_data[63:32] <= wr_tbl_image[1*32+:32];
          `ALK_CSR_TBL_DATA2: tbl_data[95:64] <= wr_tbl_image[2*32+:32];
          `ALK_CSR_TBL_DATA3: tbl_data[127:96] <= wr_tbl_image[3*32+:32];
          default: tbl_index <= wr_tbl_image[4*32+:`ALK_TBL_INDEX_W];
        endcase
      end

      if (wr_en) begin
        case (wr_addr)
          `ALK_CSR_CTRL: begin
            age_enable_reg <= wr_image[(`ALK_CSR_CTRL>>2)*32];
            pause_mode_reg <= wr_image[(`ALK_CSR_CTRL>>2)*32+1];
          end
          `ALK_CSR_SCRATCH: scratch_reg <= wr_image[(`ALK_CSR_SCRATCH>>2)*32+:32];
          `ALK_CSR_AGE_PERIOD: age_period_reg <= wr_image[(`ALK_CSR_AGE_PERIOD>>2)*32+:32];
          `ALK_CSR_MGMT_MASK: begin
            mgmt_mask_reg <= wr_image[(`ALK_CSR_MGMT_MASK>>2)*32+:`ALK_MAX_PORTS];
          end
          `ALK_CSR_LOSSLESS_MASK: begin
            lossless_mask_reg <= wr_image[(`ALK_CSR_LOSSLESS_MASK>>2)*32+:NC];
          end
          `ALK_CSR_IBUF_SHARED: begin
            de_limit_reg  <= wr_image[(`ALK_CSR_IBUF_SHARED>>2)*32+:11];
            voq_alpha_reg <= wr_image[(`ALK_CSR_IBUF_SHARED>>2)*32+16+:4];
          end
          `ALK_CSR_IRQ_ENABLE: irq_enable_reg <= wr_image[(`ALK_CSR_IRQ_ENABLE>>2)*32+:IRQ_W];
          `ALK_CSR_COUNTER_CTRL: counter_clear <= wr_set[0];
          default: begin
          end
        endcase
      end

      // table command and its completion, whose low byte is always strobed
      if (tbl_start) begin
        tbl_table_reg      <= wr_set[`ALK_TBL_ID_W-1:0];
        tbl_op_reg         <= wr_set[`ALK_TBL_ID_W+:`ALK_TBL_OP_W];
        tbl_done_reg       <= 1'b0;
        tbl_timeout_reg    <= 1'b0;
        shadow_refused_reg <= 1'b0;
      end
      if (tbl_finish) begin
        tbl_done_reg    <= 1'b1;
        tbl_status_reg  <= tbl_finish_status;
        tbl_timeout_reg <= tbl_finish_timeout;
        tbl_result_reg  <= tbl_finish_index;
        if (tbl_finish_load && tbl_finish_status == `ALK_TBL_ST_OK) begin
          tbl_data <= tbl_finish_rdata;
        end
      end
    end
  end

  // interrupts: an event in the same cycle as its write of one to clear leaves the bit set
  assign irq_clear = (wr_en && wr_addr == `ALK_CSR_IRQ_STATUS) ? wr_set : 32'd0;

  always @(posedge clk) begin
    if (rst) begin
      irq_commit_done_reg    <= 1'b0;
      irq_commit_refused_reg <= 1'b0;
      irq_change_error_reg   <= 1'b0;
      irq_step_applied_reg   <= 1'b0;
      irq_step_refused_reg   <= 1'b0;
      irq_blocked_reg        <= 1'b0;
      irq_learn_drop_reg     <= 1'b0;
      irq_pps_reg            <= 1'b0;
      irq_forced_reg         <= 1'b0;
      pps_prev_reg           <= 1'b0;
    end else begin
      pps_prev_reg <= pps;
      irq_commit_done_reg <= (irq_commit_done_reg && !irq_clear[`ALK_CSR_IRQ_COMMIT_DONE]) ||
          evt_commit_done;
      irq_commit_refused_reg <= (irq_commit_refused_reg &&
          !irq_clear[`ALK_CSR_IRQ_COMMIT_REFUSED]) || evt_commit_refused;
      irq_change_error_reg <= (irq_change_error_reg && !irq_clear[`ALK_CSR_IRQ_CHANGE_ERROR] &&
          !(wr_en && wr_addr == `ALK_CSR_COMMIT_STATUS && wr_set[2])) ||
          (|evt_change_error);
      irq_step_applied_reg <= (irq_step_applied_reg && !irq_clear[`ALK_CSR_IRQ_STEP_APPLIED]) ||
          evt_step_applied;
      irq_step_refused_reg <= (irq_step_refused_reg && !irq_clear[`ALK_CSR_IRQ_STEP_REFUSED]) ||
          evt_step_refused;
      irq_blocked_reg <= (irq_blocked_reg && !irq_clear[`ALK_CSR_IRQ_BLOCKED]) || psfp_evt_blocked;
      irq_learn_drop_reg <= (irq_learn_drop_reg && !irq_clear[`ALK_CSR_IRQ_LEARN_DROP]) ||
          fdb_evt_learn_drop;
      irq_pps_reg <= (irq_pps_reg && !irq_clear[`ALK_CSR_IRQ_PPS]) || (pps && !pps_prev_reg);
      irq_forced_reg <= (irq_forced_reg && !irq_clear[`ALK_CSR_IRQ_PFC_FORCED]) || tsel_evt_forced;
    end
  end

  assign irq_status = {
    irq_forced_reg,
    irq_pps_reg,
    irq_learn_drop_reg,
    irq_blocked_reg,
    replica_irq,
    irq_step_refused_reg,
    irq_step_applied_reg,
    irq_change_error_reg,
    irq_commit_refused_reg,
    irq_commit_done_reg,
    irq_tbl_refused_reg,
    irq_tbl_done_reg,
    irq_ts_overflow,
    irq_ts_pending
  };

  always @(posedge clk) begin
    if (rst) begin
      irq_reg <= 1'b0;
    end else begin
      irq_reg <= |(irq_status & irq_enable_reg);
    end
  end

  assign irq = irq_reg;
  assign change_error_flag = irq_change_error_reg;

  // words of the global page, zero where another block owns the word
  always @(*) begin
    image = {(32 * 32) {1'b0}};
    image[(`ALK_CSR_ID>>2)*32+:32] = `ALK_CSR_ID_VALUE;
    image[(`ALK_CSR_VERSION>>2)*32+:32] = {16'h0001, NC_BYTE, N_BYTE};
    image[(`ALK_CSR_CTRL>>2)*32+:32] = {30'd0, pause_mode_reg, age_enable_reg};
    image[(`ALK_CSR_SCRATCH>>2)*32+:32] = scratch_reg;
    image[(`ALK_CSR_AGE_PERIOD>>2)*32+:32] = age_period_reg;
    image[(`ALK_CSR_MGMT_MASK>>2)*32+:32] = {16'd0, mgmt_mask_reg};
    image[(`ALK_CSR_LOSSLESS_MASK>>2)*32+:32] = {24'd0, lossless_mask_reg};
    image[(`ALK_CSR_IBUF_SHARED>>2)*32+:32] = {12'd0, voq_alpha_reg, 5'd0, de_limit_reg};
    image[(`ALK_CSR_IRQ_STATUS>>2)*32+:32] = {{(32 - IRQ_W) {1'b0}}, irq_status};
    image[(`ALK_CSR_IRQ_ENABLE>>2)*32+:32] = {{(32 - IRQ_W) {1'b0}}, irq_enable_reg};
  end

  assign tbl_image[0*32+:32] = tbl_data[31:0];
  assign tbl_image[1*32+:32] = tbl_data[63:32];
  assign tbl_image[2*32+:32] = tbl_data[95:64];
  assign tbl_image[3*32+:32] = tbl_data[127:96];
  assign tbl_image[4*32+:32] = {16'd0, tbl_index};
  assign tbl_image[5*32+:32] = {25'd0, tbl_op_reg, tbl_table_reg};
  assign tbl_image[6*32+:32] = {
    tbl_result_reg,
    9'd0,
    shadow_refused_reg,
    tbl_timeout_reg,
    irq_tbl_refused_reg,
    tbl_status_reg,
    tbl_done_reg,
    tbl_busy
  };
  assign tbl_image[7*32+:32] = 32'd0;

  assign cfg_age_enable = age_enable_reg;
  assign cfg_age_period = age_period_reg;
  assign cfg_mgmt_mask = mgmt_mask_reg;
  assign cfg_lossless_mask = lossless_mask_reg;
  assign cfg_pause_mode = pause_mode_reg;
  assign cfg_de_limit = de_limit_reg;
  assign cfg_voq_alpha = voq_alpha_reg;

endmodule
