// Late-edge synchronizer control

package gbf_cdc_pkg;

  // Read +cdc_late, which is on unless set to 0
  function automatic bit cdc_late_on();
    int value;
    if (!$value$plusargs("cdc_late=%d", value)) value = 1;
    return value != 0;
  endfunction

  // Read +cdc_window, the share of a destination period before an edge, in
  // percent, in which a change can resolve late
  // A change earlier in the period meets the setup time and resolves on the
  // edge, so a window of the whole period would give latencies that no
  // synchronizer has. The default of 10% is far wider than the setup and
  // hold window of a flop.
  function automatic int cdc_window();
    int value;
    if (!$value$plusargs("cdc_window=%d", value)) value = 10;
    return value;
  endfunction

  // Tell whether a change at change_time is close enough to this edge
  function automatic bit cdc_near(input realtime change_time, input realtime previous_edge,
                                  input int window);
    realtime period;
    period = $realtime - previous_edge;
    return previous_edge > 0.0 && ($realtime - change_time) * 100.0 <= period * window;
  endfunction

  // Seed one instance from +cdc_seed, or +seed, and its own path
  // Each instance hashes its path into the seed, so that two synchronizers
  // never draw the same sequence.
  function automatic logic [31:0] cdc_seed(input string path);
    int seed;
    logic [31:0] hash;
    if (!$value$plusargs("cdc_seed=%d", seed)) if (!$value$plusargs("seed=%d", seed)) seed = 1;
    hash = 32'h811C9DC5;
    for (int i = 0; i < path.len(); i++) hash = (hash ^ {24'd0, path[i]}) * 32'h01000193;
    hash = hash ^ (32'(seed) * 32'h9E3779B9);
    return (hash == 32'd0) ? 32'h1 : hash;
  endfunction

  // Step a xorshift32 generator
  function automatic logic [31:0] cdc_next(input logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

endpackage
