// Constants of the weight engine shared by its sequencer and its product schedule
package bg_track_null_pkg;

  // Signature parts and accumulators
  localparam int unsigned NULL_PARTS = 6;
  localparam int unsigned NULL_ACC_W = 42;
  localparam int unsigned NULL_ACCS = 11;
  localparam logic [3:0] NULL_ACC_NUM_RE = 4'd6;
  localparam logic [3:0] NULL_ACC_NUM_IM = 4'd7;
  localparam logic [3:0] NULL_ACC_DEN = 4'd8;
  localparam logic [3:0] NULL_ACC_F_RE = 4'd9;
  localparam logic [3:0] NULL_ACC_F_IM = 4'd10;

  // Operand widths
  localparam int unsigned NULL_WEIGHT_W = 16;
  localparam int unsigned NULL_ALPHA_W = 16;
  localparam int unsigned NULL_BETA_W = 18;
  localparam int unsigned NULL_NU_W = 18;
  localparam int unsigned NULL_F_W = 19;
  localparam int unsigned NULL_REC_W = 19;
  localparam int unsigned NULL_OP_W = 20;

  // Section ends of the product schedule
  localparam int unsigned NULL_PRODUCTS = 62;
  localparam logic [5:0] NULL_END_B = 6'd42;
  localparam logic [5:0] NULL_END_D = 6'd48;
  localparam logic [5:0] NULL_END_F = 6'd50;
  localparam logic [5:0] NULL_END_U = 6'd62;

endpackage
