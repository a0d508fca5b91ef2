module alk_port_reset (
    input  wire clk_core,
    input  wire rst_core,
    input  wire mac_clk,
    input  wire mac_rst,
    output wire port_rst_core,
    output wire port_rst_mac
);

  localparam [1:0] CORE_IDLE = 2'd0;
  localparam [1:0] CORE_REQ = 2'd1;
  localparam [1:0] CORE_DROP = 2'd2;

  localparam MAC_IDLE = 1'b0;
  localparam MAC_RESET = 1'b1;
  localparam [1:0] OVERLAP_CYCLES = 2'd2;
  localparam [2:0] SETTLE_CYCLES = 3'd4;

  // core half
  reg  [1:0] core_state_reg;
  reg  [1:0] core_state_next;
  reg        pending_reg;
  reg  [2:0] settle_reg;
  reg        req_reg;
  wire       mac_rst_at_core;
  wire       ack_at_core;
  wire       core_cause;

  // mac half
  reg        mac_state_reg;
  reg  [1:0] overlap_reg;
  reg        ack_reg;
  wire       req_at_mac;
  wire       mac_rst_held;

  // a one-cycle mac_rst is caught by the asynchronous set of the reset synchronizer. The
  // core then leads a four-phase handshake so that neither half leaves reset before the
  // other has been in reset for OVERLAP_CYCLES of its own clock.
  alk_sync_reset u_sync_mac_rst (
      .clk    (clk_core),
      .rst_in (mac_rst),
      .rst_out(mac_rst_at_core)
  );

  alk_sync_bit u_sync_ack (
      .clk(clk_core),
      .d  (ack_reg),
      .q  (ack_at_core)
  );

  assign core_cause = rst_core || mac_rst_at_core;

  // a cause that arrives while the request is being withdrawn waits for the acknowledge to
  // fall, so that every request sees a fresh acknowledge. The core half then stays in reset
  // for SETTLE_CYCLES more, until the crossings have seen the mac half leave reset.
  always @(*) begin
    core_state_next = core_state_reg;
    case (core_state_reg)
      CORE_REQ: begin
        if (ack_at_core && !core_cause) begin
          core_state_next = CORE_DROP;
        end
      end
      CORE_DROP: begin
        if (!ack_at_core && settle_reg == SETTLE_CYCLES) begin
          core_state_next = (core_cause || pending_reg) ? CORE_REQ : CORE_IDLE;
        end
      end
      default: begin
        if (core_cause) begin
          core_state_next = CORE_REQ;
        end
      end
    endcase
  end

  // rst_core enters as a cause like mac_rst and never forces the state, so that it cannot
  // cut a withdrawal short and leave the mac half waiting for a request
  always @(posedge clk_core) begin
    core_state_reg <= core_state_next;
    pending_reg    <= (core_state_next == CORE_DROP) && (pending_reg || core_cause);
    req_reg        <= (core_state_next == CORE_REQ);
    if (core_state_reg != CORE_DROP || ack_at_core) begin
      settle_reg <= 3'd0;
    end else if (settle_reg != SETTLE_CYCLES) begin
      settle_reg <= settle_reg + 1'b1;
    end
  end

  assign port_rst_core = rst_core || (core_state_reg != CORE_IDLE);

  // mac half follows the request and acknowledges once it has overlapped
  alk_sync_reset u_sync_mac_rst_local (
      .clk    (mac_clk),
      .rst_in (mac_rst),
      .rst_out(mac_rst_held)
  );

  alk_sync_bit u_sync_req (
      .clk(mac_clk),
      .d  (req_reg),
      .q  (req_at_mac)
  );

  always @(posedge mac_clk) begin
    if (mac_rst_held) begin
      mac_state_reg <= MAC_RESET;
      overlap_reg   <= 2'd0;
      ack_reg       <= 1'b0;
    end else if (mac_state_reg == MAC_IDLE) begin
      if (req_at_mac) begin
        mac_state_reg <= MAC_RESET;
      end
      overlap_reg <= 2'd0;
      ack_reg     <= 1'b0;
    end else if (req_at_mac) begin
      if (overlap_reg != OVERLAP_CYCLES) begin
        overlap_reg <= overlap_reg + 1'b1;
      end
      ack_reg <= (overlap_reg == OVERLAP_CYCLES);
    end else if (ack_reg) begin
      mac_state_reg <= MAC_IDLE;
      ack_reg       <= 1'b0;
    end
  end

  assign port_rst_mac = mac_rst || mac_rst_held || (mac_state_reg == MAC_RESET);

endmodule
