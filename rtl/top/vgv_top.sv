// Two-rail, sixteen-phase digital voltage-regulator controller.
module vgv_top
  import vgv_pkg::*;
#(
    parameter bit RAIL1_EN = 1'b1,
    parameter bit ATR_EN = 1'b1,
    parameter bit LIGHT_LOAD_EN = 1'b1,
    parameter bit I2C_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // REFERENCE DAC AND ERROR ADC, PER RAIL
    output dac_t [NUM_RAILS-1:0] dac_code,
    input  logic [NUM_RAILS-1:0] err_valid,
    input  err_t [NUM_RAILS-1:0] err_data,

    // CURRENT ADC
    output logic                   iadc_req_valid,
    input  logic                   iadc_req_ready,
    output logic [PHASE_IDX_W-1:0] iadc_req_chan,
    input  logic                   iadc_rsp_valid,
    input  logic [PHASE_IDX_W-1:0] iadc_rsp_chan,
    input  iadc_t                  iadc_rsp_data,

    // VIN AND TEMPERATURE ADC
    output logic vt_req_valid,
    input  logic vt_req_ready,
    output logic vt_req_chan,
    input  logic vt_rsp_valid,
    input  logic vt_rsp_chan,
    input  vt_t  vt_rsp_data,

    // POWER STAGES
    output pwm_cmd_e [NUM_PHASES-1:0] pwm_cmd,
    output fine_t [NUM_PHASES-1:0]    pwm_fine,
    input  phase_mask_t               stage_fault,

    // APB4
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [11:0] paddr,
    input  logic [31:0] pwdata,
    input  logic [3:0]  pstrb,
    input  logic [2:0]  pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // I2C TARGET
    input  logic scl,
    input  logic sda_in,
    output logic sda_oe,

    // FAST-VID PORT
    input  logic fvid_clk,
    input  logic fvid_data_in,
    output logic fvid_data_oe,
    output logic fvid_alert_oe,

    // STATUS PINS
    output logic [NUM_RAILS-1:0] pgood,
    output logic                 alert_oe
);

endmodule
