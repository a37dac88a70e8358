// Widths shared by the telemetry unit.
package vgv_tlm_pkg;
  import vgv_pkg::*;

  localparam int unsigned PRODUCT_W = DAC_W + CUR_SUM_W;  // 62.5 uW
  localparam int unsigned POUT_DROP = 4;  // product to 1 mW
  localparam int unsigned POUT_W = PRODUCT_W - POUT_DROP;
  localparam int unsigned ENERGY_FRAC = 16;  // count bits below the visible LSB
  localparam int unsigned ENERGY_W = 64 - ENERGY_FRAC;
  localparam int unsigned SLOT_W = 3;  // multiplier slots, rail r at slot 4 r
  localparam int unsigned SHIFT_W = 4;  // window shift fields of TLM_CFG
  localparam int unsigned SHIFT_MAX = (1 << SHIFT_W) - 1;  // longest window, 2^15 readings

  typedef logic signed [PRODUCT_W-1:0] product_t;

endpackage
