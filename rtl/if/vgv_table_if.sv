// Phase table handshake: built by the phase manager, prepared for by the
// compensator, applied by the modulator at the rail's wrap.
interface vgv_table_if;
  import vgv_pkg::*;

  logic [NUM_RAILS-1:0]             req;  // table below is complete
  logic [NUM_RAILS-1:0]             ready;  // compensator has prepared the period
  logic [NUM_RAILS-1:0]             ack;  // applied at this wrap
  coarse_t [NUM_RAILS-1:0]          period;
  phase_mask_t [NUM_RAILS-1:0]      mask;  // phases that fire
  phase_cnt_t [NUM_RAILS-1:0]       count;
  coarse_t [NUM_PHASES-1:0]         offset;  // leading edge within the period
  logic [NUM_RAILS-1:0]             light;  // light-load mode in this table
  recip_p_t [NUM_RAILS-1:0]         recip;  // floor(2^20 / period)

  modport phm(output req, period, mask, count, offset, light, recip, input ready, ack);
  modport comp(input req, period, light, ack, output ready);
  modport dpwm(input req, ready, period, mask, count, offset, light, output ack);
  modport mon(input req, ready, ack, period, mask, count, offset, light, recip);
endinterface
