// The timeline is a chain of segments, each a constant state or a list repeating on its grid. States and
// change points are computed from the time directly, never by walking the list.

class walker_model;
  localparam int MAX_SEGMENTS = 16;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

  int              segments;
  longint unsigned seg_begin [MAX_SEGMENTS];
  longint unsigned seg_end   [MAX_SEGMENTS];
  longint unsigned seg_last  [MAX_SEGMENTS];
  longint unsigned seg_cycle [MAX_SEGMENTS];
  bit              seg_idle  [MAX_SEGMENTS];
  byte unsigned    seg_state [MAX_SEGMENTS];
  bit              seg_bank  [MAX_SEGMENTS];
  int              seg_len   [MAX_SEGMENTS];
  longint unsigned interval  [MAX_SEGMENTS][256];
  byte unsigned    states    [MAX_SEGMENTS][256];
  bit        [1:0] op        [MAX_SEGMENTS][256];

  function new();
    segments = 0;
  endfunction

  function int add_idle(longint unsigned begin_time, byte unsigned state);
    seg_begin[segments] = begin_time;
    seg_end[segments]   = NEVER;
    seg_last[segments]  = NEVER;
    seg_idle[segments]  = 1;
    seg_state[segments] = state;
    seg_len[segments]   = 0;
    seg_cycle[segments] = 0;
    seg_bank[segments]  = 0;
    segments++;
    return segments - 1;
  endfunction

  // begin_time must lie on the list's own grid (base + N * cycle)
  function int add_list(longint unsigned begin_time, longint unsigned cycle, int len, bit bank);
    seg_begin[segments] = begin_time;
    seg_end[segments]   = NEVER;
    seg_last[segments]  = NEVER;
    seg_idle[segments]  = 0;
    seg_cycle[segments] = cycle;
    seg_len[segments]   = len;
    seg_bank[segments]  = bank;
    segments++;
    return segments - 1;
  endfunction

  function void set_entry(int seg, int index, longint unsigned ns, byte unsigned gate, bit [1:0] operation);
    interval[seg][index] = ns;
    states[seg][index]   = gate;
    op[seg][index]       = operation;
  endfunction

  // the change that ends a segment: a cycle starting at cs, no earlier than the CurrentTime of the commit,
  // ends at the change when change <= cs + cycle + extension, every earlier one runs its full cycle; when no
  // such cycle starts before the change, the cycle in progress is truncated at the change
  function void end_segment(int seg, longint unsigned change, longint unsigned extension,
                            longint unsigned current_time);
    longint unsigned lowest, first;
    seg_end[seg] = change;
    if (seg_idle[seg]) return;
    lowest = (change > seg_cycle[seg] + extension) ? change - seg_cycle[seg] - extension : 0;
    if (lowest < current_time) lowest = current_time;
    if (lowest < seg_begin[seg]) lowest = seg_begin[seg];
    first = seg_begin[seg] + ((lowest - seg_begin[seg] + seg_cycle[seg] - 1) / seg_cycle[seg]) * seg_cycle[seg];
    if (first < change) seg_last[seg] = first;
    else seg_last[seg] = seg_begin[seg] + ((change - 1 - seg_begin[seg]) / seg_cycle[seg]) * seg_cycle[seg];
  endfunction

  function int segment_at(longint unsigned t);
    int k;
    k = 0;
    for (int i = 0; i < segments; i++) if (seg_begin[i] <= t) k = i;
    return k;
  endfunction

  // cycle in progress at t
  function void cycle_at(longint unsigned t, output int seg, output longint unsigned cycle_start,
                         output longint unsigned cycle_end);
    seg = segment_at(t);
    if (seg_idle[seg]) begin
      cycle_start = seg_begin[seg];
      cycle_end   = seg_end[seg];
    end else if (t >= seg_last[seg]) begin
      cycle_start = seg_last[seg];
      cycle_end   = seg_end[seg];
    end else begin
      cycle_start = seg_begin[seg] + ((t - seg_begin[seg]) / seg_cycle[seg]) * seg_cycle[seg];
      cycle_end   = cycle_start + seg_cycle[seg];
    end
  endfunction

  // state in force at t, the instant it took effect and the next change point after t
  function void at(longint unsigned t, output byte unsigned gate, output bit [1:0] operation,
                   output longint unsigned since, output longint unsigned next);
    int seg;
    longint unsigned cs, ce, offset, sum;
    int i;
    cycle_at(t, seg, cs, ce);
    if (seg_idle[seg]) begin
      gate = seg_state[seg];
      operation = 2'd0;
      since = cs;
      next = ce;
      return;
    end
    offset = t - cs;
    sum = 0;
    for (i = 0; i < seg_len[seg]; i++) begin
      if (offset < sum + interval[seg][i]) break;
      sum += interval[seg][i];
    end
    if (i == seg_len[seg]) begin
      i = seg_len[seg] - 1;
      sum -= interval[seg][i];
    end
    gate = states[seg][i];
    operation = op[seg][i];
    since = cs + sum;
    if (i + 1 < seg_len[seg] && cs + sum + interval[seg][i] < ce) next = cs + sum + interval[seg][i];
    else next = ce;
  endfunction

endclass
