`include "alk_defs.vh"

module alk_tsel_walker_ring #(
    parameter ADDR_W = 5
) (
    input  wire                    clk,
    input  wire                    rst,
    input  wire                    port_rst,
    input  wire [`ALK_STIME_W-1:0] sched_now,
    input  wire [`ALK_EPOCH_W-1:0] sched_epoch,
    input  wire                    step_pending,
    input  wire [`ALK_EPOCH_W-1:0] step_epoch,
    input  wire                    event_write,
    input  wire [  `ALK_GEV_W-1:0] event_data,
    output wire                    event_full,
    output wire                    m_gev_valid,
    input  wire                    m_gev_ready,
    output wire [  `ALK_GEV_W-1:0] m_gev_data
);

  localparam TW = `ALK_STIME_W;
  localparam HW = TW / 2;
  localparam EW = `ALK_EPOCH_W;
  localparam GW = `ALK_GEV_W;
  localparam PW = ADDR_W + 1;
  localparam [PW-1:0] DEPTH = 1 << ADDR_W;

  localparam [1:0] HEAD_READ = 2'd0;
  localparam [1:0] HEAD_DATA = 2'd1;
  localparam [1:0] HEAD_CHECK = 2'd2;
  localparam [1:0] HEAD_DECIDE = 2'd3;

  // write, send and head pointers: the head is the event in force, the oldest one still needed
  reg [PW-1:0] write_ptr_reg;
  reg [PW-1:0] send_ptr_reg;
  reg [PW-1:0] head_ptr_reg;

  reg send_read_reg;
  reg stage_valid_reg;
  reg [GW-1:0] stage_data_reg;
  reg resend_reg;

  reg [1:0] head_state_reg;
  reg [TW-1:0] next_time_reg;
  reg [EW-1:0] next_epoch_reg;
  reg [TW-1:0] now_reg;
  reg [EW-1:0] now_epoch_reg;
  reg future_reg;
  reg [EW-1:0] future_epoch_reg;
  reg [2:0] time_cmp_reg;

  wire [GW-1:0] ram_rdata;
  wire [PW-1:0] head_next = head_ptr_reg + {{(PW - 1) {1'b0}}, 1'b1};
  wire [PW-1:0] sent_count = send_ptr_reg - head_ptr_reg;
  wire [PW-1:0] held_count = write_ptr_reg - head_ptr_reg;
  wire              send_read = !port_rst && !stage_valid_reg && !send_read_reg && (send_ptr_reg != write_ptr_reg);
  wire head_read = (head_state_reg == HEAD_READ) && !send_read && (held_count >= 2);
  wire head_in_force;
  wire head_advance;

  assign event_full = held_count == DEPTH;

  alk_ram_1r1w #(
      .DEPTH (1 << ADDR_W),
      .WIDTH (GW),
      .ADDR_W(ADDR_W)
  ) u_events (
      .clk  (clk),
      .ren  (send_read || head_read),
      .raddr(send_read ? send_ptr_reg[ADDR_W-1:0] : head_next[ADDR_W-1:0]),
      .rdata(ram_rdata),
      .wen  (event_write),
      .waddr(write_ptr_reg[ADDR_W-1:0]),
      .wdata(event_data)
  );

  always @(posedge clk) begin
    if (rst) begin
      write_ptr_reg <= {PW{1'b0}};
    end else if (event_write) begin
      write_ptr_reg <= write_ptr_reg + {{(PW - 1) {1'b0}}, 1'b1};
    end
  end

  // sender: a port reset rewinds it to the event in force, which goes out flagged NOW
  always @(posedge clk) begin
    if (rst) begin
      send_ptr_reg    <= {PW{1'b0}};
      send_read_reg   <= 1'b0;
      stage_valid_reg <= 1'b0;
      resend_reg      <= 1'b1;
    end else if (port_rst) begin
      send_ptr_reg    <= head_advance ? head_next : head_ptr_reg;
      send_read_reg   <= 1'b0;
      stage_valid_reg <= 1'b0;
      resend_reg      <= 1'b1;
    end else begin
      send_read_reg <= send_read;
      if (send_read_reg) begin
        stage_valid_reg <= 1'b1;
      end else if (m_gev_ready) begin
        stage_valid_reg <= 1'b0;
      end
      if (stage_valid_reg && m_gev_ready) begin
        send_ptr_reg <= send_ptr_reg + {{(PW - 1) {1'b0}}, 1'b1};
        resend_reg   <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (send_read_reg) begin
      stage_data_reg <= ram_rdata;
      if (resend_reg) begin
        stage_data_reg[`ALK_GEV_NOW] <= 1'b1;
      end
    end
  end

  // head: the next event takes over once its time has come in the current epoch, or at once when it
  // belongs to an epoch that has passed; it must also have been sent, unless the port is held in reset
  always @(posedge clk) begin
    if (rst) begin
      head_state_reg <= HEAD_READ;
      head_ptr_reg   <= {PW{1'b0}};
    end else begin
      case (head_state_reg)
        HEAD_READ: begin
          if (head_read) begin
            head_state_reg <= HEAD_DATA;
          end
        end
        HEAD_DATA:  head_state_reg <= HEAD_CHECK;
        HEAD_CHECK: head_state_reg <= HEAD_DECIDE;
        default: begin
          head_state_reg <= HEAD_READ;
          if (head_advance) begin
            head_ptr_reg <= head_next;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (head_state_reg == HEAD_DATA) begin
      next_time_reg    <= ram_rdata[`ALK_GEV_TIME];
      next_epoch_reg   <= ram_rdata[`ALK_GEV_EPOCH];
      now_reg          <= sched_now;
      now_epoch_reg    <= sched_epoch;
      future_reg       <= step_pending && (step_epoch != sched_epoch);
      future_epoch_reg <= step_epoch;
    end
    if (head_state_reg == HEAD_CHECK) begin
      time_cmp_reg[2] <= next_time_reg[TW-1:HW] < now_reg[TW-1:HW];
      time_cmp_reg[1] <= next_time_reg[TW-1:HW] == now_reg[TW-1:HW];
      time_cmp_reg[0] <= next_time_reg[HW-1:0] <= now_reg[HW-1:0];
      future_reg      <= future_reg && (next_epoch_reg == future_epoch_reg);
    end
  end

  assign head_in_force = !future_reg &&
      ((next_epoch_reg != now_epoch_reg) || time_cmp_reg[2] || (time_cmp_reg[1] && time_cmp_reg[0]));
  assign head_advance = (head_state_reg == HEAD_DECIDE) && head_in_force &&
      (port_rst || (sent_count >= 2));

  assign m_gev_valid = stage_valid_reg && !port_rst;
  assign m_gev_data = stage_data_reg;

endmodule
