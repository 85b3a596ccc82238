// Types shared by the parts of the notch bank
package bg_notch_pkg;

  localparam int unsigned NOTCHES = 8;
  // Issue slots of a pass: the loops' lane reads one notch per slot, the E lane every other slot
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned STATE_W = 32;
  localparam int unsigned M_W = 34;
  localparam int unsigned Q_W = 32;
  localparam int unsigned FREQ_W = 32;
  localparam int unsigned COS_W = 16;
  localparam logic [15:0] FREQ_LO = 16'd256;
  localparam logic [15:0] FREQ_HI = 16'd32512;
  // eLoran band kept free of adapting notches: 90 and 110 kHz at 1 MSPS, split at 100 kHz
  localparam logic [15:0] BAND_LO = 16'd5898;
  localparam logic [15:0] BAND_HI = 16'd7209;
  localparam logic [15:0] BAND_SPLIT = 16'd6554;
  // Guard band per width, inside which the delay report would not describe the pulse: a notch of
  // width w runs at or below GUARD_LO[w] or at or above GUARD_HI[w]
  localparam int unsigned WIDTHS = 8;
  localparam int unsigned WIDTH_W = $clog2(WIDTHS);
  // Frequency word F >> 16 and the fraction below it
  localparam int unsigned THETA_W = 16;
  localparam int unsigned FRAC_W = FREQ_W - THETA_W;
  localparam logic [WIDTHS-1:0][THETA_W-1:0] GUARD_LO = {
    16'd6105, 16'd6080, 16'd6034, 16'd5923, 16'd5740, 16'd5376, 16'd4763, 16'd3856
  };
  localparam logic [WIDTHS-1:0][THETA_W-1:0] GUARD_HI = {
    16'd7002, 16'd7026, 16'd7071, 16'd7182, 16'd7366, 16'd7729, 16'd8337, 16'd9208
  };
  localparam int unsigned PUBLISH_DELAY = 4096;

  // Sign of a gradient, -1, 0 or 1
  typedef logic signed [1:0] grad_t;
  // Gradient product e * a of one notch, and the link mode's sum of three of them
  localparam int unsigned PROD_W = 32;
  localparam int unsigned VOTE_W = 33;

  // One notch of the register snapshot
  typedef struct packed {
    logic        en;
    logic        frz;
    logic [2:0]  width;
    logic [7:0]  depth;
    logic [15:0] init;
    logic [3:0]  step;
  } cfg_t;

  // Controls kept with the state for the next sample
  typedef struct packed {
    logic       en;
    logic       frz;
    logic [2:0] width;
    logic [3:0] step;
  } ctrl_t;

  // Section state between samples, with the terms prepared for the next one
  typedef struct packed {
    logic signed [STATE_W-1:0] s1;
    logic signed [STATE_W-1:0] s2;
    logic [FREQ_W-1:0]         freq;
    logic signed [M_W-1:0]     m;
    logic signed [Q_W-1:0]     q;
    logic signed [Q_W-1:0]     t;
    ctrl_t                     ctrl;
  } state_t;

  // Coefficients of one notch for the delay report
  typedef struct packed {
    logic                    en;
    logic signed [COS_W-1:0] c;
    logic [2:0]              width;
    logic [7:0]              depth;
  } coef_t;

  function automatic logic [15:0] clamp_init(logic [15:0] value);
    if (value < FREQ_LO) return FREQ_LO;
    if (value > FREQ_HI) return FREQ_HI;
    return value;
  endfunction

  // Initial frequency clamped into range and held out of the guard band of its width
  function automatic logic [THETA_W-1:0] guard_init(logic [THETA_W-1:0] value,
                                                    logic [WIDTH_W-1:0] width);
    logic [THETA_W-1:0] clamped;
    clamped = clamp_init(value);
    if (clamped < BAND_SPLIT) return (clamped > GUARD_LO[width]) ? GUARD_LO[width] : clamped;
    return (clamped < GUARD_HI[width]) ? GUARD_HI[width] : clamped;
  endfunction

endpackage
