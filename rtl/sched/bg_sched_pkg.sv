// Internal types and constants of the slot scheduler
package bg_sched_pkg;

  // Leads and window geometry, in input samples
  localparam int unsigned IntervalLead = 384;
  localparam int unsigned AdvanceLead = 768;
  localparam int unsigned WindowLast = 78;
  localparam int unsigned WindowFront = 8;
  // Offset from tap 0 to the window's last sample
  localparam int unsigned WindowSpanSamples = 4 * (WindowLast - WindowFront);
  // A window taken more beats than this after its due beat is pushed lost, so that bg_xrate
  // still holds every interval that a measured window can overlap
  localparam int unsigned WindowLate = 4;
  // After a pause, windows are lost until no event of any slot is further behind than this, in
  // input samples, so that every interval reaches bg_xrate before a window that overlaps it
  localparam int unsigned CatchUp = 128;

  // Queue and tick history
  localparam int unsigned MinQueueDepth = 64;
  localparam int unsigned TokenReserve = 32;
  localparam int unsigned IntervalDepth = 8;
  localparam int unsigned HistDepth = 128;
  localparam int unsigned HistW = $clog2(HistDepth);
  localparam int unsigned HistCountW = $clog2(HistDepth + 1);

  // Update store widths
  localparam int unsigned PhaseAccW = 52;
  localparam int unsigned CycleAccW = 12;

  // Settings and entry field widths
  localparam int unsigned SeqW = bg_pkg::BG_SEQ_W;
  localparam int unsigned PulseW = bg_pkg::BG_PULSE_W;
  localparam int unsigned PulseCountW = bg_pkg::BG_PULSE_W + 1;
  localparam int unsigned PulseMaskW = bg_pkg::BG_PULSES;
  localparam int unsigned GriIntW = 24;
  localparam int unsigned SpacingW = 16;
  localparam int unsigned TrackPtW = 8;
  localparam int unsigned TapCountW = bg_pkg::BG_TAP_W + 1;
  localparam int unsigned FracW = bg_pkg::BG_FRAC_W;
  localparam int unsigned AuxW = $bits(bg_pkg::bg_time_t);

  typedef enum logic [2:0] {
    ST_DISABLED = 3'd0,
    ST_TOKEN    = 3'd1,
    ST_WINDOW   = 3'd2,
    ST_ADVANCE  = 3'd3,
    ST_GRANT    = 3'd4,
    ST_ANSWER   = 3'd5,
    ST_APPLY    = 3'd6
  } main_state_e;

  typedef enum logic [2:0] {
    EV_TOKEN    = 3'd0,
    EV_WINDOW   = 3'd1,
    EV_ADVANCE  = 3'd2,
    EV_APPLY    = 3'd3,
    EV_INTERVAL = 3'd4
  } event_e;

  // Active settings of one slot, as kept in the settings file
  typedef struct packed {
    logic [PulseCountW-1:0] npulses;
    logic [GriIntW-1:0]     gri_int;
    logic [FracW-1:0]       gri_frac;
    logic [SpacingW-1:0]    spacing;
    logic [PulseMaskW-1:0]  data_mask;
    logic [PulseMaskW-1:0]  code_a;
    logic [PulseMaskW-1:0]  code_b;
    logic [TrackPtW-1:0]    track_pt;
    logic [TapCountW-1:0]   ntaps;
  } settings_t;

  // Timing row of one slot
  typedef struct packed {
    bg_pkg::bg_stime_t                   g;
    logic signed [bg_pkg::BG_TRIM_W-1:0] rate;
    logic [FracW-1:0]                    sub;
    logic                                parity;
    logic [PulseW-1:0]                   p_window;
    logic [PulseW-1:0]                   p_interval;
    logic                                start;
    logic                                late;
    logic                                untimed;
  } timing_t;

  // Contents of the update store of one slot
  typedef struct packed {
    logic                                valid;
    logic                                late;
    logic signed [PhaseAccW-1:0]         phase;
    logic signed [CycleAccW-1:0]         cycle;
    logic signed [bg_pkg::BG_TRIM_W-1:0] rate;
  } update_t;

  // Decoded staging buffer of a commit
  typedef struct packed {
    logic              enable;
    logic              restart;
    bg_pkg::bg_stime_t start;
    settings_t         settings;
  } commit_words_t;

  // Window fields in the queue entry's second half
  typedef struct packed {
    logic [AuxW-TapCountW-bg_pkg::BG_IDX_W-FracW-1:0] pad;
    logic [TapCountW-1:0]                             ntaps;
    logic [bg_pkg::BG_IDX_W-1:0]                      m0;
    logic [FracW-1:0]                                 sub;
  } window_aux_t;

  // Job queue entry, whose aux holds a token's timestamp or a window's fields
  typedef struct packed {
    logic                         token;
    logic [bg_pkg::BG_SLOT_W-1:0] slot;
    logic [SeqW-1:0]              seq;
    logic                         parity;
    logic                         start;
    logic                         late;
    logic                         lost;
    logic [PulseW-1:0]            pulse;
    logic                         last;
    logic                         data;
    logic                         code_neg;
    logic [PulseCountW-1:0]       npulses;
    bg_pkg::bg_stime_t            g;
    logic [AuxW-1:0]              aux;
  } entry_t;

endpackage
