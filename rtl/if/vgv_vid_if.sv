// Target requests from the fast-VID port.
interface vgv_vid_if;
  import vgv_pkg::*;

  logic [NUM_RAILS-1:0] valid;  // strobe
  dac_t [NUM_RAILS-1:0] target;
  logic [NUM_RAILS-1:0] fast;  // use the fast slew instead of the programmed one

  modport host(output valid, target, fast);
  modport ref_in(input valid, target, fast);
endinterface
