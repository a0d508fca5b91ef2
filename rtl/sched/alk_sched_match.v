`include "alk_defs.vh"

module alk_sched_match #(
    parameter NUM_PORTS = 16
) (
    input  wire                                            clk,
    input  wire                                            rst,
    output wire [                         `ALK_SLOT_W-1:0] slot_phase,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_last,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] elig_after,
    input  wire [NUM_PORTS*NUM_PORTS*`ALK_NUM_CLASSES-1:0] head_first,
    input  wire                                            resv_valid,
    input  wire [                    `ALK_NUM_CLASSES-1:0] resv_classes,
    input  wire [                 NUM_PORTS*NUM_PORTS-1:0] resv_map,
    output wire [                           NUM_PORTS-1:0] grant_valid,
    output wire [               NUM_PORTS*`ALK_PORT_W-1:0] grant_out,
    output wire [              NUM_PORTS*`ALK_CLASS_W-1:0] grant_class,
    output wire [                           NUM_PORTS-1:0] xbar_sel_valid,
    output wire [               NUM_PORTS*`ALK_PORT_W-1:0] xbar_sel_in
);

  localparam N = NUM_PORTS;
  localparam NC = `ALK_NUM_CLASSES;
  localparam PW = `ALK_PORT_W;
  localparam CW = `ALK_CLASS_W;
  localparam SW = `ALK_SLOT_W;
  localparam VW = N * N * NC;
  localparam SLOT = `ALK_CELL_BEATS;

  localparam [SW-1:0] PHASE_SAMPLE = 3'd0;
  localparam [SW-1:0] PHASE_GRANT1 = 3'd1;
  localparam [SW-1:0] PHASE_ACCEPT1 = 3'd2;
  localparam [SW-1:0] PHASE_GRANT2 = 3'd3;
  localparam [SW-1:0] PHASE_ACCEPT2 = 3'd4;
  localparam [SW-1:0] PHASE_GRANT3 = 3'd5;
  localparam [SW-1:0] PHASE_ACCEPT3 = 3'd6;
  localparam [SW-1:0] PHASE_ISSUE = 3'd7;

  // a first cell shows in elig at most LOCK_CYCLES after its grant. Samples
  // fall 1, 1+SLOT, 1+2*SLOT ... cycles after the grant, so every sample
  // nearer than that stays locked.
  localparam LOCK_CYCLES = `ALK_L_IBUF + `ALK_L_XBAR + `ALK_L_OBUF_READY + `ALK_L_ELIG;
  localparam LOCK_SLOTS = (LOCK_CYCLES + SLOT - 2) / SLOT;
  localparam LOCK_W = 4;

  // the select register loads one cycle before G+ALK_L_IBUF, from the slot
  // stage that still holds the grant of cycle G
  localparam SEL_STAGES = (`ALK_L_IBUF - 2) / SLOT + 1;
  localparam SEL_LOAD = (`ALK_L_IBUF + SLOT - 2) % SLOT;
  localparam [SW-1:0] SEL_LOAD_PHASE = SEL_LOAD[SW-1:0];
  localparam LAST = N - 1;
  localparam [PW-1:0] LAST_PORT = LAST[PW-1:0];

  // slot phase
  reg [SW-1:0] phase_reg;

  always @(posedge clk) begin
    if (rst) begin
      phase_reg <= PHASE_SAMPLE;
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  assign slot_phase = phase_reg;

  wire phase_sample = (phase_reg == PHASE_SAMPLE);
  wire phase_grant = (phase_reg == PHASE_GRANT1) || (phase_reg == PHASE_GRANT2) ||
      (phase_reg == PHASE_GRANT3);
  wire phase_accept = (phase_reg == PHASE_ACCEPT1) || (phase_reg == PHASE_ACCEPT2) ||
      (phase_reg == PHASE_ACCEPT3);
  wire phase_issue = (phase_reg == PHASE_ISSUE);

  // match state
  reg [N-1:0] in_matched_reg;
  reg [N*PW-1:0] in_out_reg;
  reg [N*CW-1:0] in_class_reg;
  reg [N-1:0] out_matched_reg;
  reg [N*PW-1:0] out_in_reg;
  reg [N*CW-1:0] out_class_reg;

  // round robin pointers, [(port*NC+level)*PW]
  reg [N*NC*PW-1:0] grant_ptr_reg;
  reg [N*NC*PW-1:0] accept_ptr_reg;

  reg [N*LOCK_W-1:0] lock_reg;
  reg [N-1:0] grant_valid_reg;

  // sample stage, [(out*NC+class)*N+in]
  reg [VW-1:0] req_reg;
  reg [VW-1:0] first_reg;
  reg [VW-1:0] req_next;
  reg [VW-1:0] first_next;

  integer i;
  integer o;
  integer c;

  // stale sample correction, [(in*N+out)*NC+class]
  reg [VW-1:0] corr_elig;
  reg [VW-1:0] corr_first;
  reg hit;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      for (o = 0; o < N; o = o + 1) begin
        for (c = 0; c < NC; c = c + 1) begin
          hit = in_matched_reg[i] && (in_out_reg[i*PW+:PW] == o[PW-1:0]) &&
              (in_class_reg[i*CW+:CW] == c[CW-1:0]);
          corr_elig[(i*N+o)*NC+c] = hit ? elig_after[(i*N+o)*NC+c] : elig[(i*N+o)*NC+c];
          corr_first[(i*N+o)*NC+c] = hit ? head_last[(i*N+o)*NC+c] : head_first[(i*N+o)*NC+c];
        end
      end
    end
  end

  // first cell lock on iSLIP requests
  reg locked;

  always @* begin
    for (i = 0; i < N; i = i + 1) begin
      for (o = 0; o < N; o = o + 1) begin
        for (c = 0; c < NC; c = c + 1) begin
          locked = (lock_reg[o*LOCK_W+:LOCK_W] != {LOCK_W{1'b0}});
          req_next[(o*NC+c)*N+i] = corr_elig[(i*N+o)*NC+c] & ~(corr_first[(i*N+o)*NC+c] & locked);
          first_next[(o*NC+c)*N+i] = corr_first[(i*N+o)*NC+c];
        end
      end
    end
  end

  // pre-match of reserved pairs, ahead of the lock
  reg [  NC-1:0] pre_hits;
  reg [   N-1:0] pre_out_hit;
  reg [N*CW-1:0] pre_out_class;
  reg [   N-1:0] pre_in_hit;
  reg [N*PW-1:0] pre_in_out;
  reg [N*CW-1:0] pre_in_class;

  always @* begin
    for (o = 0; o < N; o = o + 1) begin
      pre_hits = {NC{1'b0}};
      for (c = 0; c < NC; c = c + 1) begin
        for (i = 0; i < N; i = i + 1) begin
          pre_hits[c] = pre_hits[c] | (resv_map[o*N+i] & corr_elig[(i*N+o)*NC+c]);
        end
      end
      pre_hits = pre_hits & resv_classes & {NC{resv_valid}};
      pre_out_hit[o] = |pre_hits;
      pre_out_class[o*CW+:CW] = top_class(pre_hits);
    end
    pre_in_hit   = {N{1'b0}};
    pre_in_out   = {(N * PW) {1'b0}};
    pre_in_class = {(N * CW) {1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      for (o = 0; o < N; o = o + 1) begin
        if (resv_map[o*N+i] && pre_out_hit[o]) begin
          pre_in_hit[i]          = 1'b1;
          pre_in_out[i*PW+:PW]   = o[PW-1:0];
          pre_in_class[i*CW+:CW] = pre_out_class[o*CW+:CW];
        end
      end
    end
  end

  function [CW-1:0] top_class;
    input [NC-1:0] classes;
    integer k;
    begin
      top_class = {CW{1'b0}};
      for (k = 0; k < NC; k = k + 1) begin
        if (classes[k]) begin
          top_class = k[CW-1:0];
        end
      end
    end
  endfunction

  // requests for iSLIP
  always @(posedge clk) begin
    if (phase_sample) begin
      req_reg   <= req_next;
      first_reg <= first_next;
    end
  end

  // grant cycle: every unmatched output picks an unmatched input
  wire [   N-1:0] out_grant_any;
  wire [ N*N-1:0] out_grant_oh;
  wire [N*PW-1:0] out_grant_in;
  wire [N*CW-1:0] out_grant_level;

  reg  [   N-1:0] grant_any_reg;
  reg  [ N*N-1:0] grant_oh_reg;
  reg  [N*PW-1:0] grant_in_reg;
  reg  [N*CW-1:0] grant_level_reg;

  genvar go;
  genvar gi;
  genvar gc;
  generate
    for (go = 0; go < N; go = go + 1) begin : g_out
      wire [NC*N-1:0] level_req;

      for (gc = 0; gc < NC; gc = gc + 1) begin : g_level
        assign level_req[gc*N+:N] = req_reg[(go*NC+gc)*N+:N] & ~in_matched_reg &
            {N{~out_matched_reg[go]}};
      end

      alk_sched_level_arb #(
          .NUM_PORTS(N)
      ) u_grant_arb (
          .req        (level_req),
          .ptr        (grant_ptr_reg[go*NC*PW+:NC*PW]),
          .grant      (out_grant_oh[go*N+:N]),
          .grant_idx  (out_grant_in[go*PW+:PW]),
          .grant_level(out_grant_level[go*CW+:CW]),
          .grant_any  (out_grant_any[go])
      );
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      grant_any_reg <= {N{1'b0}};
    end else if (phase_grant) begin
      grant_any_reg <= out_grant_any;
    end else begin
      grant_any_reg <= {N{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (phase_grant) begin
      grant_oh_reg    <= out_grant_oh;
      grant_in_reg    <= out_grant_in;
      grant_level_reg <= out_grant_level;
    end
  end

  // accept cycle: every input takes its best grant
  wire [   N-1:0] in_accept_any;
  wire [ N*N-1:0] in_accept_oh;
  wire [N*PW-1:0] in_accept_out;
  wire [N*CW-1:0] in_accept_level;

  generate
    for (gi = 0; gi < N; gi = gi + 1) begin : g_in
      wire [NC*N-1:0] level_req;

      for (gc = 0; gc < NC; gc = gc + 1) begin : g_level
        for (go = 0; go < N; go = go + 1) begin : g_from
          assign level_req[gc*N+go] = grant_any_reg[go] & grant_oh_reg[go*N+gi] &
              (grant_level_reg[go*CW+:CW] == gc);
        end
      end

      alk_sched_level_arb #(
          .NUM_PORTS(N)
      ) u_accept_arb (
          .req        (level_req),
          .ptr        (accept_ptr_reg[gi*NC*PW+:NC*PW]),
          .grant      (in_accept_oh[gi*N+:N]),
          .grant_idx  (in_accept_out[gi*PW+:PW]),
          .grant_level(in_accept_level[gi*CW+:CW]),
          .grant_any  (in_accept_any[gi])
      );
    end
  endgenerate

  reg [N-1:0] out_accepted;

  always @* begin
    out_accepted = {N{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      out_accepted = out_accepted | in_accept_oh[i*N+:N];
    end
  end

  // match registers, loaded with the pre-match by the sample cycle after the correction used them
  always @(posedge clk) begin
    if (rst) begin
      in_matched_reg  <= {N{1'b0}};
      out_matched_reg <= {N{1'b0}};
      in_out_reg      <= {(N * PW) {1'b0}};
      in_class_reg    <= {(N * CW) {1'b0}};
      out_in_reg      <= {(N * PW) {1'b0}};
      out_class_reg   <= {(N * CW) {1'b0}};
    end else if (phase_sample) begin
      in_matched_reg  <= pre_in_hit;
      out_matched_reg <= pre_out_hit;
      for (i = 0; i < N; i = i + 1) begin
        if (pre_in_hit[i]) begin
          in_out_reg[i*PW+:PW]   <= pre_in_out[i*PW+:PW];
          in_class_reg[i*CW+:CW] <= pre_in_class[i*CW+:CW];
        end
      end
      for (o = 0; o < N; o = o + 1) begin
        if (pre_out_hit[o]) begin
          out_in_reg[o*PW+:PW]    <= encode_port(resv_map[o*N+:N]);
          out_class_reg[o*CW+:CW] <= pre_out_class[o*CW+:CW];
        end
      end
    end else if (phase_accept) begin
      for (i = 0; i < N; i = i + 1) begin
        if (in_accept_any[i]) begin
          in_matched_reg[i]      <= 1'b1;
          in_out_reg[i*PW+:PW]   <= in_accept_out[i*PW+:PW];
          in_class_reg[i*CW+:CW] <= in_accept_level[i*CW+:CW];
        end
      end
      for (o = 0; o < N; o = o + 1) begin
        if (out_accepted[o]) begin
          out_matched_reg[o]      <= 1'b1;
          out_in_reg[o*PW+:PW]    <= grant_in_reg[o*PW+:PW];
          out_class_reg[o*CW+:CW] <= grant_level_reg[o*CW+:CW];
        end
      end
    end
  end

  // pointers move on first iteration accepts only
  always @(posedge clk) begin
    if (rst) begin
      grant_ptr_reg  <= {(N * NC * PW) {1'b0}};
      accept_ptr_reg <= {(N * NC * PW) {1'b0}};
    end else if (phase_reg == PHASE_ACCEPT1) begin
      for (i = 0; i < N; i = i + 1) begin
        for (c = 0; c < NC; c = c + 1) begin
          if (in_accept_any[i] && (in_accept_level[i*CW+:CW] == c[CW-1:0])) begin
            accept_ptr_reg[(i*NC+c)*PW+:PW] <= next_port(in_accept_out[i*PW+:PW]);
          end
        end
      end
      for (o = 0; o < N; o = o + 1) begin
        for (c = 0; c < NC; c = c + 1) begin
          if (out_accepted[o] && (grant_level_reg[o*CW+:CW] == c[CW-1:0])) begin
            grant_ptr_reg[(o*NC+c)*PW+:PW] <= next_port(grant_in_reg[o*PW+:PW]);
          end
        end
      end
    end
  end

  function [PW-1:0] encode_port;
    input [N-1:0] onehot;
    integer k;
    begin
      encode_port = {PW{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (onehot[k]) begin
          encode_port = encode_port | k[PW-1:0];
        end
      end
    end
  endfunction

  function [PW-1:0] next_port;
    input [PW-1:0] port;
    begin
      if (port == LAST_PORT) begin
        next_port = {PW{1'b0}};
      end else begin
        next_port = port + 1'b1;
      end
    end
  endfunction

  // grants go out for one cycle at phase 7
  always @(posedge clk) begin
    if (rst) begin
      grant_valid_reg <= {N{1'b0}};
    end else if (phase_reg == PHASE_ACCEPT3) begin
      for (i = 0; i < N; i = i + 1) begin
        grant_valid_reg[i] <= in_matched_reg[i] | in_accept_any[i];
      end
    end else begin
      grant_valid_reg <= {N{1'b0}};
    end
  end

  assign grant_valid = grant_valid_reg;
  assign grant_out   = in_out_reg;
  assign grant_class = in_class_reg;

  // first cell lock
  reg [N-1:0] out_first;

  always @* begin
    out_first = {N{1'b0}};
    for (o = 0; o < N; o = o + 1) begin
      for (c = 0; c < NC; c = c + 1) begin
        for (i = 0; i < N; i = i + 1) begin
          if (out_matched_reg[o] && (out_class_reg[o*CW+:CW] == c[CW-1:0]) &&
              (out_in_reg[o*PW+:PW] == i[PW-1:0]) && first_reg[(o*NC+c)*N+i]) begin
            out_first[o] = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst) begin
      lock_reg <= {(N * LOCK_W) {1'b0}};
    end else begin
      for (o = 0; o < N; o = o + 1) begin
        if (phase_issue && out_first[o]) begin
          lock_reg[o*LOCK_W+:LOCK_W] <= LOCK_SLOTS[LOCK_W-1:0];
        end else if (phase_sample && (lock_reg[o*LOCK_W+:LOCK_W] != {LOCK_W{1'b0}})) begin
          lock_reg[o*LOCK_W+:LOCK_W] <= lock_reg[o*LOCK_W+:LOCK_W] - 1'b1;
        end
      end
    end
  end

  // crossbar select delay line, one stage per slot
  reg [   SEL_STAGES*N-1:0] stage_valid_reg;
  reg [SEL_STAGES*N*PW-1:0] stage_in_reg;
  reg [              N-1:0] sel_valid_reg;
  reg [           N*PW-1:0] sel_in_reg;

  always @(posedge clk) begin
    if (rst) begin
      stage_valid_reg[0+:N] <= {N{1'b0}};
      stage_in_reg[0+:N*PW] <= {(N * PW) {1'b0}};
    end else if (phase_issue) begin
      stage_valid_reg[0+:N] <= out_matched_reg;
      stage_in_reg[0+:N*PW] <= out_in_reg;
    end
  end

  genvar gs;
  generate
    for (gs = 1; gs < SEL_STAGES; gs = gs + 1) begin : g_stage
      always @(posedge clk) begin
        if (rst) begin
          stage_valid_reg[gs*N+:N]    <= {N{1'b0}};
          stage_in_reg[gs*N*PW+:N*PW] <= {(N * PW) {1'b0}};
        end else if (phase_issue) begin
          stage_valid_reg[gs*N+:N]    <= stage_valid_reg[(gs-1)*N+:N];
          stage_in_reg[gs*N*PW+:N*PW] <= stage_in_reg[(gs-1)*N*PW+:N*PW];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (rst) begin
      sel_valid_reg <= {N{1'b0}};
      sel_in_reg    <= {(N * PW) {1'b0}};
    end else if (phase_reg == SEL_LOAD_PHASE) begin
      sel_valid_reg <= stage_valid_reg[(SEL_STAGES-1)*N+:N];
      sel_in_reg    <= stage_in_reg[(SEL_STAGES-1)*N*PW+:N*PW];
    end
  end

  assign xbar_sel_valid = sel_valid_reg;
  assign xbar_sel_in    = sel_in_reg;

endmodule
