// Compensator preload requests from the phase manager.
interface vgv_preload_if;
  import vgv_pkg::*;

  logic [NUM_RAILS-1:0]  req;  // strobe
  logic [NUM_RAILS-1:0]  use_duty;  // 1: next output equals duty, 0: keep the present output
  duty_t [NUM_RAILS-1:0] duty;

  modport phm(output req, use_duty, duty);
  modport comp(input req, use_duty, duty);
endinterface
