// Shared types of burgundy-eloran: configuration, widths and every stream between units
package bg_pkg;

  // Every unit imports the package, and no unit uses all of its constants
  /* verilator lint_off UNUSEDPARAM */

  // Build configuration
  typedef struct packed {
    logic        notch_en;
    logic        cancel_en;
    logic        ppm_en;
    logic        e_en;
    logic [6:0]  num_slots;
    logic [17:0] fold_depth;
    logic [6:0]  axi_addr_w;
  } bg_cfg_t;

  localparam bg_cfg_t BG_CFG_DEFAULT = '{
      notch_en: 1'b1,
      cancel_en: 1'b1,
      ppm_en: 1'b1,
      e_en: 1'b1,
      num_slots: 7'd32,
      fold_depth: 18'd16384,
      axi_addr_w: 7'd40
  };

  localparam bg_cfg_t BG_CFG_REDUCED = '{
      notch_en: 1'b0,
      cancel_en: 1'b0,
      ppm_en: 1'b0,
      e_en: 1'b0,
      num_slots: 7'd32,
      fold_depth: 18'd16384,
      axi_addr_w: 7'd40
  };

  localparam bg_cfg_t BG_CFG_PNR = '{
      notch_en: 1'b1,
      cancel_en: 1'b1,
      ppm_en: 1'b1,
      e_en: 1'b1,
      num_slots: 7'd32,
      fold_depth: 18'd1024,
      axi_addr_w: 7'd40
  };

  // Build chosen at compile time: the reduced build leaves out the notch bank, canceller, PPM and
  // the E channel with its nulling, and the layout build folds the acquisition over 1,024 samples
  // to keep its RAM within reach
`ifdef BG_BUILD_REDUCED
  localparam bg_cfg_t BG_CFG_BUILD = BG_CFG_REDUCED;
`elsif BG_BUILD_PNR
  localparam bg_cfg_t BG_CFG_BUILD = BG_CFG_PNR;
`else
  localparam bg_cfg_t BG_CFG_BUILD = BG_CFG_DEFAULT;
`endif

  // Widths
  localparam int unsigned BG_SLOTS = 32;
  localparam int unsigned BG_SLOT_W = 5;
  localparam int unsigned BG_ADC_W = 16;
  localparam int unsigned BG_BB_W = 16;
  localparam int unsigned BG_COEF_W = 16;
  localparam int unsigned BG_ACC_W = 40;
  localparam int unsigned BG_LANES = 16;
  localparam int unsigned BG_POINTS = 16;
  localparam int unsigned BG_POINT_W = 4;
  localparam int unsigned BG_TAPS = 64;
  localparam int unsigned BG_TAP_W = 6;
  localparam int unsigned BG_PULSES = 16;
  localparam int unsigned BG_PULSE_W = 4;
  localparam int unsigned BG_SEQ_W = 16;
  localparam int unsigned BG_SAMPLE_W = 64;
  localparam int unsigned BG_FRAC_W = 32;
  localparam int unsigned BG_IDX_W = 32;
  localparam int unsigned BG_PHASE_W = 4;
  localparam int unsigned BG_SEC_W = 48;
  localparam int unsigned BG_NS_W = 32;
  localparam int unsigned BG_TFRAC_W = 16;
  localparam int unsigned BG_INC_W = 48;
  localparam int unsigned BG_DIV_W = 10;
  localparam int unsigned BG_ADC_LAT_W = 12;
  localparam int unsigned BG_STEP_W = 48;
  localparam int unsigned BG_TRIM_W = 48;
  localparam int unsigned BG_GRP_W = 32;
  localparam int unsigned BG_REC_W = 256;
  localparam int unsigned BG_SHADOW_WORDS = 16;
  localparam int unsigned BG_WORD_W = 4;
  localparam int unsigned BG_NOTCHES = 8;
  localparam int unsigned BG_LOOPS = 2;
  localparam int unsigned BG_CHANS = 3;
  localparam int unsigned BG_CHAN_W = 2;
  localparam int unsigned BG_UWGT_W = 18;
  localparam int unsigned BG_NULL_W = 16;
  localparam logic [BG_NULL_W-1:0] BG_NULL_IDENT_DIAG = 16'd16384;
  localparam int unsigned BG_NULL_BLOCK_MIN = 8;
  localparam int unsigned BG_NULL_BLOCK_MAX = 16;
  localparam int unsigned BG_POWER_W = 33;

  // Strobe divider reset value and range, the 3.125 ns time increment at reset, ns per second
  localparam int unsigned BG_DIV_RESET = 320;
  localparam int unsigned BG_DIV_MIN = 32;
  localparam int unsigned BG_DIV_MAX = 1023;
  localparam logic [BG_INC_W-1:0] BG_INC_RESET = 48'h0003_2000_0000;
  localparam int unsigned BG_NS_PER_S = 1_000_000_000;
  // Front-end group delays in 1/16 of an input sample
  localparam int unsigned BG_FE_DELAY_Q4 = 880;
  localparam int unsigned BG_FE_ACQ_DELAY_Q4 = 688;
  // Time-base latencies in cycles
  localparam int unsigned BG_TB_SAMPLE_LAT = 2;
  localparam int unsigned BG_TB_LEAD = 8;
  localparam int unsigned BG_PPS_FINE_LEAD = 2;
  localparam int unsigned BG_PPS_FINE_HOLD = 2;
  localparam int unsigned BG_MIN_SPACING = 320;
  localparam int unsigned BG_GRI_SLACK = 2000;

  // Time of day
  typedef struct packed {
    logic [BG_SEC_W-1:0]   sec;
    logic [BG_NS_W-1:0]    ns;
    logic [BG_TFRAC_W-1:0] frac;
  } bg_time_t;

  // Sample from bg_tbase: one per strobe, in strobe order
  typedef struct packed {
    logic [BG_SAMPLE_W-1:0] n;
    logic [BG_PHASE_W-1:0]  phase;
    logic [BG_ADC_W-1:0]    a;
    logic [BG_ADC_W-1:0]    b;
    logic [BG_ADC_W-1:0]    e;
    logic                   inserted;
    bg_time_t               ts;
  } bg_sample_t;

  // Sample index broadcast, one per sample, after the sample stream
  typedef struct packed {
    logic [BG_SAMPLE_W-1:0] n;
    bg_time_t               ts;
    logic [BG_INC_W-1:0]    inc;
  } bg_tick_t;

  // Real sample per channel (loop A, loop B, E), notch hook in both directions
  typedef struct packed {
    logic [BG_SAMPLE_W-1:0] n;
    logic [BG_PHASE_W-1:0]  phase;
    logic [BG_ADC_W-1:0]    a;
    logic [BG_ADC_W-1:0]    b;
    logic [BG_ADC_W-1:0]    e;
  } bg_real_t;

  typedef struct packed {
    logic signed [BG_BB_W-1:0] re;
    logic signed [BG_BB_W-1:0] im;
  } bg_cplx16_t;

  typedef struct packed {
    logic signed [BG_ACC_W-1:0] re;
    logic signed [BG_ACC_W-1:0] im;
  } bg_cplx40_t;

  typedef struct packed {
    logic signed [BG_GRP_W-1:0] re;
    logic signed [BG_GRP_W-1:0] im;
  } bg_cplx32_t;

  // Baseband sample of the loops and the E channel (loop2), 250 kHz (m = n/4) or 62.5 kHz
  // (m = n/16)
  typedef struct packed {
    logic [BG_SAMPLE_W-1:0] m;
    bg_cplx16_t             loop0;
    bg_cplx16_t             loop1;
    bg_cplx16_t             loop2;
  } bg_bb_t;

  // Slot time: sample index and 2^-32 sample fraction
  typedef struct packed {
    logic [BG_SAMPLE_W-1:0] n;
    logic [BG_FRAC_W-1:0]   frac;
  } bg_stime_t;

  typedef enum logic [1:0] {
    BG_JOB_WINDOW = 2'd0,
    BG_JOB_TOKEN  = 2'd1
  } bg_job_kind_e;

  // Cancel request carried by a window, filled by bg_xrate
  typedef struct packed {
    logic                 en;
    logic [BG_SLOT_W-1:0] slot;
    logic                 code_neg;
    logic signed [15:0]   offset;
    bg_cplx16_t           amp0;
    bg_cplx16_t           amp1;
    bg_cplx16_t           amp2;
  } bg_cancel_t;

  // Correlator sample feed through the canceller hook, one beat per sample and channel
  typedef struct packed {
    logic [3:0]           tag;
    logic [BG_CHAN_W-1:0] chan;
    logic [6:0]           index;
    logic                 bank;
    bg_cancel_t           cancel;
    bg_cplx16_t           s;
  } bg_corr_feed_t;

  // Job queue entry: a pulse window or a group token, in one stream
  typedef struct packed {
    bg_job_kind_e          kind;
    logic [BG_SLOT_W-1:0]  slot;
    logic [BG_SEQ_W-1:0]   seq;
    logic                  parity;
    logic                  start;
    logic [BG_PULSE_W-1:0] pulse;
    logic                  last;
    logic                  data;
    logic                  code_neg;
    logic                  blank;
    logic                  lost;
    logic                  late;
    logic [BG_IDX_W-1:0]   m0;
    logic [BG_FRAC_W-1:0]  sub;
    logic [BG_TAP_W:0]     ntaps;
    bg_cancel_t            cancel;
    bg_stime_t             g;
    bg_time_t              ts;
    logic [BG_PULSE_W:0]   npulses;
  } bg_job_t;

  typedef enum logic [1:0] {
    BG_RES_OK    = 2'd0,
    BG_RES_BLANK = 2'd1,
    BG_RES_LOST  = 2'd2,
    BG_RES_TOKEN = 2'd3
  } bg_res_e;

  // Correlator result: one beat per delay point of a window, or one beat for a token or for a
  // blank or lost window
  typedef struct packed {
    bg_job_t               job;
    bg_res_e               res;
    logic [BG_POINT_W-1:0] point;
    logic                  last;
    bg_cplx40_t            c0;
    bg_cplx40_t            c1;
    bg_cplx40_t            c2;
  } bg_corr_rsp_t;

  typedef enum logic [1:0] {
    BG_ACQ_SUM16 = 2'd0,
    BG_ACQ_SUM8  = 2'd1,
    BG_ACQ_SUM4  = 2'd2
  } bg_acq_mode_e;

  // Acquisition chunk: coefficients and sample count, then nsamp sample beats
  typedef struct packed {
    bg_acq_mode_e              mode;
    logic [BG_LANES-1:0][31:0] coef;
    logic [15:0]               nbeats;
  } bg_acq_req_t;

  typedef struct packed {
    logic [3:0][31:0] smp;
    logic             last;
  } bg_acq_smp_t;

  typedef struct packed {
    logic [3:0][79:0] sum;
    logic [2:0]       count;
    logic             last;
  } bg_acq_rsp_t;

  // Notch delay report per channel, in 2^-16 samples
  typedef struct packed {
    logic signed [31:0] phase_delay0;
    logic signed [31:0] phase_delay1;
    logic signed [31:0] phase_delay2;
    logic signed [31:0] group_delay0;
    logic signed [31:0] group_delay1;
    logic signed [31:0] group_delay2;
  } bg_notch_dly_t;

  typedef struct packed {
    logic [BG_CHANS-1:0][BG_NOTCHES-1:0][15:0] freq;
    logic [BG_CHANS-1:0][BG_NOTCHES-1:0]       limit;
    logic [BG_CHANS-1:0][BG_NOTCHES-1:0]       guard;
    logic [BG_CHANS-1:0][15:0]                 clip;
    bg_notch_dly_t                             dly;
  } bg_notch_stat_t;

  // Group result from bg_track: a header beat is repeated on each of the 16 point beats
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
    bg_stime_t                   g;
    bg_time_t                    ts;
    logic [BG_FRAC_W-1:0]        sub;
    logic signed [31:0]          phase_err;
    logic signed [BG_TRIM_W-1:0] phase_step;
    logic signed [BG_TRIM_W-1:0] rate;
    logic signed [31:0]          env_err;
    logic signed [15:0]          snr;
    logic                        lock;
    logic                        lock_chg;
    logic [BG_FRAC_W-1:0]        carrier_phase;
    bg_notch_dly_t               notch;
    logic                        adaptive;
    logic                        fallback;
    logic                        sig_switch;
    logic signed [15:0]          switch_phase;
  } bg_grp_hdr_t;

  typedef struct packed {
    bg_grp_hdr_t           hdr;
    logic [BG_POINT_W-1:0] point;
    logic                  last;
    bg_cplx32_t            c;
  } bg_grp_t;

  // Group update from bg_ecd to bg_sched
  typedef struct packed {
    logic [BG_SLOT_W-1:0]        slot;
    logic [BG_SEQ_W-1:0]         seq;
    logic signed [BG_STEP_W-1:0] phase_step;
    logic signed [BG_TRIM_W-1:0] rate;
    logic signed [7:0]           cycle_shift;
  } bg_upd_t;

  // Predicted pulse interval for bg_xrate, in samples
  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    logic [BG_IDX_W-1:0]  first;
    logic [BG_IDX_W-1:0]  last;
  } bg_xint_t;

  // Per-channel complex amplitude of a slot for the canceller
  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    bg_cplx16_t           amp0;
    bg_cplx16_t           amp1;
    bg_cplx16_t           amp2;
  } bg_amp_t;

  // Predicted pulse interval of an enabled slot with its power, from bg_xrate to bg_null's gate
  typedef struct packed {
    logic [BG_SLOT_W-1:0]  slot;
    logic [BG_IDX_W-1:0]   first;
    logic [BG_IDX_W-1:0]   last;
    logic [BG_POWER_W-1:0] power;
  } bg_gate_t;

  // Null matrix published by bg_null at a block end: Hermitian, diagonal real and non-negative,
  // off-diagonal entries 01, 02 and 12 above the diagonal
  typedef struct packed {
    logic                               ident;
    logic                               sat;
    logic [BG_IDX_W-1:0]                m_last;
    logic [3:0]                         k;
    logic [BG_CHANS-1:0][BG_NULL_W-1:0] diag;
    bg_cplx16_t [BG_CHANS-1:0]          off;
  } bg_null_mat_t;

  localparam int unsigned BG_OFF_01 = 0;
  localparam int unsigned BG_OFF_02 = 1;
  localparam int unsigned BG_OFF_12 = 2;

  // Adaptive weight of one channel, Q3.15
  typedef struct packed {
    logic signed [BG_UWGT_W-1:0] re;
    logic signed [BG_UWGT_W-1:0] im;
  } bg_uwgt_t;

  // Weights a group used, from bg_track to bg_host's slot status
  typedef struct packed {
    logic [BG_SLOT_W-1:0]    slot;
    logic                    adaptive;
    logic                    fallback;
    bg_uwgt_t [BG_CHANS-1:0] u;
  } bg_null_u_t;

  // Covariance and matrix state of bg_null for the host's snapshot and counters; the *_evt bits
  // are one-cycle event pulses
  typedef struct packed {
    logic [BG_CHANS-1:0][31:0] r_diag;
    bg_cplx32_t [BG_CHANS-1:0] r_off;
    bg_null_mat_t              mat;
    logic [5:0]                m_exp;
    logic [3:0]                r_exp;
    logic                      pub_evt;
    logic                      sat_evt;
    logic                      skip_evt;
  } bg_null_stat_t;

  // Data pulse to bg_ppm
  typedef struct packed {
    logic [BG_SLOT_W-1:0]  slot;
    logic [BG_SEQ_W-1:0]   seq;
    logic                  parity;
    bg_time_t              ts;
    logic [BG_PULSE_W-1:0] pulse;
    logic [BG_FRAC_W-1:0]  sub;
    logic [BG_FRAC_W-1:0]  ref_phase;
    logic [BG_POINT_W-1:0] point;
    logic                  last;
    bg_cplx32_t            c;
  } bg_ppm_req_t;

  // 32-byte ring record, with its type code in bits [7:0]
  typedef logic [BG_REC_W-1:0] bg_rec_t;

  localparam logic [7:0] BG_REC_GROUP = 8'h01;
  localparam logic [7:0] BG_REC_PULSE = 8'h02;

  // Group record flags
  typedef struct packed {
    logic [2:0] reserved;
    logic       sig_switch;
    logic       fallback;
    logic       adaptive;
    logic       dropped_before;
    logic       start;
    logic       coast;
    logic       lost_data;
    logic       late_update;
    logic       notch_active;
    logic       cancelled;
    logic       time_step;
    logic       slip;
    logic       lock;
  } bg_rec_flags_t;

  // Config broadcast beat: one shadow word of one slot
  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    logic [BG_WORD_W-1:0] word;
    logic [31:0]          data;
    logic [31:0]          ext;
    logic                 last;
  } bg_cfgbc_t;

  // Commit point reached: bg_sched grants, bg_host answers with the broadcast or a refusal
  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    logic                 enabled;
  } bg_grant_t;

  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    logic                 accepted;
  } bg_commit_t;

  // Handoff command from bg_host to bg_acq, after the host's own slot checks
  typedef struct packed {
    logic [15:0]          pass;
    logic [2:0]           peak;
    logic [BG_SLOT_W-1:0] slot;
    logic [23:0]          lead;
  } bg_handoff_req_t;

  // Handoff answer from bg_acq: a projected start, or a refusal for a stale pass or an empty peak
  typedef struct packed {
    logic [BG_SLOT_W-1:0] slot;
    logic                 ok;
    bg_stime_t            start;
    logic [15:0]          code_a;
    logic [15:0]          code_b;
  } bg_handoff_t;

  // Acquisition settings from bg_host; start, stop and rearm are one-cycle strobes
  typedef struct packed {
    logic                      start;
    logic                      stop;
    logic                      rearm;
    bg_acq_mode_e              mode;
    logic [23:0]               gri;
    logic [BG_FRAC_W-1:0]      gri_frac;
    logic [6:0]                folds;
    logic [BG_PULSE_W:0]       pulses;
    logic [15:0]               spacing;
    logic [15:0]               code_ma;
    logic [15:0]               code_mb;
    logic [15:0]               code_sa;
    logic [15:0]               code_sb;
    logic [BG_LANES-1:0][31:0] taps;
  } bg_acq_cfg_t;

  localparam int unsigned BG_PEAKS = 8;
  localparam int unsigned BG_FOLD_IDX_W = 18;

  typedef struct packed {
    logic                     valid;
    logic                     code_set;
    logic [BG_FOLD_IDX_W-1:0] offset;
    logic [63:0]              energy;
  } bg_acq_peak_t;

  // Acquisition status and the frozen peak table; the *_evt bits are one-cycle event pulses
  typedef struct packed {
    logic                        busy;
    logic                        done;
    logic                        err_depth;
    logic [15:0]                 pass;
    logic                        done_evt;
    logic                        refused_evt;
    logic [15:0]                 peak_pass;
    logic [23:0]                 peak_gri;
    logic [BG_FRAC_W-1:0]        peak_gri_frac;
    logic [BG_SAMPLE_W-1:0]      peak_origin;
    bg_acq_peak_t [BG_PEAKS-1:0] peaks;
  } bg_acq_stat_t;

  // Per-slot shadow word indices
  localparam logic [BG_WORD_W-1:0] BG_SW_CTRL = 4'd0;
  localparam logic [BG_WORD_W-1:0] BG_SW_START_LO = 4'd1;
  localparam logic [BG_WORD_W-1:0] BG_SW_START_HI = 4'd2;
  localparam logic [BG_WORD_W-1:0] BG_SW_START_FRAC = 4'd3;
  localparam logic [BG_WORD_W-1:0] BG_SW_GRI = 4'd4;
  localparam logic [BG_WORD_W-1:0] BG_SW_GRI_FRAC = 4'd5;
  localparam logic [BG_WORD_W-1:0] BG_SW_PULSES = 4'd6;
  localparam logic [BG_WORD_W-1:0] BG_SW_CODE = 4'd7;
  localparam logic [BG_WORD_W-1:0] BG_SW_TRACK = 4'd8;
  localparam logic [BG_WORD_W-1:0] BG_SW_WEIGHT0 = 4'd9;
  localparam logic [BG_WORD_W-1:0] BG_SW_WEIGHT1 = 4'd10;
  localparam logic [BG_WORD_W-1:0] BG_SW_LOOP = 4'd11;
  localparam logic [BG_WORD_W-1:0] BG_SW_LOCK = 4'd12;
  localparam logic [BG_WORD_W-1:0] BG_SW_ECD = 4'd13;
  localparam logic [BG_WORD_W-1:0] BG_SW_ECD_EXP = 4'd14;
  localparam logic [BG_WORD_W-1:0] BG_SW_XRATE = 4'd15;

  // Shadow CTRL bits
  localparam int unsigned BG_CTRL_ENABLE = 0;
  localparam int unsigned BG_CTRL_RESTART = 1;
  localparam int unsigned BG_CTRL_DATA_ACCUM = 2;
  localparam int unsigned BG_CTRL_NULL = 3;

  typedef enum logic [1:0] {
    BG_NULL_OFF  = 2'd0,
    BG_NULL_RUN  = 2'd1,
    BG_NULL_HOLD = 2'd2
  } bg_null_mode_e;

  // Nulling settings from bg_host, taken by bg_null at each block end
  typedef struct packed {
    bg_null_mode_e mode;
    logic [4:0]    b;
    logic [3:0]    shift;
    logic [3:0]    l;
    logic [5:0]    den_e;
    logic [3:0]    k;
    logic [16:0]   min;
    logic          gate_en;
    logic [15:0]   thresh;
    logic [11:0]   tail;
  } bg_null_cfg_t;

  // Global settings from bg_host
  typedef struct packed {
    logic                                      adc_en;
    logic                                      sched_en;
    logic [BG_DIV_W-1:0]                       div;
    logic [BG_ADC_LAT_W-1:0]                   adc_lat;
    logic [3:0]                                dc_shift;
    logic                                      pps_en;
    logic [BG_NS_W-1:0]                        pps_offset_ns;
    logic [BG_TFRAC_W-1:0]                     pps_offset_frac;
    logic [23:0]                               pps_width;
    logic [1:0][BG_POINTS-1:0][15:0]           ecd_w;
    logic [BG_NOTCHES-1:0][15:0]               ppm_offset;
    logic                                      ppm_en;
    logic [2:0]                                ppm_noff;
    logic                                      notch_en;
    logic [3:0]                                notch_step;
    logic [BG_CHANS-1:0][BG_NOTCHES-1:0][31:0] notch_cfg;
    logic                                      notch_link;
    logic                                      cancel_en;
    logic [15:0]                               xrate_guard;
    bg_null_cfg_t                              null_cfg;
  } bg_glb_t;

  // Time-base commands, each a one-cycle strobe with its operand
  typedef struct packed {
    logic                        load;
    bg_time_t                    load_time;
    logic                        step;
    logic signed [BG_STEP_W-1:0] step_val;
    logic                        inc_set;
    logic [BG_INC_W-1:0]         inc;
    logic                        slew;
    logic [BG_INC_W-1:0]         slew_inc;
    logic [31:0]                 slew_cycles;
    logic                        slew_stop;
  } bg_tb_cmd_t;

  typedef struct packed {
    bg_time_t            now;
    logic [BG_INC_W-1:0] inc;
    logic                slew_active;
    logic                stepped;
  } bg_tb_stat_t;

  // Error and event pulses to bg_host
  typedef struct packed {
    logic                 adc_frame;
    logic                 lost_window;
    logic                 late_update;
    logic                 queue_full;
    logic                 pps_skip;
    logic [BG_SLOT_W-1:0] slot;
  } bg_err_t;

  // Template access from bg_host to bg_corr's template RAM
  typedef struct packed {
    logic                 write;
    logic [BG_SLOT_W-1:0] slot;
    logic [BG_TAP_W-1:0]  tap;
    logic [31:0]          data;
  } bg_tpl_req_t;

  typedef struct packed {logic [31:0] data;} bg_tpl_rsp_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
