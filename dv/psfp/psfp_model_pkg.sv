`include "alk_defs.vh"
`include "alk_psfp.vh"

package psfp_model_pkg;

  typedef longint unsigned u64;

  typedef struct packed {
    bit open;
    bit [2:0] ipv;
    bit ipv_en;
    int unsigned interval;
    int unsigned octet_max;
  } gate_entry_t;

  typedef struct packed {
    u64 base;
    int unsigned cycle;
    int unsigned ext;
    int start;
    int len;
    bit init_open;
    bit [2:0] init_ipv;
    bit init_ipv_en;
    bit enable;
    bit inv_rx_en;
    bit octets_en;
  } gate_param_t;

  // one accepted commit of a gate, with its list as it was at the commit
  typedef struct {
    u64 current;
    u64 change;
    gate_param_t param;
    gate_entry_t list[$];
  } gate_commit_t;

  // state in force at a time: entry fields and the start of its interval
  typedef struct packed {
    bit open;
    bit [2:0] ipv;
    bit ipv_en;
    int unsigned octet_max;
    u64 since;
  } gate_state_t;

  typedef struct packed {
    bit [31:0] cir;
    bit [31:0] eir;
    bit [23:0] cbs;
    bit [23:0] ebs;
    bit cf;
    bit color_aware;
    bit drop_yellow;
    bit mafr_en;
    bit mafr;
    bit valid;
  } meter_cfg_t;

  // ConfigChangeTime of 802.1Qbv for a commit at current
  function automatic u64 change_time(u64 base, int unsigned cycle, u64 current);
    u64 n;
    if (base >= current) return base;
    n = (current - base + cycle - 1) / cycle;
    return base + n * cycle;
  endfunction

  function automatic gate_state_t init_state(gate_param_t p, u64 since);
    gate_state_t s;
    s.open = p.init_open;
    s.ipv = p.init_ipv;
    s.ipv_en = p.init_ipv_en;
    s.octet_max = 0;
    s.since = since;
    return s;
  endfunction

  // Closed form: the schedule of the last change at or before t runs in cycles from its change
  // time; the next commit may extend its last cycle (802.1Qbv cycle time extension).
  function automatic gate_state_t state_at(ref gate_commit_t commits[$], input u64 t);
    gate_state_t s;
    int k;
    u64 start, offset, sum;
    int unsigned  cycle;
    gate_commit_t c;
    k = -1;
    foreach (commits[i]) if (commits[i].change <= t) k = i;
    s.open = 1;
    s.ipv = 0;
    s.ipv_en = 0;
    s.octet_max = 0;
    s.since = 0;
    if (k >= 0 && commits[k].param.enable) begin
      c = commits[k];
      cycle = c.param.cycle;
      start = c.change + ((t - c.change) / cycle) * cycle;
      if (k + 1 < commits.size() && start >= c.change + cycle) begin
        u64 prev = start - cycle;
        if (prev >= commits[k+1].current && commits[k+1].change <= prev + cycle + c.param.ext)
          start = prev;
      end
      offset = t - start;
      sum = 0;
      foreach (c.list[i]) begin
        if (offset >= sum) begin
          s.open = c.list[i].open;
          s.ipv = c.list[i].ipv;
          s.ipv_en = c.list[i].ipv_en;
          s.octet_max = c.list[i].octet_max;
          s.since = start + sum;
        end
        sum += c.list[i].interval;
      end
      return s;
    end
    if (k >= 0) s = init_state(commits[k].param, commits[k].change);
    if (k + 1 < commits.size() && t >= commits[k+1].current && commits[k+1].current < commits[k+1].change)
      s = init_state(commits[k+1].param, commits[k+1].current);
    return s;
  endfunction

  // two-rate three-color meter, buckets in 1/256 bytes, rates in 2^-24 bytes per ns
  class meter_model;
    meter_cfg_t cfg;
    u64 committed;
    u64 excess;
    u64 last;
    bit fresh;

    function void configure(meter_cfg_t c);
      cfg = c;
      committed = u64'(c.cbs) << 8;
      excess = u64'(c.ebs) << 8;
      last = 0;
      fresh = 1;
    endfunction

    // color of a frame of len bytes at meter time now; update only when the frame reaches the meter
    function bit [1:0] color(u64 now, int len, bit dei, bit reach);
      u64 elapsed, earn_c, earn_e, full_c, full_e, cap_c, cap_e, over, need;
      bit [1:0] result;
      if (!cfg.valid) return `ALK_COLOR_GREEN;
      // a bucket written by the table is full, whatever the time since
      elapsed = fresh ? 0 : now - last;
      if (elapsed > 64'hffff_ffff) elapsed = 64'hffff_ffff;
      earn_c = (u64'(cfg.cir) * elapsed) >> 16;
      earn_e = (u64'(cfg.eir) * elapsed) >> 16;
      if (earn_c > 64'hffff_ffff) earn_c = 64'hffff_ffff;
      if (earn_e > 64'hffff_ffff) earn_e = 64'hffff_ffff;
      cap_c  = u64'(cfg.cbs) << 8;
      cap_e  = u64'(cfg.ebs) << 8;
      full_c = committed + earn_c;
      over   = 0;
      if (full_c > cap_c) begin
        over   = full_c - cap_c;
        full_c = cap_c;
      end
      full_e = excess + earn_e + (cfg.cf ? over : 0);
      if (full_e > cap_e) full_e = cap_e;
      need = u64'(len) << 8;
      if (cfg.mafr) result = `ALK_COLOR_RED;
      else if (!(cfg.color_aware && dei) && full_c >= need) result = `ALK_COLOR_GREEN;
      else if (full_e >= need) result = `ALK_COLOR_YELLOW;
      else result = `ALK_COLOR_RED;
      if (reach) begin
        committed = full_c - ((result == `ALK_COLOR_GREEN) ? need : 0);
        excess = full_e - ((result == `ALK_COLOR_YELLOW) ? need : 0);
        last = now;
        fresh = 0;
        if (result == `ALK_COLOR_RED && cfg.mafr_en) cfg.mafr = 1;
      end
      return result;
    endfunction
  endclass

endpackage
