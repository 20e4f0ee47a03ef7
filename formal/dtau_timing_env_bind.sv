bind dtau_timing dtau_timing_env u_env (.*);
