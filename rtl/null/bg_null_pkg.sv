// Widths, entry order and product schedules of bg_null
package bg_null_pkg;

  import bg_pkg::*;

  // Widths
  localparam int unsigned NullSmpW = BG_BB_W;
  localparam int unsigned NullOpW = 24;
  localparam int unsigned NullProdW = 2 * NullOpW;
  localparam int unsigned NullAccW = 50;
  localparam int unsigned NullCovW = 49;
  localparam int unsigned NullRW = 32;
  localparam int unsigned NullDiffW = NullRW + 1;
  localparam int unsigned NullCountW = 17;
  localparam int unsigned NullTraceW = 34;
  localparam int unsigned NullScaleW = 24;
  localparam int unsigned NullSrW = 4;
  localparam int unsigned NullMsbW = 6;
  localparam int unsigned NullNormW = NullAccW + 14;
  localparam int unsigned NullEntries = 9;
  localparam int unsigned NullEntryW = 4;
  localparam int unsigned NullStepW = 5;
  localparam int unsigned NullSmpSelW = 3;
  localparam int unsigned NullParts = 2 * BG_CHANS;

  // Schedule and budget
  localparam int unsigned NullCovSteps = 18;
  localparam int unsigned NullAdjSteps = 27;
  localparam int unsigned NullLevelW = 17;
  localparam int unsigned NullInDepth = 4;
  localparam int unsigned NullPubLimit = 400;

  // Arithmetic constants
  localparam int unsigned NullNormShift = 14;
  localparam int unsigned NullScaleMsb = NullScaleW - 2;
  localparam logic [BG_IDX_W-1:0] NullLoLead = BG_IDX_W'(BG_FE_DELAY_Q4 / 16);
  localparam logic [BG_IDX_W-1:0] NullHiLead = NullLoLead - BG_IDX_W'(3);

  // Entries of R, C and M: the diagonal, then re and im of 01, 02 and 12. The adjugate's
  // operands use the same order for D and Z.
  localparam logic [NullEntryW-1:0] EntD0 = 4'd0;
  localparam logic [NullEntryW-1:0] EntD1 = 4'd1;
  localparam logic [NullEntryW-1:0] EntD2 = 4'd2;
  localparam logic [NullEntryW-1:0] Ent01Re = 4'd3;
  localparam logic [NullEntryW-1:0] Ent01Im = 4'd4;
  localparam logic [NullEntryW-1:0] Ent02Re = 4'd5;
  localparam logic [NullEntryW-1:0] Ent02Im = 4'd6;
  localparam logic [NullEntryW-1:0] Ent12Re = 4'd7;
  localparam logic [NullEntryW-1:0] Ent12Im = 4'd8;

  // Parts of a sample
  localparam logic [NullSmpSelW-1:0] SmpRe0 = 3'd0;
  localparam logic [NullSmpSelW-1:0] SmpIm0 = 3'd1;
  localparam logic [NullSmpSelW-1:0] SmpRe1 = 3'd2;
  localparam logic [NullSmpSelW-1:0] SmpIm1 = 3'd3;
  localparam logic [NullSmpSelW-1:0] SmpRe2 = 3'd4;
  localparam logic [NullSmpSelW-1:0] SmpIm2 = 3'd5;

  // Input FIFO entry: a sample with its block-end flag and the gate settings of its block
  typedef struct packed {
    logic [NullParts-1:0][NullSmpW-1:0] part;
    logic [BG_IDX_W-3:0]                m;
    logic                               last;
    logic                               gate_en;
    logic [15:0]                        thresh;
    logic [11:0]                        tail;
  } null_in_t;

  // Gate entry, the power kept as its level min(ceil(P / 2^8), 2^16), so that P > THRESH * 2^8
  // exactly when the level is above THRESH
  typedef struct packed {
    logic [BG_IDX_W-1:0]   first;
    logic [BG_IDX_W-1:0]   last;
    logic [NullLevelW-1:0] level;
  } null_gate_entry_t;

  // Tag of a product group through the multiplier
  typedef struct packed {
    logic                  adj;
    logic [NullEntryW-1:0] entry;
  } null_tag_t;

  // One product of a schedule: operands and sign
  typedef struct packed {
    logic [NullSmpSelW-1:0] a;
    logic [NullSmpSelW-1:0] b;
    logic                   neg;
  } null_cov_op_t;

  typedef struct packed {
    logic [NullEntryW-1:0] a;
    logic [NullEntryW-1:0] b;
    logic                  neg;
  } null_adj_op_t;

  // Covariance products, two per entry: |x_c|^2, then x_i conj(x_j)
  function automatic null_cov_op_t cov_op(logic [NullStepW-1:0] step);
    case (step)
      5'd0: return '{SmpRe0, SmpRe0, 1'b0};
      5'd1: return '{SmpIm0, SmpIm0, 1'b0};
      5'd2: return '{SmpRe1, SmpRe1, 1'b0};
      5'd3: return '{SmpIm1, SmpIm1, 1'b0};
      5'd4: return '{SmpRe2, SmpRe2, 1'b0};
      5'd5: return '{SmpIm2, SmpIm2, 1'b0};
      5'd6: return '{SmpRe0, SmpRe1, 1'b0};
      5'd7: return '{SmpIm0, SmpIm1, 1'b0};
      5'd8: return '{SmpIm0, SmpRe1, 1'b0};
      5'd9: return '{SmpRe0, SmpIm1, 1'b1};
      5'd10: return '{SmpRe0, SmpRe2, 1'b0};
      5'd11: return '{SmpIm0, SmpIm2, 1'b0};
      5'd12: return '{SmpIm0, SmpRe2, 1'b0};
      5'd13: return '{SmpRe0, SmpIm2, 1'b1};
      5'd14: return '{SmpRe1, SmpRe2, 1'b0};
      5'd15: return '{SmpIm1, SmpIm2, 1'b0};
      5'd16: return '{SmpIm1, SmpRe2, 1'b0};
      default: return '{SmpRe1, SmpIm2, 1'b1};
    endcase
  endfunction

  // Adjugate products, three per entry in entry order
  function automatic null_adj_op_t adj_op(logic [NullStepW-1:0] step);
    case (step)
      // C_00 = D_1 D_2 - |Z_12|^2
      5'd0: return '{EntD1, EntD2, 1'b0};
      5'd1: return '{Ent12Re, Ent12Re, 1'b1};
      5'd2: return '{Ent12Im, Ent12Im, 1'b1};
      // C_11 = D_0 D_2 - |Z_02|^2
      5'd3: return '{EntD0, EntD2, 1'b0};
      5'd4: return '{Ent02Re, Ent02Re, 1'b1};
      5'd5: return '{Ent02Im, Ent02Im, 1'b1};
      // C_22 = D_0 D_1 - |Z_01|^2
      5'd6: return '{EntD0, EntD1, 1'b0};
      5'd7: return '{Ent01Re, Ent01Re, 1'b1};
      5'd8: return '{Ent01Im, Ent01Im, 1'b1};
      // C_01 = Z_02 conj(Z_12) - D_2 Z_01
      5'd9: return '{Ent02Re, Ent12Re, 1'b0};
      5'd10: return '{Ent02Im, Ent12Im, 1'b0};
      5'd11: return '{EntD2, Ent01Re, 1'b1};
      5'd12: return '{Ent02Im, Ent12Re, 1'b0};
      5'd13: return '{Ent02Re, Ent12Im, 1'b1};
      5'd14: return '{EntD2, Ent01Im, 1'b1};
      // C_02 = Z_01 Z_12 - D_1 Z_02
      5'd15: return '{Ent01Re, Ent12Re, 1'b0};
      5'd16: return '{Ent01Im, Ent12Im, 1'b1};
      5'd17: return '{EntD1, Ent02Re, 1'b1};
      5'd18: return '{Ent01Re, Ent12Im, 1'b0};
      5'd19: return '{Ent01Im, Ent12Re, 1'b0};
      5'd20: return '{EntD1, Ent02Im, 1'b1};
      // C_12 = Z_02 conj(Z_01) - D_0 Z_12
      5'd21: return '{Ent02Re, Ent01Re, 1'b0};
      5'd22: return '{Ent02Im, Ent01Im, 1'b0};
      5'd23: return '{EntD0, Ent12Re, 1'b1};
      5'd24: return '{Ent02Im, Ent01Re, 1'b0};
      5'd25: return '{Ent02Re, Ent01Im, 1'b1};
      default: return '{EntD0, Ent12Im, 1'b1};
    endcase
  endfunction

  // Wrapping sample-index order: x <= y when (y - x) mod 2^32 is below 2^31
  function automatic logic idx_le(logic [BG_IDX_W-1:0] x, logic [BG_IDX_W-1:0] y);
    logic [BG_IDX_W-1:0] diff;
    diff = y - x;
    return !diff[BG_IDX_W-1];
  endfunction

  function automatic logic [NullLevelW-1:0] null_gate_level(logic [BG_POWER_W-1:0] power);
    if (power[BG_POWER_W-1:24] != '0) return NullLevelW'(1) << 16;
    return NullLevelW'(power[23:8]) + NullLevelW'(power[7:0] != '0);
  endfunction

  function automatic logic idx_lt(logic [BG_IDX_W-1:0] x, logic [BG_IDX_W-1:0] y);
    return idx_le(x, y) && x != y;
  endfunction

endpackage
