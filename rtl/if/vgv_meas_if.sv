// Trimmed phase currents, rail sums, Vin and temperature.
interface vgv_meas_if;
  import vgv_pkg::*;

  phase_mask_t                  phase_valid;  // strobe per phase result
  cur_t [NUM_PHASES-1:0]        phase_cur;  // held between results
  logic [NUM_RAILS-1:0]         rail_valid;  // strobe per updated sum
  cur_sum_t [NUM_RAILS-1:0]     rail_cur;  // sum over the rail's active phases
  logic                         vin_valid;
  vt_t                          vin;  // 10 mV
  logic                         temp_valid;
  logic signed [VT_W-1:0]       temp;  // 0.125 degC

  modport afe(output phase_valid, phase_cur, rail_valid, rail_cur, vin_valid, vin, temp_valid, temp);
  modport sink(input phase_valid, phase_cur, rail_valid, rail_cur, vin_valid, vin, temp_valid, temp);
endinterface
