// Per-phase on-time trims from the balance loop.
interface vgv_trim_if;
  import vgv_pkg::*;

  trim_t [NUM_PHASES-1:0] trim;  // fine steps, zero-mean per rail
  logic [NUM_PHASES-1:0][TIME_W:0] pulse;  // last on-time less the rail average, signed

  modport bal(output trim, input pulse);
  modport dpwm(input trim, output pulse);
endinterface
