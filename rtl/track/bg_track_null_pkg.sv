// Constants of the weight engine shared by its sequencer, schedule and normalization
package bg_track_null_pkg;

  // Signature parts and accumulators
  localparam int unsigned NULL_PARTS = 6;
  localparam int unsigned NULL_ACC_W = 42;
  localparam int unsigned NULL_ACCS = 11;
  localparam int unsigned NULL_DEST_W = 4;
  localparam logic [NULL_DEST_W-1:0] NULL_ACC_NUM_RE = 4'd6;
  localparam logic [NULL_DEST_W-1:0] NULL_ACC_NUM_IM = 4'd7;
  localparam logic [NULL_DEST_W-1:0] NULL_ACC_DEN = 4'd8;
  localparam logic [NULL_DEST_W-1:0] NULL_ACC_F_RE = 4'd9;
  localparam logic [NULL_DEST_W-1:0] NULL_ACC_F_IM = 4'd10;

  // Signature words
  localparam int unsigned NULL_SIG_W = 32;
  localparam int unsigned NULL_SUM_W = 30;
  localparam int unsigned NULL_NSIG_W = 16;
  localparam int unsigned NULL_K_W = 4;

  // Operand widths
  localparam int unsigned NULL_WEIGHT_W = 16;
  localparam int unsigned NULL_ALPHA_W = 16;
  localparam int unsigned NULL_BETA_W = 18;
  localparam int unsigned NULL_NU_W = 18;
  localparam int unsigned NULL_F_W = 19;
  localparam int unsigned NULL_REC_W = 19;
  localparam int unsigned NULL_OP_W = 20;
  localparam int unsigned NULL_RESP_W = 32;
  localparam int unsigned NULL_SHIFT_W = 6;

  // Sections of the product schedule: b and num, den, f, u, then the steered response
  localparam int unsigned NULL_INDEX_W = 7;
  localparam int unsigned NULL_PRODUCTS = 74;
  localparam logic [NULL_INDEX_W-1:0] NULL_END_B = 7'd42;
  localparam logic [NULL_INDEX_W-1:0] NULL_END_D = 7'd48;
  localparam logic [NULL_INDEX_W-1:0] NULL_END_F = 7'd50;
  localparam logic [NULL_INDEX_W-1:0] NULL_END_U = 7'd62;
  localparam logic [NULL_INDEX_W-1:0] NULL_END_R = 7'd74;

endpackage
