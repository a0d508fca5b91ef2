`include "alk_defs.vh"
`include "alk_csr_map.vh"

module alk_csr_time #(
    parameter NUM_PORTS = 16
) (
    input  wire                        clk,
    input  wire                        rst,
    input  wire                        wr_en,
    input  wire [                15:0] wr_addr,
    /* verilator lint_off UNUSEDSIGNAL */
    // the overflow bits and bit 0 of the set pulse only
    input  wire [                31:0] wr_set,
    // words as the write leaves them, read at the register fields only
    input  wire [           32*32-1:0] wr_image,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        set_refuse,
    input  wire [                15:0] rd_addr,
    input  wire                        rd_sample,
    input  wire [`ALK_TIME_FULL_W-1:0] time_now,
    input  wire                        ts_rd_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the found flag and the time stamp only
    input  wire [ `ALK_TBL_DATA_W-1:0] ts_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     2*NUM_PORTS-1:0] ts_pending,
    input  wire [     2*NUM_PORTS-1:0] ts_overflow,
    output wire [     `ALK_INCR_W-1:0] cfg_time_incr,
    output reg                         time_set_valid,
    output wire [`ALK_TIME_FULL_W-1:0] time_set_value,
    output reg  [           32*32-1:0] image,
    output wire                        irq_ts_pending,
    output wire                        irq_ts_overflow
);

  localparam N = NUM_PORTS;

  reg [2*N-1:0] ts_pending_en_reg;
  reg [2*N-1:0] ts_overflow_reg;
  reg [2*N-1:0] ts_overflow_en_reg;
  reg [`ALK_INCR_W-1:0] incr_reg;
  reg [31:0] set_frac_reg;
  reg [31:0] set_ns_reg;
  reg [`ALK_SEC_W-1:0] set_sec_reg;
  reg [`ALK_SEC_W-1:0] now_sec_reg;
  reg [31:0] now_frac_reg;
  reg [31:0] ts_ns_reg;
  reg [`ALK_SEC_W-1:0] ts_sec_reg;

  // written registers
  always @(posedge clk) begin
    if (rst) begin
      ts_pending_en_reg  <= {(2 * N) {1'b0}};
      ts_overflow_reg    <= {(2 * N) {1'b0}};
      ts_overflow_en_reg <= {(2 * N) {1'b0}};
      incr_reg           <= `ALK_CSR_RST_INCR;
      set_frac_reg       <= 32'd0;
      set_ns_reg         <= 32'd0;
      set_sec_reg        <= {`ALK_SEC_W{1'b0}};
      time_set_valid     <= 1'b0;
    end else begin
      time_set_valid <= 1'b0;

      // an event in the same cycle as a write of one to clear stays set
      ts_overflow_reg <= (ts_overflow_reg & ~((wr_en && wr_addr == `ALK_CSR_TS_OVERFLOW) ?
          wr_set[2*N-1:0] : {(2 * N) {1'b0}})) | ts_overflow;

      if (wr_en) begin
        case (wr_addr)
          `ALK_CSR_TS_PENDING_EN: begin
            ts_pending_en_reg <= wr_image[(`ALK_CSR_TS_PENDING_EN>>2)*32+:2*N];
          end
          `ALK_CSR_TS_OVERFLOW_EN: begin
            ts_overflow_en_reg <= wr_image[(`ALK_CSR_TS_OVERFLOW_EN>>2)*32+:2*N];
          end
          `ALK_CSR_TIME_INCR_FRAC: begin
            incr_reg[31:0] <= wr_image[(`ALK_CSR_TIME_INCR_FRAC>>2)*32+:32];
          end
          `ALK_CSR_TIME_INCR_NS: begin
            incr_reg[`ALK_INCR_W-1:32] <= wr_image[(`ALK_CSR_TIME_INCR_NS>>2)*32+:`ALK_INCR_W-32];
          end
          `ALK_CSR_TIME_SET_FRAC: set_frac_reg <= wr_image[(`ALK_CSR_TIME_SET_FRAC>>2)*32+:32];
          `ALK_CSR_TIME_SET_NS: set_ns_reg <= wr_image[(`ALK_CSR_TIME_SET_NS>>2)*32+:32];
          `ALK_CSR_TIME_SET_SEC_LO: begin
            set_sec_reg[31:0] <= wr_image[(`ALK_CSR_TIME_SET_SEC_LO>>2)*32+:32];
          end
          `ALK_CSR_TIME_SET_SEC_HI: begin
            set_sec_reg[`ALK_SEC_W-1:32] <= wr_image[(`ALK_CSR_TIME_SET_SEC_HI>>2)*32+:`ALK_SEC_W-32];
          end
          // a set in a commit's or step's lead is refused, the schedule registers flag it
          `ALK_CSR_TIME_CTRL: time_set_valid <= wr_set[0] && !set_refuse;
          default: begin
          end
        endcase
      end
    end
  end

  // copies taken by reads
  always @(posedge clk) begin
    if (rst) begin
      now_sec_reg  <= {`ALK_SEC_W{1'b0}};
      now_frac_reg <= 32'd0;
      ts_ns_reg    <= 32'd0;
      ts_sec_reg   <= {`ALK_SEC_W{1'b0}};
    end else begin
      // reading the nanoseconds freezes seconds and fraction of the same cycle
      if (rd_sample && rd_addr == `ALK_CSR_TIME_NOW_NS) begin
        now_sec_reg  <= time_now[`ALK_TIME_FULL_W-1:64];
        now_frac_reg <= time_now[31:0];
      end
      if (ts_rd_valid) begin
        ts_ns_reg <= ts_rd_data[`ALK_TBL_DATA_W-1] ? ts_rd_data[31:0] : 32'd0;
        ts_sec_reg <= ts_rd_data[`ALK_TBL_DATA_W-1] ? ts_rd_data[`ALK_TIME_W-1:32] :
            {`ALK_SEC_W{1'b0}};
      end
    end
  end

  // words of the global page, zero where another block owns the word
  always @(*) begin
    image = {(32 * 32) {1'b0}};
    image[(`ALK_CSR_TS_PENDING>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_pending};
    image[(`ALK_CSR_TS_PENDING_EN>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_pending_en_reg};
    image[(`ALK_CSR_TS_OVERFLOW>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_overflow_reg};
    image[(`ALK_CSR_TS_OVERFLOW_EN>>2)*32+:32] = {{(32 - 2 * N) {1'b0}}, ts_overflow_en_reg};
    image[(`ALK_CSR_TIME_INCR_FRAC>>2)*32+:32] = incr_reg[31:0];
    image[(`ALK_CSR_TIME_INCR_NS>>2)*32+:32] = {24'd0, incr_reg[`ALK_INCR_W-1:32]};
    image[(`ALK_CSR_TIME_SET_FRAC>>2)*32+:32] = set_frac_reg;
    image[(`ALK_CSR_TIME_SET_NS>>2)*32+:32] = set_ns_reg;
    image[(`ALK_CSR_TIME_SET_SEC_LO>>2)*32+:32] = set_sec_reg[31:0];
    image[(`ALK_CSR_TIME_SET_SEC_HI>>2)*32+:32] = {16'd0, set_sec_reg[`ALK_SEC_W-1:32]};
    image[(`ALK_CSR_TIME_NOW_NS>>2)*32+:32] = time_now[63:32];
    image[(`ALK_CSR_TIME_NOW_SEC_LO>>2)*32+:32] = now_sec_reg[31:0];
    image[(`ALK_CSR_TIME_NOW_SEC_HI>>2)*32+:32] = {16'd0, now_sec_reg[`ALK_SEC_W-1:32]};
    image[(`ALK_CSR_TIME_NOW_FRAC>>2)*32+:32] = now_frac_reg;
    image[(`ALK_CSR_TS_NS>>2)*32+:32] = ts_ns_reg;
    image[(`ALK_CSR_TS_SEC_LO>>2)*32+:32] = ts_sec_reg[31:0];
    image[(`ALK_CSR_TS_SEC_HI>>2)*32+:32] = {16'd0, ts_sec_reg[`ALK_SEC_W-1:32]};
  end

  assign irq_ts_pending  = |(ts_pending & ts_pending_en_reg);
  assign irq_ts_overflow = |(ts_overflow_reg & ts_overflow_en_reg);
  assign cfg_time_incr   = incr_reg;
  assign time_set_value  = {set_sec_reg, set_ns_reg, set_frac_reg};

endmodule
