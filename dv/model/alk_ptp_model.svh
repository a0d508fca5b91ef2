class alk_ptp_model;
  // Ideal PTP clock as a piecewise linear function of simulation time. Each segment starts at a
  // simulation time with a PTP value and a rate in PTP ns per simulation ns.
  realtime seg_sim[$];
  real seg_ptp[$];
  real seg_rate[$];

  function void start(realtime sim_time, real ptp_ns, real rate);
    seg_sim.push_back(sim_time);
    seg_ptp.push_back(ptp_ns);
    seg_rate.push_back(rate);
  endfunction

  function real at(realtime sim_time);
    int k = -1;
    foreach (seg_sim[i]) if (seg_sim[i] <= sim_time) k = i;
    if (k < 0) return 0.0;
    return seg_ptp[k] + (sim_time - seg_sim[k]) * seg_rate[k];
  endfunction

  function bit valid();
    return seg_sim.size() > 0;
  endfunction
endclass
