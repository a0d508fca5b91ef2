`include "alk_defs.vh"
`include "alk_psfp.vh"

module alk_psfp_gate_sum (
    input  wire                      clk,
    input  wire                      rst,
    input  wire                      sweep_active,
    input  wire [`ALK_SG_POOL_W-1:0] sweep_index,
    input  wire                      pool_written,
    input  wire [`ALK_SG_POOL_W-1:0] pool_written_index,
    output wire                      pool_want,
    input  wire                      pool_grant,
    output wire [`ALK_SG_POOL_W-1:0] pool_addr,
    input  wire [              31:0] pool_interval,
    output wire                      clean,
    input  wire                      read_valid,
    input  wire [`ALK_SG_POOL_W-1:0] read_addr,
    output wire [ `ALK_SG_SUM_W-1:0] read_data
);

  localparam PW = `ALK_SG_POOL_W;
  localparam UW = `ALK_SG_SUM_W;
  localparam UH = UW - 32;
  localparam [PW-1:0] LAST = {PW{1'b1}};

  // sum[i] holds the intervals of pool entries 0 to i-1. A pool write at j leaves sum[0..j]
  // intact, so the walk that repairs the sums restarts from j or from where it stood, if lower.
  localparam [2:0] S_CLEAN = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_LOAD_WAIT = 3'd2;
  localparam [2:0] S_LOAD_DATA = 3'd3;
  localparam [2:0] S_RUN = 3'd4;

  reg [2:0] state_reg;
  reg [PW-1:0] valid_reg;
  reg [PW-1:0] read_pos_reg;
  reg read_more_reg;
  reg asked_reg;
  reg [PW-1:0] asked_pos_reg;
  reg data_reg;
  reg add_reg;
  reg [PW-1:0] write_pos_reg;
  reg [31:0] sum_lo_reg;
  reg [UH-1:0] sum_hi_reg;
  reg carry_reg;

  wire [UW-1:0] ram_rdata;
  wire [PW-1:0] restart_pos = (pool_written_index < valid_reg) ? pool_written_index : valid_reg;
  wire [UH-1:0] write_hi = sum_hi_reg + {{(UH - 1) {1'b0}}, carry_reg};
  wire write_sum = (state_reg == S_RUN) && add_reg && !pool_written;

  always @(posedge clk) begin
    if (rst) begin
      state_reg     <= S_CLEAN;
      valid_reg     <= LAST;
      read_more_reg <= 1'b0;
      asked_reg     <= 1'b0;
      data_reg      <= 1'b0;
      add_reg       <= 1'b0;
    end else if (pool_written) begin
      state_reg     <= S_LOAD;
      valid_reg     <= restart_pos;
      read_pos_reg  <= restart_pos;
      read_more_reg <= 1'b0;
      asked_reg     <= 1'b0;
      data_reg      <= 1'b0;
      add_reg       <= 1'b0;
    end else begin
      asked_reg <= pool_grant;
      data_reg <= asked_reg;
      add_reg  <= data_reg;
      case (state_reg)
        S_LOAD: begin
          state_reg <= S_LOAD_WAIT;
        end
        S_LOAD_WAIT: begin
          state_reg <= S_LOAD_DATA;
        end
        S_LOAD_DATA: begin
          read_more_reg <= read_pos_reg != LAST;
          state_reg     <= (read_pos_reg == LAST) ? S_CLEAN : S_RUN;
        end
        S_RUN: begin
          if (pool_grant) begin
            read_pos_reg  <= read_pos_reg + 1'b1;
            read_more_reg <= read_pos_reg + 1'b1 != LAST;
          end
          if (write_sum) begin
            valid_reg <= write_pos_reg;
            if (write_pos_reg == LAST) begin
              state_reg <= S_CLEAN;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // pool entry i arrives two cycles after its read; its sum is written in the cycle after that
  always @(posedge clk) begin
    if (state_reg == S_LOAD_DATA) begin
      sum_lo_reg <= ram_rdata[31:0];
      sum_hi_reg <= ram_rdata[UW-1:32];
      carry_reg  <= 1'b0;
    end
    if (data_reg) begin
      {carry_reg, sum_lo_reg} <= {1'b0, sum_lo_reg} + {1'b0, pool_interval};
    end
    if (add_reg) begin
      sum_hi_reg <= write_hi;
      carry_reg  <= 1'b0;
    end
    if (pool_grant) begin
      asked_pos_reg <= read_pos_reg;
    end
    if (asked_reg) begin
      write_pos_reg <= asked_pos_reg + 1'b1;
    end
  end

  // the init sweep writes the sums of a pool of 2,000 ns entries
  wire [UW-1:0] sweep_sum = {{(UW - PW - 11) {1'b0}}, sweep_index, 11'd0} -
      {{(UW - PW - 5) {1'b0}}, sweep_index, 5'd0} - {{(UW - PW - 4) {1'b0}}, sweep_index, 4'd0};

  wire ram_en = sweep_active || (state_reg == S_LOAD) || write_sum || read_valid;
  wire ram_we = sweep_active || write_sum;
  wire [PW-1:0] ram_addr = sweep_active ? sweep_index : (state_reg == S_LOAD) ? read_pos_reg :
      write_sum ? write_pos_reg : read_addr;
  wire [UW-1:0] ram_wdata = sweep_active ? sweep_sum : {write_hi, sum_lo_reg};

  // registered inputs keep the search's address choice and the sweep select apart from the
  // address nets of the macros
  alk_ram_sp #(
      .DEPTH    (`ALK_SG_POOL),
      .WIDTH    (UW),
      .ADDR_W   (PW),
      .INPUT_REG(1)
  ) u_sum (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign pool_want = (state_reg == S_RUN) && read_more_reg && !pool_written;
  assign pool_addr = read_pos_reg;
  assign clean     = state_reg == S_CLEAN;
  assign read_data = ram_rdata;

endmodule
