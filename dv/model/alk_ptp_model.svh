class alk_ptp_model;
  // Ideal PTP clock as a piecewise linear function of simulation time. Each segment starts at a
  // simulation time with a PTP value and a rate in PTP ns per simulation ns.
  realtime seg_sim[$];
  real seg_ptp[$];
  real seg_rate[$];

  function void start(realtime sim_time, real ptp_ns, real rate);
    int i = seg_sim.size();
    while (i > 0 && seg_sim[i-1] > sim_time) i--;
    seg_sim.insert(i, sim_time);
    seg_ptp.insert(i, ptp_ns);
    seg_rate.insert(i, rate);
  endfunction

  function real at(realtime sim_time);
    int k = -1;
    foreach (seg_sim[i]) if (seg_sim[i] <= sim_time) k = i;
    if (k < 0) return 0.0;
    return seg_ptp[k] + (sim_time - seg_sim[k]) * seg_rate[k];
  endfunction

  function real rate_at(realtime sim_time);
    int k = -1;
    foreach (seg_sim[i]) if (seg_sim[i] <= sim_time) k = i;
    return (k < 0) ? 1.0 : seg_rate[k];
  endfunction

  // simulation time at which the clock, running on from sim_time at its present rate, reads ptp_ns
  function realtime when(realtime sim_time, real ptp_ns);
    return sim_time + (ptp_ns - at(sim_time)) / rate_at(sim_time);
  endfunction

  // A timed step: the clock reads at_ns and then jumps by offset_ns. A rate change between this call
  // and the step is not carried past the step.
  function realtime step(realtime sim_time, real at_ns, real offset_ns);
    realtime t = when(sim_time, at_ns);
    start(t, at_ns + offset_ns, rate_at(sim_time));
    return t;
  endfunction

  // Readings a clock within window ns of the ideal may give at sim_time: the ideal, and where a step
  // falls within the window, the reading of the other side of the step.
  function void near(realtime sim_time, realtime window, ref real readings[$]);
    int k = -1;
    readings.delete();
    readings.push_back(at(sim_time));
    foreach (seg_sim[i]) if (seg_sim[i] <= sim_time) k = i;
    if (k > 0 && sim_time - seg_sim[k] <= window)
      readings.push_back(seg_ptp[k-1] + (sim_time - seg_sim[k-1]) * seg_rate[k-1]);
    if (k + 1 < seg_sim.size() && seg_sim[k+1] - sim_time <= window)
      readings.push_back(seg_ptp[k+1] + (sim_time - seg_sim[k+1]) * seg_rate[k+1]);
  endfunction

  function bit valid();
    return seg_sim.size() > 0;
  endfunction
endclass
