module alk_port_reset (
    input  wire clk_core,
    input  wire rst_core,
    input  wire mac_clk,
    input  wire mac_rst,
    output wire port_rst_core,
    output wire port_rst_mac
);

  localparam [1:0] CORE_IDLE = 2'd0;
  localparam [1:0] CORE_DRAIN = 2'd1;
  localparam [1:0] CORE_REQ = 2'd2;
  localparam [1:0] CORE_LEAVE = 2'd3;

  localparam MAC_IDLE = 1'b0;
  localparam MAC_RESET = 1'b1;
  // After mac_rst the core half keeps reading its crossings this many cycles before it enters
  // reset. The MAC half writes for up to two MAC cycles after mac_rst, and the last word is seen
  // and read well inside the count at 156.25 MHz.
  localparam DRAIN_W = 4;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 4'd15;

  // core half
  reg  [        1:0] core_state_reg;
  reg  [        1:0] core_state_next;
  reg                pend_core_reg;
  reg                pend_mac_reg;
  reg  [DRAIN_W-1:0] drain_reg;
  reg                req_reg;
  wire               mac_rst_at_core;
  wire               mac_rst_seen;
  wire               ack_at_core;
  wire               core_cause;

  // mac half
  reg                mac_state_reg;
  reg                mac_state_next;
  reg  [        1:0] overlap_reg;
  wire               overlap_done;
  reg                ack_reg;
  reg                ack_next;
  wire               req_at_mac;
  wire               mac_rst_held;

  // crossings
  alk_sync_reset u_sync_mac_rst (
      .clk    (clk_core),
      .rst_in (mac_rst),
      .rst_out(mac_rst_at_core)
  );

  // the state machine takes mac_rst only through these flops, since its rise is asynchronous
  alk_sync_bit u_sync_mac_rst_seen (
      .clk(clk_core),
      .d  (mac_rst_at_core),
      .q  (mac_rst_seen)
  );

  alk_sync_bit u_sync_ack (
      .clk(clk_core),
      .d  (ack_reg),
      .q  (ack_at_core)
  );

  alk_sync_bit u_sync_req (
      .clk(mac_clk),
      .d  (req_reg),
      .q  (req_at_mac)
  );

  alk_sync_reset u_sync_mac_rst_local (
      .clk    (mac_clk),
      .rst_in (mac_rst),
      .rst_out(mac_rst_held)
  );

  // core sequence
  assign core_cause = rst_core || mac_rst_seen;

  // A mac_rst leaves the core half running through the drain, so that it reads every word the
  // MAC half wrote before its reset. The core half leaves reset on the acknowledge and withdraws
  // the request, so it runs again before the MAC half can write. A new request waits for the last
  // acknowledge to be seen low, so that an acknowledge always answers the request in flight.
  always @(*) begin
    core_state_next = core_state_reg;
    case (core_state_reg)
      CORE_DRAIN: begin
        if (rst_core || (drain_reg == DRAIN_LAST)) begin
          core_state_next = CORE_REQ;
        end
      end
      // the exit also looks at the asynchronous copy of mac_rst, so that the core half never leaves
      // reset once mac_rst has risen. Only one state bit depends on it.
      CORE_REQ: begin
        if (ack_at_core && !core_cause && !mac_rst_at_core) begin
          core_state_next = CORE_LEAVE;
        end
      end
      CORE_LEAVE: begin
        if (!ack_at_core) begin
          if (rst_core || pend_core_reg) begin
            core_state_next = CORE_REQ;
          end else if (mac_rst_seen || pend_mac_reg) begin
            core_state_next = CORE_DRAIN;
          end else begin
            core_state_next = CORE_IDLE;
          end
        end
      end
      default: begin
        if (rst_core) begin
          core_state_next = CORE_REQ;
        end else if (mac_rst_seen) begin
          core_state_next = CORE_DRAIN;
        end
      end
    endcase
  end

  // rst_core sets the request only while the acknowledge is low, which is where every state goes
  // with rst_core anyway. A withdrawn request still waiting for its acknowledge to fall must not be
  // raised again on top of it, or the stale acknowledge would answer the new request.
  always @(posedge clk_core) begin
    if (rst_core && !ack_at_core) begin
      core_state_reg <= CORE_REQ;
    end else begin
      core_state_reg <= core_state_next;
    end
    pend_core_reg <= (core_state_next == CORE_LEAVE) && (pend_core_reg || rst_core);
    pend_mac_reg  <= (core_state_next == CORE_LEAVE) && (pend_mac_reg || mac_rst_seen);
    if (core_state_reg != CORE_DRAIN) begin
      drain_reg <= {DRAIN_W{1'b0}};
    end else begin
      drain_reg <= drain_reg + 1'b1;
    end
  end

  // mac_rst clears the request and the acknowledge at once, asynchronously, so that both
  // synchronizers are flushed before either half leaves reset, even after a pulse shorter than
  // a clock period. Both are held low through the synchronized reset, which keeps the
  // asynchronous release away from a changing input.
  always @(posedge clk_core or posedge mac_rst) begin
    if (mac_rst) begin
      req_reg <= 1'b0;
    end else begin
      req_reg <= (core_state_next == CORE_REQ) && !mac_rst_at_core;
    end
  end

  // a core reset during the withdrawal keeps the core half in reset until its own request is done
  assign port_rst_core = rst_core || (core_state_reg == CORE_REQ) ||
      ((core_state_reg == CORE_LEAVE) && pend_core_reg);

  // mac acknowledge
  // the overlap is a shift of the request rather than a count, so that it is known after two
  // cycles from any state, also in a simulation that starts from X
  assign overlap_done = &overlap_reg;

  always @(*) begin
    ack_next = req_at_mac && (mac_state_reg == MAC_RESET) && (ack_reg || overlap_done);
  end

  // a local reset holds the mac half until a request has been acknowledged and withdrawn.
  // The core sends one after every mac_rst.
  always @(*) begin
    mac_state_next = mac_state_reg;
    if (mac_rst_held || req_at_mac) begin
      mac_state_next = MAC_RESET;
    end else if (ack_reg) begin
      mac_state_next = MAC_IDLE;
    end
  end

  always @(posedge mac_clk or posedge mac_rst) begin
    if (mac_rst) begin
      ack_reg <= 1'b0;
    end else begin
      ack_reg <= ack_next && !mac_rst_held;
    end
  end

  always @(posedge mac_clk) begin
    mac_state_reg <= mac_state_next;
    overlap_reg   <= {overlap_reg[0], !mac_rst_held && req_at_mac && (mac_state_reg == MAC_RESET)};
  end

  assign port_rst_mac = mac_rst || mac_rst_held || (mac_state_reg == MAC_RESET);

endmodule
