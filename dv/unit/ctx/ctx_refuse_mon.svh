// ctx_refuse_mon: counts, over the environment's measurement window (ctx_env.meas_on), the
// cycles in which a client presents a request that the cache does not accept (valid and not
// ready), per client and for any client, and the requests accepted per client. It samples at
// the same point of the cycle as the environment (four time units after the falling edge).
class ctx_refuse_mon;
  ctx_env env;
  longint n_cycles;
  longint n_any_refused;
  longint n_refused     [NUM_CLIENTS];
  longint n_accepted    [NUM_CLIENTS];

  function new(ctx_env env);
    this.env = env;
  endfunction

  function void clear();
    n_cycles      = 0;
    n_any_refused = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      n_refused[c]  = 0;
      n_accepted[c] = 0;
    end
  endfunction

  task run();
    forever begin
      bit any;
      @(negedge env.mvif.clk);
      #4;
      if (!env.meas_on || env.in_reset) continue;
      n_cycles++;
      any = 0;
      for (int c = 0; c < NUM_CLIENTS; c++) begin
        if (env.ag[c].vif.req_valid === 1'b1) begin
          if (env.ag[c].vif.req_ready === 1'b1) begin
            n_accepted[c]++;
          end else begin
            n_refused[c]++;
            any = 1;
          end
        end
      end
      if (any) n_any_refused++;
    end
  endtask

  function real any_fraction();
    return (n_cycles == 0) ? 0.0 : real'(n_any_refused) / real'(n_cycles);
  endfunction

  // Accepted requests per cycle of the clients in mask (bit c: client c).
  function real rate(int mask);
    longint a = 0;
    for (int c = 0; c < NUM_CLIENTS; c++) if (mask[c]) a += n_accepted[c];
    return (n_cycles == 0) ? 0.0 : real'(a) / real'(n_cycles);
  endfunction
endclass
