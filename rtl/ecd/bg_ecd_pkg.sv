// Types shared by the parts of bg_ecd
package bg_ecd_pkg;

  import bg_pkg::*;

  localparam int unsigned EcdDotW = 52;
  localparam int unsigned EcdQuoW = 16;
  localparam int unsigned EcdFracW = 18;
  localparam int unsigned EcdLogW = 6;
  localparam int unsigned EcdGroups = 4;
  localparam int unsigned EcdShiftMax = 3;

  // Notch correction: the share NS in 1/32 times the loop weight NW' in 1/16 is in 2^-9, and the
  // group delay sign-extended by one bit keeps the products and their sum exact
  localparam int unsigned EcdShareW = 7;
  localparam int unsigned EcdLoopWeightW = 5;
  localparam int unsigned EcdShareWeightW = EcdShareW + EcdLoopWeightW;
  localparam int unsigned EcdShareShift = 9;
  localparam int unsigned EcdLagW = 33;
  localparam int unsigned EcdLagProdW = EcdLagW + EcdShareWeightW;
  localparam int unsigned EcdLagSumW = EcdLagProdW + 1;
  localparam int unsigned EcdNotchW = 36;

  // ECD_EXP shadow word
  typedef struct packed {
    logic signed [EcdShareW-1:0] share;
    logic                        snr_gate;
    logic signed [7:0]           snr_min;
    logic signed [15:0]          expected;
  } ecd_exp_t;

  // Header fields kept for the group pipeline
  typedef struct packed {
    logic [BG_SLOT_W-1:0]        slot;
    logic [BG_SEQ_W-1:0]         seq;
    logic                        parity;
    logic                        start;
    logic                        coast;
    logic [BG_PULSE_W:0]         measured;
    logic [BG_PULSE_W:0]         blanked;
    logic [BG_PULSE_W:0]         lost;
    logic                        cancelled;
    logic                        late;
    logic [15:0]                 g_n;
    logic [BG_FRAC_W-1:0]        g_frac;
    logic [31:0]                 sec;
    logic [BG_NS_W-1:0]          ns;
    logic signed [31:0]          phase_err;
    logic signed [BG_TRIM_W-1:0] phase_step;
    logic signed [BG_TRIM_W-1:0] rate;
    logic signed [15:0]          snr;
    logic                        lock;
    bg_notch_dly_t               notch;
    logic                        adaptive;
    logic                        fallback;
    logic                        sig_switch;
    logic signed [15:0]          switch_phase;
  } ecd_hdr_t;

  // Dot products of one group
  typedef struct packed {
    logic signed [EcdDotW-1:0] a;
    logic signed [EcdDotW-1:0] b;
  } ecd_dot_t;

  // Divider tag: sign of b and the size of a
  typedef struct packed {
    logic               b_neg;
    logic               a_pos;
    logic [EcdLogW-1:0] a_log;
  } ecd_tag_t;

  // Second divider tag: the first pass's shift in delay points and the second fit's tag
  typedef struct packed {
    logic signed [2:0] shift;
    ecd_tag_t          fit;
  } ecd_ftag_t;

  // Second divider result handed to the group pipeline
  typedef struct packed {
    logic [EcdQuoW-1:0] quo;
    logic               fail;
    ecd_tag_t           tag;
    logic signed [2:0]  shift;
  } ecd_fit_t;

  // Group record, beat 3 first
  typedef struct packed {
    logic [15:0]        g_n;
    logic signed [15:0] snr;
    logic [2:0]         pad3;
    logic [4:0]         measured;
    logic [7:0]         cycle;
    logic signed [15:0] ecd;
    logic signed [31:0] etoa;
    logic signed [31:0] ctoa;
    logic [31:0]        sec;
    logic [31:0]        ns;
    logic [2:0]         pad2;
    logic [4:0]         lost;
    logic [2:0]         pad1;
    logic [4:0]         blanked;
    bg_rec_flags_t      flags;
    logic [15:0]        seq;
    logic [1:0]         pad0;
    logic               parity;
    logic [4:0]         slot;
    logic [7:0]         kind;
  } ecd_rec_t;

  // Per-slot filter state
  typedef struct packed {
    logic signed [25:0] filt;
    logic [8:0]         count;
    logic [7:0]         cycle;
    logic               snr_valid;
  } ecd_state_t;

  // Position of the leading one of a dot product's magnitude, for the divider's operand scaling
  function automatic logic [EcdLogW-1:0] log2_floor(logic [EcdDotW-2:0] value);
    logic [EcdLogW-1:0] result;
    result = '0;
    for (int i = 0; i < EcdDotW - 1; i++) begin
      if (value[i]) begin
        result = EcdLogW'(i);
      end
    end
    return result;
  endfunction

endpackage
