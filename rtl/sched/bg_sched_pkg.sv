// Internal types and constants of the slot scheduler
package bg_sched_pkg;

  // Leads and window geometry, in input samples
  localparam int unsigned IntervalLead = 384;
  localparam int unsigned AdvanceLead = 768;
  localparam int unsigned WindowLast = 78;
  localparam int unsigned WindowFront = 8;
  // Offset from tap 0 to the window's last sample: 4 * (WindowLast - WindowFront)
  localparam int unsigned WindowSpanSamples = 4 * (WindowLast - WindowFront);

  // Queue and tick history
  localparam int unsigned TokenReserve = 32;
  localparam int unsigned IntervalDepth = 8;
  localparam int unsigned HistDepth = 128;
  localparam int unsigned HistW = 7;
  localparam int unsigned HistTagW = 8;

  // Update store widths
  localparam int unsigned PhaseAccW = 52;
  localparam int unsigned CycleAccW = 12;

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
    logic [4:0]  npulses;
    logic [23:0] gri_int;
    logic [31:0] gri_frac;
    logic [15:0] spacing;
    logic [15:0] data_mask;
    logic [15:0] code_a;
    logic [15:0] code_b;
    logic [7:0]  track_pt;
    logic [6:0]  ntaps;
  } settings_t;

  // Timing row of one slot
  typedef struct packed {
    bg_pkg::bg_stime_t                   g;
    logic signed [bg_pkg::BG_TRIM_W-1:0] rate;
    logic [31:0]                         sub;
    logic                                parity;
    logic [3:0]                          p_window;
    logic [3:0]                          p_interval;
    logic                                start;
    logic                                late;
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
    logic [24:0] pad;
    logic [6:0]  ntaps;
    logic [31:0] m0;
    logic [31:0] sub;
  } window_aux_t;

  // Job queue entry; aux holds the token's timestamp or a window_aux_t
  typedef struct packed {
    logic              token;
    logic [4:0]        slot;
    logic [15:0]       seq;
    logic              parity;
    logic              start;
    logic              late;
    logic              lost;
    logic [3:0]        pulse;
    logic              last;
    logic              data;
    logic              code_neg;
    logic [4:0]        npulses;
    bg_pkg::bg_stime_t g;
    logic [95:0]       aux;
  } entry_t;

endpackage
