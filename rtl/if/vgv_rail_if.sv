// Rail sequence state and reference, owned by the reference unit.
interface vgv_rail_if;
  import vgv_pkg::*;

  rail_state_e [NUM_RAILS-1:0] state;
  logic [NUM_RAILS-1:0]        run;  // phases of the rail may switch
  logic [NUM_RAILS-1:0]        ss_done;  // soft start complete, transient engine armed
  logic [NUM_RAILS-1:0]        ramp_busy;
  logic [NUM_RAILS-1:0]        settled;  // strobe when a ramp reaches its target
  dac_t [NUM_RAILS-1:0]        dac;  // code at the DAC port
  dac_t [NUM_RAILS-1:0]        vref;  // reference before the load line
  logic [NUM_RAILS-1:0]        start;  // strobe, start preload of the compensator
  duty_t [NUM_RAILS-1:0]       start_duty;  // Vout / Vin when the rail started
  logic [NUM_RAILS-1:0]        hold;  // integrator hold after soft start
  logic [NUM_RAILS-1:0]        event_preload;  // forced-CCM duty asked at an event in light load
  logic [NUM_RAILS-1:0]        fall_hold;  // falling ramp paused in regulate, until it ends

  modport ref_out(output state, run, ss_done, ramp_busy, settled, dac, vref, start, start_duty,
                  hold, event_preload, fall_hold);
  modport sink(
      input state, run, ss_done, ramp_busy, settled, dac, vref, start, start_duty, hold, fall_hold
  );
  modport comp_sink(
      input state, run, ss_done, ramp_busy, settled, dac, vref, start, start_duty, hold,
      event_preload
  );
endinterface
