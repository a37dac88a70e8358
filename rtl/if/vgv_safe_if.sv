// Protection override of the gate stage and rail shutdown.
interface vgv_safe_if;
  import vgv_pkg::*;

  phase_mask_t          safe;  // force the phase to its safe state
  phase_mask_t          safe_low;  // safe state is low side on after dead time
  phase_mask_t          cut;  // safe request from the phase's own stage flag
  logic [NUM_RAILS-1:0] shutdown;  // rail held off (latched or hiccup off-time)
  logic [NUM_RAILS-1:0] pgood;

  modport prot(output safe, safe_low, cut, shutdown, pgood);
  modport sink(input safe, safe_low, cut, shutdown, pgood);
endinterface
