package alk_sched_model_pkg;

  localparam int NC = 8;
  localparam int ITERATIONS = 3;

  // reference matcher, one call per slot
  class sched_model #(
      int N = 16,
      int LOCK_CYCLES = 14,
      int GRANT_OFFSET = 7
  );

    int     grant_ptr     [N][NC];
    int     accept_ptr    [N][NC];
    bit     first_seen    [N];
    longint first_grant_at[N];

    bit     prev_valid    [N];
    int     prev_out      [N];
    int     prev_class    [N];

    bit     req           [N][N][NC];
    bit     elig_corr     [N][N][NC];
    bit     first         [N][N][NC];
    bit     locked        [N];

    bit     match_valid   [N];
    int     match_out     [N];
    int     match_class   [N];
    bit     match_first   [N];
    int     match_iter    [N];

    function new();
      reset();
    endfunction

    function void reset();
      foreach (grant_ptr[p, c]) begin
        grant_ptr[p][c]  = 0;
        accept_ptr[p][c] = 0;
      end
      foreach (first_seen[p]) begin
        first_seen[p]     = 0;
        first_grant_at[p] = 0;
        prev_valid[p]     = 0;
        prev_out[p]       = 0;
        prev_class[p]     = 0;
        match_valid[p]    = 0;
      end
    endfunction

    // sample taken in cycle sample_cycle, grants leave GRANT_OFFSET later
    // resv_in[o] is the reserved input of output o, or -1
    function void run_slot(input bit [N*N*NC-1:0] elig, input bit [N*N*NC-1:0] head_first,
                           input bit [N*N*NC-1:0] head_last, input bit [N*N*NC-1:0] elig_after,
                           input longint sample_cycle, input bit resv_valid = 0,
                           input bit [NC-1:0] resv_classes = '0, input int resv_in[N] = '{default: -1});
      bit in_busy [N];
      bit out_busy[N];
      int granted_in   [N];
      int granted_class[N];

      // requests
      for (int o = 0; o < N; o++) begin
        locked[o] = first_seen[o] && (sample_cycle - first_grant_at[o] < LOCK_CYCLES);
      end
      for (int i = 0; i < N; i++) begin
        for (int o = 0; o < N; o++) begin
          for (int c = 0; c < NC; c++) begin
            int bit_index = (i * N + o) * NC + c;
            bit was_granted = prev_valid[i] && prev_out[i] == o && prev_class[i] == c;
            bit e = was_granted ? elig_after[bit_index] : elig[bit_index];
            bit f = was_granted ? head_last[bit_index] : head_first[bit_index];
            first[i][o][c] = f;
            elig_corr[i][o][c] = e;
            req[i][o][c]   = e && !(f && locked[o]);
          end
        end
      end

      for (int p = 0; p < N; p++) begin
        in_busy[p]     = 0;
        out_busy[p]    = 0;
        match_valid[p] = 0;
        match_first[p] = 0;
      end

      // pre-match: a reserved pair with an eligible cell in the class set, highest class, no lock
      if (resv_valid) begin
        for (int o = 0; o < N; o++) begin
          int r = resv_in[o];
          if (r < 0) continue;
          for (int c = NC - 1; c >= 0; c--) begin
            if (resv_classes[c] && elig_corr[r][o][c]) begin
              in_busy[r]     = 1;
              out_busy[o]    = 1;
              match_valid[r] = 1;
              match_out[r]   = o;
              match_class[r] = c;
              match_first[r] = first[r][o][c];
              match_iter[r]  = -1;
              break;
            end
          end
        end
      end

      for (int it = 0; it < ITERATIONS; it++) begin
        // grant
        for (int o = 0; o < N; o++) begin
          granted_in[o] = -1;
          if (out_busy[o]) continue;
          for (int c = NC - 1; c >= 0 && granted_in[o] < 0; c--) begin
            for (int k = 0; k < N; k++) begin
              int i = (grant_ptr[o][c] + k) % N;
              if (!in_busy[i] && req[i][o][c]) begin
                granted_in[o]    = i;
                granted_class[o] = c;
                break;
              end
            end
          end
        end

        // accept
        for (int i = 0; i < N; i++) begin
          int pick_out = -1;
          int pick_class = -1;
          if (in_busy[i]) continue;
          for (int c = NC - 1; c >= 0 && pick_out < 0; c--) begin
            for (int k = 0; k < N; k++) begin
              int o = (accept_ptr[i][c] + k) % N;
              if (granted_in[o] == i && granted_class[o] == c) begin
                pick_out   = o;
                pick_class = c;
                break;
              end
            end
          end
          if (pick_out < 0) continue;
          in_busy[i]        = 1;
          out_busy[pick_out] = 1;
          match_valid[i]    = 1;
          match_out[i]      = pick_out;
          match_class[i]    = pick_class;
          match_first[i]    = first[i][pick_out][pick_class];
          match_iter[i]     = it;
          if (it == 0) begin
            accept_ptr[i][pick_class]       = (pick_out + 1) % N;
            grant_ptr[pick_out][pick_class] = (i + 1) % N;
          end
        end
      end

      // lock and history for the next sample
      for (int i = 0; i < N; i++) begin
        if (match_valid[i] && match_first[i]) begin
          first_seen[match_out[i]]     = 1;
          first_grant_at[match_out[i]] = sample_cycle + GRANT_OFFSET;
        end
        prev_valid[i] = match_valid[i];
        prev_out[i]   = match_out[i];
        prev_class[i] = match_class[i];
      end
    endfunction

    function int matched_pairs();
      int count = 0;
      foreach (match_valid[i]) count += match_valid[i];
      return count;
    endfunction

  endclass

endpackage
