// Compensator on-time per rail and the modulator's period strobes.
interface vgv_ontime_if;
  import vgv_pkg::*;

  logic [NUM_RAILS-1:0]  valid;  // strobe at n+3
  time_t [NUM_RAILS-1:0] ontime;  // clamped to the rail's limits
  logic [NUM_RAILS-1:0]  wrap;  // rail period counter wraps
  logic [NUM_RAILS-1:0]  apply;  // new phase table and period take effect
  logic [NUM_RAILS-1:0]  skip;  // last on-time was below the minimum pulse
  time_t [NUM_RAILS-1:0] ontime_next;  // last on-time redone for the pending table period

  modport comp(output valid, ontime, ontime_next, input wrap, apply, skip);
  modport dpwm(input valid, ontime, ontime_next, output wrap, apply, skip);
  modport mon(input valid, ontime, ontime_next, wrap, apply, skip);
endinterface
