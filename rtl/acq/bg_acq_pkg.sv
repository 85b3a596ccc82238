// Types shared by the acquisition unit's submodules
package bg_acq_pkg;

  localparam int unsigned ACQ_OFS_W = bg_pkg::BG_FOLD_IDX_W;
  localparam int unsigned ACQ_ACC_W = 34;
  localparam int unsigned ACQ_ENERGY_W = 64;

  // Settings as latched at a start
  localparam int unsigned ACQ_GRI_W = 24;
  localparam int unsigned ACQ_FOLDS_W = 7;
  localparam int unsigned ACQ_PULSES_W = bg_pkg::BG_PULSE_W + 1;
  localparam int unsigned ACQ_SPACING_W = 16;
  localparam int unsigned ACQ_CODES = 4;
  localparam int unsigned ACQ_CODE_W = 16;
  localparam int unsigned ACQ_TAP_W = 32;
  localparam int unsigned ACQ_SHIFT_W = 3;
  localparam int unsigned ACQ_PASS_W = 16;

  // Fold buffers: an entry holds both parts of one loop, and each bank and loop is split over
  // four sub-RAMs. The fold length fraction is the GRI's low three bits and its fraction.
  localparam int unsigned ACQ_WORD_W = 44;
  localparam int unsigned ACQ_SUBS = 4;
  localparam int unsigned ACQ_LFRAC_W = 3 + bg_pkg::BG_FRAC_W;
  localparam int unsigned ACQ_ORIGIN_W = 60;

  // One correlator chunk as the block accumulators see it
  typedef struct packed {
    logic                 first;
    logic                 loop;
    logic                 sign_m;
    logic                 sign_s;
    logic                 final_chunk;
    logic                 last_block;
    logic [ACQ_OFS_W-1:0] base;
    logic [ACQ_OFS_W-1:0] count;
  } acq_chunk_t;

  // Coherent sums of one offset and hypothesis: loop 0 re, im, loop 1 re, im
  localparam int unsigned ACQ_ITEM_SUMS = 4;

  typedef struct packed {
    logic [ACQ_OFS_W-1:0]                    offset;
    logic                                    code_set;
    logic                                    last;
    logic [ACQ_ITEM_SUMS-1:0][ACQ_ACC_W-1:0] sums;
  } acq_item_t;

endpackage
