`include "alk_defs.vh"
`include "alk_sched.vh"

module alk_sched_table #(
    parameter NUM_PORTS = 16,
    parameter WINDOWS   = `ALK_RSV_WINDOWS
) (
    input  wire                                                   clk,
    input  wire                                                   rst,
    input  wire                                                   tbl_cmd_valid,
    input  wire [                              `ALK_TBL_ID_W-1:0] tbl_cmd_table,
    input  wire [                              `ALK_TBL_OP_W-1:0] tbl_cmd_op,
    input  wire [                           `ALK_TBL_INDEX_W-1:0] tbl_cmd_index,
    input  wire [                            `ALK_TBL_DATA_W-1:0] tbl_cmd_data,
    output reg                                                    tbl_done,
    output reg  [                              `ALK_TBL_ST_W-1:0] tbl_status,
    output reg  [                           `ALK_TBL_INDEX_W-1:0] tbl_index,
    output reg  [                            `ALK_TBL_DATA_W-1:0] tbl_rdata,
    input  wire                                                   pending,
    input  wire                                                   bank_swap,
    input  wire                                                   walk_req,
    input  wire                                                   walk_bank,
    input  wire [                         `ALK_SCHED_INDEX_W-1:0] walk_index,
    output wire                                                   walk_grant,
    output wire [`ALK_RSV_PAIR_LSB+NUM_PORTS*`ALK_RSV_PAIR_W-1:0] walk_rdata,
    output wire                                                   admin_bank,
    output wire                                                   init_done
);

  localparam N = NUM_PORTS;
  localparam PW = `ALK_PORT_W;
  localparam RW = `ALK_RSV_PAIR_W;
  localparam LSB = `ALK_RSV_PAIR_LSB;
  localparam EW = LSB + N * RW;
  localparam IW = `ALK_SCHED_INDEX_W;
  localparam DEPTH = WINDOWS;
  localparam MAX_OUT = `ALK_MAX_PORTS;
  localparam LAST = DEPTH - 1;
  localparam [IW-1:0] LAST_INDEX = LAST[IW-1:0];

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_ACCESS = 3'd2;
  localparam [2:0] ST_READ = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;

  reg     [                 2:0] state_reg;
  reg     [   `ALK_TBL_OP_W-1:0] op_reg;
  reg     [`ALK_TBL_INDEX_W-1:0] index_reg;
  reg     [ `ALK_TBL_DATA_W-1:0] data_reg;
  reg     [   `ALK_TBL_ST_W-1:0] status_reg;
  reg                            bank_reg;
  reg                            admin_reg;
  reg                            init_reg;
  reg     [              IW-1:0] init_addr_reg;
  reg                            walk_bank_reg;
  reg     [                 1:0] access_reg;

  wire                           is_read = (op_reg == `ALK_TBL_OP_READ);
  wire                           is_write = (op_reg == `ALK_TBL_OP_WRITE);
  wire                           oper = index_reg[`ALK_SCHED_TBL_OPER];
  wire                           spare = (index_reg[`ALK_SCHED_TBL_SPARE] != 5'd0);

  // window checks
  reg                            short_window;
  reg                            bad_port;
  reg                            shared_input;
  reg                            refuse;
  integer                        o;
  integer                        p;

  always @* begin
    short_window = (data_reg[`ALK_RSV_DURATION] < `ALK_RSV_MIN_NS);
    bad_port     = 1'b0;
    shared_input = 1'b0;
    for (o = 0; o < MAX_OUT; o = o + 1) begin
      if (data_reg[LSB+o*RW+PW]) begin
        if (o >= N || {1'b0, data_reg[LSB+o*RW+:PW]} >= N[PW:0]) begin
          bad_port = 1'b1;
        end
        for (p = o + 1; p < MAX_OUT; p = p + 1) begin
          if (data_reg[LSB+p*RW+PW] && (data_reg[LSB+p*RW+:PW] == data_reg[LSB+o*RW+:PW])) begin
            shared_input = 1'b1;
          end
        end
      end
    end
    refuse = spare || !(is_read || is_write) ||
        (is_write && (oper || pending || short_window || bad_port || shared_input));
  end

  // bank roles
  always @(posedge clk) begin
    if (rst) begin
      admin_reg <= 1'b1;
    end else if (bank_swap) begin
      admin_reg <= ~admin_reg;
    end
  end

  assign admin_bank = admin_reg;

  // zero both banks after reset
  always @(posedge clk) begin
    if (rst) begin
      init_reg      <= 1'b0;
      init_addr_reg <= {IW{1'b0}};
    end else if (!init_reg) begin
      init_addr_reg <= init_addr_reg + 1'b1;
      if (init_addr_reg == LAST_INDEX) begin
        init_reg <= 1'b1;
      end
    end
  end

  assign init_done = init_reg;

  // table commands
  always @(posedge clk) begin
    if (rst) begin
      state_reg <= ST_IDLE;
      tbl_done  <= 1'b0;
    end else begin
      tbl_done <= 1'b0;
      case (state_reg)
        ST_IDLE: begin
          if (tbl_cmd_valid && tbl_cmd_table == `ALK_TBL_RESV) begin
            state_reg <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          if (refuse) begin
            state_reg <= ST_DONE;
          end else begin
            state_reg <= ST_ACCESS;
          end
        end
        ST_ACCESS: begin
          if (init_reg) begin
            state_reg <= is_read ? ST_READ : ST_DONE;
          end
        end
        ST_READ: begin
          state_reg <= ST_DONE;
        end
        default: begin
          tbl_done  <= 1'b1;
          state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // the bank of a table access is decoded into a flag per bank ahead of the access, because
  // the RAM address and enable nets reach every macro of the bank
  always @(posedge clk) begin
    if (rst) begin
      access_reg <= 2'b00;
    end else if (state_reg == ST_CHECK) begin
      access_reg[0] <= !refuse && !(oper ? ~admin_reg : admin_reg);
      access_reg[1] <= !refuse && (oper ? ~admin_reg : admin_reg);
    end else if (state_reg == ST_ACCESS && init_reg) begin
      access_reg <= 2'b00;
    end
  end

  always @(posedge clk) begin
    if (state_reg == ST_IDLE && tbl_cmd_valid) begin
      op_reg    <= tbl_cmd_op;
      index_reg <= tbl_cmd_index;
      data_reg  <= tbl_cmd_data;
    end
    if (state_reg == ST_CHECK) begin
      status_reg <= refuse ? `ALK_TBL_ST_REFUSED : `ALK_TBL_ST_OK;
      bank_reg   <= oper ? ~admin_reg : admin_reg;
    end
  end

  // answer, zero outside the done cycle so that csr can OR the owners
  wire [EW-1:0] table_rdata;

  always @(posedge clk) begin
    if (rst) begin
      tbl_status <= {`ALK_TBL_ST_W{1'b0}};
      tbl_index  <= {`ALK_TBL_INDEX_W{1'b0}};
      tbl_rdata  <= {`ALK_TBL_DATA_W{1'b0}};
    end else if (state_reg == ST_DONE) begin
      tbl_status <= status_reg;
      tbl_index <= index_reg;
      tbl_rdata  <= (is_read && status_reg == `ALK_TBL_ST_OK) ?
          {{(`ALK_TBL_DATA_W - EW) {1'b0}}, table_rdata} : {`ALK_TBL_DATA_W{1'b0}};
    end else begin
      tbl_status <= {`ALK_TBL_ST_W{1'b0}};
      tbl_index  <= {`ALK_TBL_INDEX_W{1'b0}};
      tbl_rdata  <= {`ALK_TBL_DATA_W{1'b0}};
    end
  end

  // RAM ports: reset sweep, then table, then walker
  wire [   1:0] ram_en;
  wire [   1:0] ram_we;
  wire [IW-1:0] ram_addr  [0:1];
  wire [EW-1:0] ram_rdata [0:1];
  reg  [EW-1:0] read_hold;

  assign walk_grant = walk_req && init_reg && !access_reg[walk_bank];

  genvar gb;
  generate
    for (gb = 0; gb < 2; gb = gb + 1) begin : g_bank
      wire table_here = access_reg[gb] && init_reg;
      wire walk_here = walk_grant && (walk_bank == gb);

      assign ram_en[gb] = !init_reg || table_here || walk_here;
      assign ram_we[gb] = !init_reg || (table_here && is_write);
      assign ram_addr[gb] = !init_reg ? init_addr_reg : table_here ? index_reg[IW-1:0] : walk_index;

      alk_ram_sp #(
          .DEPTH (DEPTH),
          .WIDTH (EW),
          .ADDR_W(IW)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en[gb]),
          .we   (ram_we[gb]),
          .addr (ram_addr[gb]),
          .wdata(init_reg ? data_reg[EW-1:0] : {EW{1'b0}}),
          .rdata(ram_rdata[gb])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (walk_grant) begin
      walk_bank_reg <= walk_bank;
    end
    if (state_reg == ST_READ) begin
      read_hold <= bank_reg ? ram_rdata[1] : ram_rdata[0];
    end
  end

  assign table_rdata = read_hold;
  assign walk_rdata  = walk_bank_reg ? ram_rdata[1] : ram_rdata[0];

endmodule
