// Status from every unit to the register file.
interface vgv_stat_if;
  import vgv_pkg::*;

  afe_rail_stat_t [NUM_RAILS-1:0]  afe_rail;
  afe_stat_t                       afe;
  comp_stat_t [NUM_RAILS-1:0]      comp;
  phm_stat_t [NUM_RAILS-1:0]       phm;
  atr_stat_t [NUM_RAILS-1:0]       atr;
  prot_rail_stat_t [NUM_RAILS-1:0] prot;
  tlm_rail_stat_t [NUM_RAILS-1:0]  tlm;
  logic [NUM_RAILS-1:0]            wrap;  // rail period wraps, for commit and swap
  phase_mask_t                     stage_fault;  // synchronized pins
  logic                            log_valid;  // fault log entry readable
  log_entry_t                      log_head;  // oldest entry, 0 when empty
  log_count_t                      log_count;  // entries held
  logic [15:0]                     log_dropped;  // entries lost to a full log
  logic                            log_pop;  // strobe from the host

  modport host(
      input afe_rail, afe, comp, phm, atr, prot, tlm, wrap, stage_fault, log_valid, log_head,
      log_count, log_dropped,
      output log_pop
  );
  modport afe_out(output afe_rail, afe);
  modport comp_out(output comp);
  modport phm_out(output phm);
  modport atr_out(output atr);
  modport prot_out(
      output prot, stage_fault, log_valid, log_head, log_count, log_dropped,
      input log_pop
  );
  modport tlm_out(output tlm);
  modport dpwm_out(output wrap);
endinterface
