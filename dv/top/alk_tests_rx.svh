  // Runts back to back at line rate on every port, each burst between two good frames. The
  // runts are dropped and counted, and the frames around them arrive whole.
  task runt_storm(int rounds);
    env.teach(1);
    set_idle(0, 0);
    for (int r = 0; r < rounds; r++) begin
      for (int p = 0; p < num_ports; p++) begin
        bit [47:0] da = env.station(other_port(p), 0);
        bit [47:0] sa = env.station(p, 0);
        env.rx[p].send(env.make(p, da, sa, $urandom_range(128, 64)));
        for (int k = 0; k < 24; k++) begin
          alk_frame f = env.make(p, da, sa, $urandom_range(63, 1));
          f.mac_error = ($urandom_range(7, 0) == 0);
          env.rx[p].send(f);
        end
        env.rx[p].send(env.make(p, da, sa, $urandom_range(1518, 64)));
      end
    end
    env.drain();
  endtask
