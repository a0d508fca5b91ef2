// reference model of the 802.1Qbv cycle timer and list config machines, in schedule time

localparam longint unsigned FOREVER = 64'hFFFF_FFFF_FFFF_FFFF;

typedef struct {
  longint unsigned ct;
  int              epoch;
  longint unsigned base;
  longint unsigned cycle;
  longint unsigned ext;
  int              len;
  bit              enable;
} commit_t;

typedef struct {
  longint unsigned at;
  longint unsigned offset;
  int              old_epoch;
  int              new_epoch;
} step_t;

// a time set, placed where the unit's cycles change epoch, since the set has no announced instant
typedef struct {
  int              cycles_before;
  int              new_epoch;
  longint unsigned from;
} set_t;

typedef struct {
  int              epoch;
  longint unsigned start;
  longint unsigned from;
  longint unsigned fin;
  bit              idle;
  int              len;
  bit              bank;
} cycle_t;

typedef struct {
  int              epoch;
  longint unsigned at;
} swap_t;

class list_timer_model;
  commit_t commits[$];
  step_t   steps[$];
  set_t    sets[$];
  cycle_t  cycles[$];
  swap_t   swaps[$];
  int      extended = 0;
  int      truncated = 0;
  int      cut_by_change = 0;
  int      cut_in_progress = 0;
  int      on_boundary = 0;
  int      swapped_at_step = 0;

  // schedule state
  int              epoch;
  bit              running = 0;
  longint unsigned base, cycle, ext;
  int              len;
  bit              bank = 0;
  bit              pending = 0;
  commit_t         admin;
  longint unsigned change_at;
  longint unsigned pending_since;
  bit              pending_before_step;

  // cycle in progress
  longint unsigned start, from, next_start;
  bit              idle;
  bit              waits_for_base;

  static function longint unsigned first_at_or_after(longint unsigned b, longint unsigned c, longint unsigned t);
    if (t <= b) return b;
    return b + ((t - b + c - 1) / c) * c;
  endfunction

  static function longint unsigned last_at_or_before(longint unsigned b, longint unsigned c, longint unsigned t);
    return b + ((t - b) / c) * c;
  endfunction

  function void close(longint unsigned fin);
    cycle_t rec;
    rec.epoch = epoch;
    rec.start = start;
    rec.from  = from;
    rec.fin   = fin;
    rec.idle  = idle;
    rec.len   = len;
    rec.bank  = bank;
    cycles.push_back(rec);
  endfunction

  // SetCycleStartTime at the start of a cycle
  function void begin_cycle(longint unsigned s);
    start = s;
    from = s;
    idle = 0;
    waits_for_base = 0;
    next_start = s + cycle;
    if (pending && (pending_before_step || pending_since <= s) && change_at <= s + cycle + ext) begin
      next_start = change_at;
      if (change_at > s + cycle) extended++;
      if (change_at < s + cycle) truncated++;
    end
  endfunction

  function void begin_idle(longint unsigned t, longint unsigned upto, bit for_base);
    start = t;
    from = t;
    idle = 1;
    waits_for_base = for_base;
    next_start = upto;
  endfunction

  function void take_admin(longint unsigned at);
    swap_t sw;
    running = admin.enable;
    base = admin.base;
    cycle = admin.cycle;
    ext = admin.ext;
    len = admin.len;
    bank = !bank;
    pending = 0;
    sw.epoch = epoch;
    sw.at = at;
    swaps.push_back(sw);
  endfunction

  function void position(longint unsigned t);
    if (!running) begin
      begin_idle(t, FOREVER, 0);
    end else if (t < base) begin
      begin_idle(t, base, 1);
    end else begin
      begin_cycle(last_at_or_before(base, cycle, t));
      from = t;
    end
  endfunction

  function void run(int first_epoch, longint unsigned first_from, int count);
    int ci = 0;
    int si = 0;
    int ti = 0;
    epoch = first_epoch;
    begin_idle(first_from, FOREVER, 0);
    len = 0;
    while (cycles.size() < count) begin
      longint unsigned t_commit = FOREVER;
      longint unsigned t_change = FOREVER;
      longint unsigned t_step = FOREVER;
      // a set abandons the cycle in progress and re-derives the position at its resume time
      if (ti < sets.size() && cycles.size() == sets[ti].cycles_before) begin
        epoch = sets[ti].new_epoch;
        if (pending) begin
          pending_before_step = 1;
          if (change_at <= sets[ti].from) take_admin(sets[ti].from);
        end
        position(sets[ti].from);
        ti++;
      end
      if (!pending && ci < commits.size() && commits[ci].epoch == epoch) t_commit = commits[ci].ct;
      if (pending) t_change = change_at;
      if (si < steps.size() && steps[si].old_epoch == epoch) t_step = steps[si].at;

      if (t_commit != FOREVER && t_commit <= t_change && t_commit <= t_step && t_commit <= next_start) begin
        // ConfigChange: the change time from the admin base time
        admin = commits[ci];
        ci++;
        pending = 1;
        pending_since = admin.ct;
        pending_before_step = 0;
        change_at = first_at_or_after(admin.base, admin.cycle, admin.ct);
      end else if (t_change != FOREVER && t_change <= t_step && t_change <= next_start) begin
        if (!idle && change_at < next_start) cut_by_change++;
        if (!idle && start < pending_since && !pending_before_step) begin
          if (change_at < next_start) cut_in_progress++;
          if (change_at == next_start) on_boundary++;
        end
        close(change_at);
        take_admin(change_at);
        if (running) begin
          if (first_at_or_after(base, cycle, change_at) != change_at) begin
            $error("model: change time %0d off the new grid", change_at);
          end
          begin_cycle(change_at);
        end else begin
          begin_idle(change_at, FOREVER, 0);
        end
      end else if (t_step != FOREVER && t_step <= next_start) begin
        longint unsigned landing;
        close(steps[si].at);
        landing = steps[si].at + steps[si].offset;
        epoch = steps[si].new_epoch;
        si++;
        if (pending) begin
          pending_before_step = 1;
          if (change_at <= landing) begin
            take_admin(landing);
            swapped_at_step++;
          end
        end
        position(landing);
      end else if (next_start != FOREVER) begin
        close(next_start);
        begin_cycle(next_start);
      end else begin
        close(FOREVER);
        break;
      end
    end
  endfunction
endclass
