// Shared sizes, number formats and configuration records of the controller.
package vgv_pkg;

  // SIZES
  localparam int unsigned NUM_RAILS = 2;
  localparam int unsigned NUM_PHASES = 16;
  localparam int unsigned RAIL_IDX_W = 1;
  localparam int unsigned PHASE_IDX_W = 4;
  localparam int unsigned PHASE_CNT_W = 5;

  // CLOCK AND SAMPLING
  localparam int unsigned SAMPLE_DIV = 8;  // error samples and ramp updates

  // NUMBER FORMATS
  localparam int unsigned ERR_W = 9;  // error sample, 1 mV, signed
  localparam int unsigned DAC_W = 12;  // reference DAC, 0.5 mV
  localparam int unsigned REF_FRAC_W = 16;  // ramp fraction below the DAC LSB
  localparam int unsigned REF_W = DAC_W + REF_FRAC_W;
  localparam int unsigned IADC_W = 10;  // raw current-ADC code
  localparam int unsigned CUR_W = 12;  // trimmed phase current, 0.125 A, signed
  localparam int unsigned CUR_SUM_W = 16;  // rail current sum, 0.125 A, signed
  localparam int unsigned VT_W = 12;  // Vin and temperature codes
  localparam int unsigned COARSE_W = 11;  // clock cycles
  localparam int unsigned FINE_W = 5;  // 1/32 cycle
  localparam int unsigned TIME_W = COARSE_W + FINE_W;  // {coarse, fine}
  localparam int unsigned COEF_W = 18;
  localparam int unsigned DUTY_W = 16;  // unsigned duty, 2^-16 of the period
  localparam int unsigned DT_W = 8;  // dead time, fine steps
  localparam int unsigned TRIM_W = 12;  // balance trim, fine steps, signed
  localparam int unsigned RECIP_P_W = 13;  // floor(2^20 / period)
  localparam int unsigned SCALE_W = 11;  // current scale, 2^-10, at most 1.0

  // PERIOD RANGE (2 MHz down to 300 kHz)
  localparam int unsigned PERIOD_MIN = 160;
  localparam int unsigned PERIOD_MAX = 1067;
  localparam int unsigned DEAD_TIME_MIN = 32;

  // PHASE MANAGER AND BALANCE
  localparam int unsigned PHM_FILTER_SHIFT = 2;  // rail current filter, periods
  localparam int unsigned BAL_ROUND = 256;  // cycles between balance rounds
  localparam int unsigned BAL_LATENCY = 72;  // snapshot to new trims at the output
  localparam int unsigned BAL_OFFSET_SHIFT = 4;  // on-time offset filter, 2^4 rounds

  // ceil(2^19 / N); with rounding at bit 18 this gives round(k P / N) exactly
  // for every period and count in range, halves rounded up.
  localparam int unsigned PHASE_RECIP_SHIFT = 19;
  localparam int unsigned PHASE_RECIP_W = PHASE_RECIP_SHIFT + 1;
  localparam logic [PHASE_RECIP_W-1:0] PHASE_RECIP[NUM_PHASES+1] = '{
      20'd0,
      20'd524288,
      20'd262144,
      20'd174763,
      20'd131072,
      20'd104858,
      20'd87382,
      20'd74899,
      20'd65536,
      20'd58255,
      20'd52429,
      20'd47663,
      20'd43691,
      20'd40330,
      20'd37450,
      20'd34953,
      20'd32768
  };

  // RAMP
  // One slew code (1 mV/us) moves the reference 0.05 DAC LSB per update,
  // which is 3276.8 units of 2^-16 LSB; the step is rounded to 3277.
  localparam int unsigned SLEW_UNIT = 3277;
  localparam int unsigned SLEW_MIN = 1;
  localparam int unsigned SLEW_MAX = 50;

  typedef logic signed [ERR_W-1:0] err_t;
  typedef logic [DAC_W-1:0] dac_t;
  typedef logic [REF_W-1:0] ref_t;
  typedef logic [IADC_W-1:0] iadc_t;
  typedef logic signed [CUR_W-1:0] cur_t;
  typedef logic signed [CUR_SUM_W-1:0] cur_sum_t;
  typedef logic [VT_W-1:0] vt_t;
  typedef logic [COARSE_W-1:0] coarse_t;
  typedef logic [FINE_W-1:0] fine_t;
  typedef logic [TIME_W-1:0] time_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic [DUTY_W-1:0] duty_t;
  typedef logic [DT_W-1:0] dead_t;
  typedef logic signed [TRIM_W-1:0] trim_t;
  typedef logic [RECIP_P_W-1:0] recip_p_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [NUM_PHASES-1:0] phase_mask_t;
  typedef logic [PHASE_IDX_W-1:0] phase_idx_t;
  typedef logic [PHASE_CNT_W-1:0] phase_cnt_t;
  typedef logic [NUM_RAILS-1:0] rail_mask_t;

  // PWM COMMAND AT THE PINS
  typedef enum logic [1:0] {
    PWM_TRI  = 2'b00,
    PWM_LOW  = 2'b01,
    PWM_HIGH = 2'b10
  } pwm_cmd_e;

  // VIN AND TEMPERATURE CHANNEL
  typedef enum logic {
    VT_CHAN_VIN  = 1'b0,
    VT_CHAN_TEMP = 1'b1
  } vt_chan_e;

  // RAIL SEQUENCE STATE
  typedef enum logic [2:0] {
    RAIL_OFF       = 3'd0,
    RAIL_WAIT      = 3'd1,  // waiting for rail 0 power-good plus delay
    RAIL_SOFTSTART = 3'd2,
    RAIL_REGULATE  = 3'd3,
    RAIL_STOP      = 3'd4,  // ordered shutdown
    RAIL_FAULT     = 3'd5   // held off by protection
  } rail_state_e;

  // FAULT CAUSES
  typedef enum logic [3:0] {
    FAULT_NONE  = 4'd0,
    FAULT_CBC   = 4'd1,  // stage flag held for the programmed cycle count
    FAULT_OCP   = 4'd2,  // averaged per-phase current
    FAULT_TOCP  = 4'd3,  // total rail current
    FAULT_OVP   = 4'd4,
    FAULT_UVP   = 4'd5,
    FAULT_OTP   = 4'd6,
    FAULT_UVLO  = 4'd7,
    FAULT_SENSE = 4'd8   // consecutive stale windows
  } fault_e;

  // ---------------------------------------------------------------------
  // CONFIGURATION RECORDS
  // Per-rail records are shadowed in the register file and become active
  // at the rail's wrap after a commit. Global records act at once.
  // ---------------------------------------------------------------------

  // Modulator timing per rail
  typedef struct packed {
    coarse_t    period;  // 160 to 1067 cycles
    logic [7:0] min_on;  // cycles high at the pins
    logic [7:0] min_off;  // cycles not high at the pins
    dead_t      dead_rise;  // fine steps before high side on, at least 32
    dead_t      dead_fall;  // fine steps before low side on, at least 32
    logic [7:0] max_duty;  // 1/256 of the period
  } pwm_cfg_t;

  // Reference, soft start and load line per rail
  typedef struct packed {
    dac_t        boot_target;
    logic [5:0]  slew;  // mV/us, 1 to 50
    logic [5:0]  ss_slew;  // soft-start mV/us, 1 to 50
    logic [9:0]  r_ll;  // droop code = r_ll * I / 1024 (I in 0.125 A)
    logic [3:0]  ll_filter;  // load-line current filter shift
    logic        seq_after;  // rail 1 waits for rail 0 power-good
    logic [15:0] seq_delay;  // units of 256 cycles
    logic [3:0]  ss_taper;  // soft-start taper shift, 0 for the plain ramp
    logic [3:0]  vid_taper;  // regulate taper shift, 0 for the plain ramp
  } ref_cfg_t;

  // Sense front end per rail
  typedef struct packed {
    logic signed [7:0] err_offset;  // mV added to every sample
    logic [7:0]        stale_window;  // cycles, at least 8
    logic [7:0]        sense_count;  // stale windows to a sense fault
  } afe_rail_cfg_t;

  // Compensator limits per rail (shadowed); coefficients sit in banks
  typedef struct packed {
    logic signed [15:0] int_hi;  // integrator bound, duty 2^-14
    logic signed [15:0] int_lo;
  } comp_cfg_t;

  typedef struct packed {
    coef_t ki;  // duty 2^-24 per mV
    coef_t b0;  // duty 2^-24 per mV
    coef_t b1;  // duty 2^-24 per mV
    coef_t a1;  // 2^-16
    coef_t a2;  // 2^-16
  } coef_bank_t;

  // Phase manager and light load per rail
  typedef struct packed {
    logic        auto_en;  // add and drop against current
    phase_cnt_t  n_max;  // phase count when auto is off, ceiling when on
    phase_cnt_t  n_min;
    logic [11:0] add_level;  // per-phase current, 0.125 A
    logic [11:0] drop_level;  // per-phase current, 0.125 A, below add
    logic [7:0]  dwell;  // switching periods
    logic        light_en;
    logic [11:0] light_entry;  // rail current, 0.125 A
    logic [11:0] light_exit;
    logic [7:0]  de_ratio;  // low interval over on-time, 2^-3
  } phm_cfg_t;

  // Transient engine per rail
  typedef struct packed {
    logic        enable;
    logic [7:0]  ins_level;  // mV, error above it forces on
    logic [7:0]  ins_slope;  // mV per sample
    logic [7:0]  unl_level;  // mV, error below its negative blanks
    logic [7:0]  unl_slope;
    logic [7:0]  exit_band;  // mV
    logic [11:0] max_time;  // cycles
    logic [11:0] lockout;  // cycles
    logic        blank_low;  // low side on while blanked
  } atr_cfg_t;

  // Power-good qualification
  localparam int unsigned PGOOD_DELAY_W = 12;
  localparam int unsigned PGOOD_FILTER_W = 12;

  // Protection per rail
  typedef struct packed {
    dac_t        ovp_level;  // absolute, 0.5 mV
    dac_t        uvp_level;  // absolute, 0.5 mV
    logic [11:0] ocp_level;  // averaged per-phase, 0.125 A
    logic [15:0] tocp_level;  // rail total, 0.125 A
    logic [7:0]  cbc_count;  // consecutive periods with a stage flag
    logic        latch_off;  // 1 latch, 0 hiccup
    logic [3:0]  retries;  // hiccup retries before latch-off, 0 endless
    logic [15:0] hiccup_time;  // units of 256 cycles
    logic        ovp_low;  // OVP safe state is low side on
    logic [7:0]  pgood_band;  // mV
    logic [PGOOD_DELAY_W-1:0] pgood_delay;  // assertion delay, units of 256 cycles
    logic [PGOOD_FILTER_W-1:0] pgood_filter;  // out-of-band samples tolerated
  } prot_cfg_t;

  // Global protection
  typedef struct packed {
    vt_t otp_level;  // temperature code
    vt_t otp_clear;
    vt_t uvlo_on;  // Vin code to start
    vt_t uvlo_off;  // Vin code to stop
  } prot_glb_cfg_t;

  // Per-phase assignment and trims
  typedef struct packed {
    logic              enable;
    logic              rail;
    logic signed [9:0] iadc_offset;  // ADC codes
    logic [11:0]       iadc_gain;  // 2^-10
    logic [7:0]        bal_weight;  // 2^-7
    logic [9:0]        bal_gain;  // 2^-9
  } phase_cfg_t;

  // Balance, global
  typedef struct packed {
    logic        enable;
    logic [3:0]  gain_shift;
    trim_t       trim_limit;  // fine steps, magnitude
    vt_t         temp_knee;
    logic [7:0]  derate_slope;  // weight 2^-7 per temperature code above the knee, 2^-4
  } bal_cfg_t;

  // Sense polling, global
  typedef struct packed {
    logic [15:0] vt_interval;  // cycles between polls
    logic [11:0] vin_gain;  // 2^-10
    logic signed [9:0] vin_offset;
    logic signed [9:0] temp_offset;
  } afe_glb_cfg_t;

  // Telemetry, global
  typedef struct packed {
    logic [3:0] vout_shift;  // window 2^n samples
    logic [3:0] iout_shift;
    logic [3:0] pout_shift;
  } tlm_cfg_t;

  // ---------------------------------------------------------------------
  // RESET VALUES
  // ---------------------------------------------------------------------
  localparam pwm_cfg_t PWM_CFG_RESET = '{
      period: 11'd640,
      min_on: 8'd4,
      min_off: 8'd4,
      dead_rise: 8'd32,
      dead_fall: 8'd32,
      max_duty: 8'd192
  };

  localparam ref_cfg_t REF_CFG_RESET = '{
      boot_target: 12'd1600,
      slew: 6'd10,
      ss_slew: 6'd5,
      r_ll: 10'd0,
      ll_filter: 4'd3,
      seq_after: 1'b0,
      seq_delay: 16'd0,
      ss_taper: 4'd8,
      vid_taper: 4'd0
  };

  localparam afe_rail_cfg_t AFE_RAIL_CFG_RESET = '{
      err_offset: 8'sd0,
      stale_window: 8'd12,
      sense_count: 8'd8
  };

  // ---------------------------------------------------------------------
  // STATUS RECORDS
  // ---------------------------------------------------------------------

  typedef struct packed {
    logic [15:0] stale_count;  // stale windows seen
    logic [15:0] drop_count;  // samples closer than 8 cycles, dropped
  } afe_rail_stat_t;

  typedef struct packed {
    logic [15:0] tag_mismatch;  // current results with an unexpected channel
    logic [15:0] req_drop;  // requests not served by the trailing edge
    logic [15:0] late_count;  // results of requests accepted after the pulse
  } afe_stat_t;

  typedef struct packed {
    logic             clamp_hi;  // last on-time clamped at its maximum
    logic             clamp_lo;  // last on-time clamped at zero or skipped
    logic             int_bound;  // integrator at a bound
    duty_t            duty;  // last duty
  } comp_stat_t;

  typedef struct packed {
    phase_cnt_t count;  // active phases
    logic       light;  // light-load mode
    logic [7:0] add_events;
    logic [7:0] drop_events;
  } phm_stat_t;

  typedef struct packed {
    logic [7:0] ins_events;
    logic [7:0] unl_events;
  } atr_stat_t;

  typedef struct packed {
    fault_e      cause;  // first fault of the present shutdown
    logic        latched;
    logic [3:0]  retry_count;
    logic [8:0]  flags;  // sticky, bit k-1 for fault_e value k, bit 8 spare
  } prot_rail_stat_t;

  typedef struct packed {
    logic [15:0] vout;  // averaged, 0.5 mV
    logic [15:0] iout;  // averaged, 0.125 A
    logic [23:0] pout;  // averaged, 1 mW
    logic [15:0] vout_peak;
    logic [15:0] vout_valley;
    logic [15:0] iout_peak;
    logic [15:0] iout_valley;
    logic [23:0] pout_peak;
    logic [23:0] pout_valley;
    logic [47:0] energy;  // 102.4 nJ
  } tlm_rail_stat_t;

  // FAULT LOG
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOG_COUNT_W = 5;  // 0 to LOG_DEPTH entries
  localparam int unsigned LOG_TIME_W = 48;  // time stamp, cycles
  localparam int unsigned LOG_W = 64;

  typedef logic [LOG_COUNT_W-1:0] log_count_t;

  typedef struct packed {
    logic [LOG_TIME_W-1:0] time_stamp;
    logic [6:0]            reserved;
    logic                  rail;
    phase_idx_t            phase;
    fault_e                cause;
  } log_entry_t;

  // Register-file commit timing: a commit or swap written fewer than this
  // many cycles before a wrap waits for the next one.
  localparam int unsigned COMMIT_SETUP = 8;

  // SERIAL HOST PORTS
  localparam int unsigned I2C_FILTER_CYCLES = 16;  // 50 ns glitch filter
  localparam int unsigned I2C_SDA_DELAY = 4;  // target hold time behind scl
  localparam int unsigned I2C_TIMEOUT_UNIT_W = 8;  // bus timeout counted in 256 cycles
  localparam int unsigned FVID_FILTER_CYCLES = 3;  // 6.25 ns removed, 9.4 ns passed

  typedef enum logic [3:0] {
    FVID_SET_TARGET      = 4'h1,
    FVID_SET_TARGET_FAST = 4'h2,
    FVID_SET_POWER       = 4'h3,
    FVID_READ_STATUS     = 4'h4,
    FVID_READ_TELEMETRY  = 4'h5,
    FVID_CLEAR_ALERT     = 4'h6
  } fvid_cmd_e;

  typedef enum logic [1:0] {
    FVID_ACK    = 2'b00,
    FVID_NACK   = 2'b01,
    FVID_REJECT = 2'b10
  } fvid_code_e;

  localparam int unsigned FVID_PAYLOAD_W = 16;
  localparam int unsigned FVID_REQUEST_EDGES = 24;  // start, rail, command, payload, parity
  localparam int unsigned FVID_FRAME_EDGES = 44;

endpackage
