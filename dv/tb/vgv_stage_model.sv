module vgv_stage_model
  import vgv_pkg::*;
  import vgv_tb_pkg::*;
(
    input  logic        clk,
    input  real         phase_current[NUM_PHASES],
    output phase_mask_t stage_fault
);

  // KNOBS
  real limit_amps[NUM_PHASES] = '{default: 0.0};  // stage current limit, 0 disables it
  int flag_delay_ps = 1100;  // flags move this long after the clock edge

  // STATE
  phase_mask_t forced = '0;
  phase_mask_t limit_hit = '0;
  longint flag_count[NUM_PHASES] = '{default: 0};

  initial stage_fault = '0;

  // Flags change between clock edges, as an asynchronous pin does.
  always @(posedge clk) begin
    automatic phase_mask_t next_flags;
    for (int p = 0; p < NUM_PHASES; p++)
    limit_hit[p] = (limit_amps[p] > 0.0) && (phase_current[p] > limit_amps[p]);
    next_flags = forced | limit_hit;
    for (int p = 0; p < NUM_PHASES; p++) if (next_flags[p] && !stage_fault[p]) flag_count[p]++;
    #(flag_delay_ps * 1ps);
    stage_fault = next_flags;
  end

  // FAULT INJECTION
  task automatic set_fault(int phase, bit level);
    forced[phase] = level;
  endtask

  task automatic pulse_fault(int phase, int cycles);
    forced[phase] = 1'b1;
    repeat (cycles) @(posedge clk);
    forced[phase] = 1'b0;
  endtask

endmodule
