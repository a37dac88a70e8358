// Output stage: dead time, enables and protection override per phase.
module vgv_gate
  import vgv_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
           vgv_pwm_if.sink                   pwm_if,
           vgv_safe_if.sink                  safe_if,
           vgv_cfg_if.unit                   cfg_if,
    output pwm_cmd_e        [NUM_PHASES-1:0] pwm_cmd,
    output fine_t           [NUM_PHASES-1:0] pwm_fine
);

  for (genvar k = 0; k < NUM_PHASES; k++) begin : g_phase
    logic rail;

    assign rail = cfg_if.phase[k].rail;

    vgv_gate_phase u_phase (
        .clk      (clk),
        .rst_n    (rst_n),
        .req      (pwm_if.state[k]),
        .req_fine (pwm_if.fine[k]),
        .lead     (pwm_if.lead[k]),
        .forced   (pwm_if.forced[k]),
        .skipped  (pwm_if.skipped[k]),
        .fall_low (pwm_if.fall_low[k]),
        .active   (pwm_if.active[k]),
        .safe     (safe_if.safe[k]),
        .safe_low (safe_if.safe_low[k]),
        .cut      (safe_if.cut[k]),
        .enable   (cfg_if.phase[k].enable),
        .dead_rise(cfg_if.pwm[rail].dead_rise),
        .dead_fall(cfg_if.pwm[rail].dead_fall),
        .cmd_q    (pwm_cmd[k]),
        .fine_q   (pwm_fine[k])
    );
  end

endmodule
