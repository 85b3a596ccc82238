// Types shared by the acquisition unit's submodules
package bg_acq_pkg;

  localparam int unsigned ACQ_OFS_W = bg_pkg::BG_FOLD_IDX_W;
  localparam int unsigned ACQ_ACC_W = 34;
  localparam int unsigned ACQ_ENERGY_W = 64;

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
  typedef struct packed {
    logic [ACQ_OFS_W-1:0]      offset;
    logic                      code_set;
    logic                      last;
    logic [3:0][ACQ_ACC_W-1:0] sums;
  } acq_item_t;

endpackage
