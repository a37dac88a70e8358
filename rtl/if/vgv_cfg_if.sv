// Active configuration and commands from the register file to every unit.
interface vgv_cfg_if;
  import vgv_pkg::*;

  // SHADOWED PER RAIL
  pwm_cfg_t [NUM_RAILS-1:0]       pwm;
  ref_cfg_t [NUM_RAILS-1:0]       refc;
  afe_rail_cfg_t [NUM_RAILS-1:0]  afe_rail;
  comp_cfg_t [NUM_RAILS-1:0]      comp;
  phm_cfg_t [NUM_RAILS-1:0]       phm;
  atr_cfg_t [NUM_RAILS-1:0]       atr;
  prot_cfg_t [NUM_RAILS-1:0]      prot;

  // COEFFICIENT BANKS
  coef_bank_t [NUM_RAILS-1:0][1:0] bank;
  logic [NUM_RAILS-1:0]            bank_sel;  // active bank, flips at the wrap

  // GLOBAL, ACT AT ONCE
  phase_cfg_t [NUM_PHASES-1:0] phase;
  afe_glb_cfg_t                afe;
  bal_cfg_t                    bal;
  prot_glb_cfg_t               prot_glb;
  tlm_cfg_t                    tlm;

  // COMMANDS
  logic [NUM_RAILS-1:0] rail_enable;  // level
  logic [NUM_RAILS-1:0] target_valid;  // strobe
  dac_t [NUM_RAILS-1:0] target;
  logic [NUM_RAILS-1:0] fault_clear;  // strobe
  logic                 tlm_clear;  // strobe, peaks, valleys and energy

  modport host(
      output pwm, refc, afe_rail, comp, phm, atr, prot, bank, bank_sel, phase, afe, bal, prot_glb,
      tlm, rail_enable, target_valid, target, fault_clear, tlm_clear
  );
  modport unit(
      input pwm, refc, afe_rail, comp, phm, atr, prot, bank, bank_sel, phase, afe, bal, prot_glb,
      tlm, rail_enable, target_valid, target, fault_clear, tlm_clear
  );
endinterface
