// Per-phase on-time trims from the balance loop.
interface vgv_trim_if;
  import vgv_pkg::*;

  trim_t [NUM_PHASES-1:0] trim;  // fine steps, zero-mean per rail

  modport bal(output trim);
  modport dpwm(input trim);
endinterface
