// Second fit pass of bg_ecd: keeps the aligned points of every group in flight, turns the first
// quotient into a shift of whole delay points, reads the group's points again moved by that
// shift, forms the second pair of dot products and divides them. It works on one group at a
// time, 16 reads and a short drain per group, and takes the next first quotient only once the
// previous group's operands have gone to the second divider.
module bg_ecd_refit (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    // aligned points from the point pipeline
    input  logic                                                       x_valid_i,
    input  logic                 [ bg_pkg::BG_POINT_W-1:0]             x_index_i,
    input  logic signed          [                   31:0]             x_i,
    // first quotient
    input  logic                                                       first_valid_i,
    output logic                                                       first_ready_o,
    input  logic                 [bg_ecd_pkg::EcdQuoW-1:0]             first_quo_i,
    input  logic                                                       first_overflow_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the size of the first a is not needed
    input  bg_ecd_pkg::ecd_tag_t                                       first_tag_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 [                    1:0][15:0][15:0] weight_i,
    // second quotient to the group pipeline
    output logic                                                       fit_valid_o,
    input  logic                                                       fit_ready_i,
    output bg_ecd_pkg::ecd_fit_t                                       fit_o
);

  import bg_pkg::*;
  import bg_ecd_pkg::*;

  localparam int unsigned Points = BG_POINTS;
  localparam int unsigned PointW = BG_POINT_W;
  localparam int unsigned Groups = EcdGroups;
  localparam int unsigned GroupW = $clog2(Groups);

  // Point store, one group per row, written in point order
  logic signed [31:0] store_q[Groups][Points];
  logic [GroupW-1:0] store_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_row_q <= '0;
    end else if (x_valid_i && x_index_i == PointW'(Points - 1)) begin
      store_row_q <= store_row_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_valid_i) begin
      store_q[store_row_q][x_index_i] <= x_i;
    end
  end

  // Sequencer: take, shift, 16 reads, drain, hand over
  typedef enum logic [2:0] {
    IDLE,
    SHIFT,
    READ,
    DRAIN,
    HAND
  } state_e;

  localparam int unsigned DrainCycles = 4;

  state_e              state_q;
  logic   [PointW-1:0] read_q;
  logic   [       1:0] drain_q;
  logic   [GroupW-1:0] row_q;
  logic                opnd_valid_q;
  logic                div_ready;
  logic                take;

  assign first_ready_o = state_q == IDLE;
  assign take          = first_valid_i && first_ready_o;

  // First quotient kept for the shift
  logic signed [EcdQuoW:0] first_delay_q;
  logic                    first_pos_q;
  logic                    first_over_q;
  logic                    first_neg_q;

  always_ff @(posedge clk_i) begin
    if (take) begin
      first_delay_q <= first_tag_i.b_neg ? -$signed(
          {1'b0, first_quo_i}
      ) : $signed(
          {1'b0, first_quo_i}
      );
      first_pos_q <= first_tag_i.a_pos;
      first_over_q <= first_overflow_i;
      first_neg_q <= first_tag_i.b_neg;
    end
  end

  // Nearest delay point, half up, held to +-EcdShiftMax
  /* verilator lint_off UNUSEDSIGNAL */  // the low bits are the fraction of a point
  logic signed [EcdQuoW+1:0] first_rounded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [        3:0] first_points;
  logic signed [        2:0] shift_next;

  assign first_rounded = (18'(first_delay_q) + 18'sd8192) >>> 14;
  assign first_points  = 4'(first_rounded);

  localparam logic signed [3:0] PointsMax = 4'(EcdShiftMax);
  localparam logic signed [2:0] ShiftMax = 3'(EcdShiftMax);

  always_comb begin
    if (!first_pos_q) begin
      shift_next = '0;
    end else if (first_over_q) begin
      shift_next = first_neg_q ? -ShiftMax : ShiftMax;
    end else if (first_points > PointsMax) begin
      shift_next = ShiftMax;
    end else if (first_points < -PointsMax) begin
      shift_next = -ShiftMax;
    end else begin
      shift_next = 3'(first_points);
    end
  end

  logic signed [2:0] shift_q;

  always_ff @(posedge clk_i) begin
    if (state_q == SHIFT) begin
      shift_q <= shift_next;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      read_q  <= '0;
      drain_q <= '0;
      row_q   <= '0;
    end else begin
      unique case (state_q)
        IDLE: begin
          if (take) begin
            state_q <= SHIFT;
          end
        end
        SHIFT: begin
          state_q <= READ;
          read_q  <= '0;
        end
        READ: begin
          read_q <= read_q + 1'b1;
          if (read_q == PointW'(Points - 1)) begin
            state_q <= DRAIN;
            drain_q <= '0;
            row_q   <= row_q + 1'b1;
          end
        end
        DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == 2'(DrainCycles - 1)) begin
            state_q <= HAND;
          end
        end
        default: begin
          if (!opnd_valid_q || div_ready) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  // Read stage: index moved by the shift and held inside the group
  logic signed [PointW+1:0] moved;
  logic        [PointW-1:0] moved_index;

  assign moved = $signed({2'b00, read_q}) + (PointW + 2)'(shift_q);
  assign moved_index = (moved < 0) ? '0 :
      (moved > (PointW + 2)'(Points - 1)) ? PointW'(Points - 1) : moved[PointW-1:0];

  logic               r_valid_q;
  logic               r_first_q;
  logic               r_last_q;
  logic signed [31:0] r_x_q;
  logic signed [15:0] r_weight0_q;
  logic signed [15:0] r_weight1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= state_q == READ;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == READ) begin
      r_first_q   <= read_q == '0;
      r_last_q    <= read_q == PointW'(Points - 1);
      r_x_q       <= store_q[row_q][moved_index];
      r_weight0_q <= signed'(weight_i[0][read_q]);
      r_weight1_q <= signed'(weight_i[1][read_q]);
    end
  end

  // Weight products
  logic               m_valid_q;
  logic               m_first_q;
  logic               m_last_q;
  logic signed [47:0] m_prod0_q;
  logic signed [47:0] m_prod1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      m_valid_q <= 1'b0;
    end else begin
      m_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_valid_q) begin
      m_first_q <= r_first_q;
      m_last_q  <= r_last_q;
      m_prod0_q <= r_x_q * r_weight0_q;
      m_prod1_q <= r_x_q * r_weight1_q;
    end
  end

  // Accumulation
  logic signed [EcdDotW-1:0] acc0_q;
  logic signed [EcdDotW-1:0] acc1_q;
  logic                      acc_done_q;

  bg_ecd_acc #(
      .PROD_W(48),
      .SUM_W (EcdDotW)
  ) u_acc (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(m_valid_q),
      .first_i(m_first_q),
      .last_i (m_last_q),
      .prod0_i(m_prod0_q),
      .prod1_i(m_prod1_q),
      .done_o (acc_done_q),
      .sum0_o (acc0_q),
      .sum1_o (acc1_q)
  );

  // Divider operands
  logic                    a_positive;
  logic      [EcdDotW-1:0] opnd_num_q;
  logic      [EcdDotW-2:0] opnd_den_q;
  ecd_ftag_t               opnd_tag_q;

  assign a_positive = !acc0_q[EcdDotW-1] && acc0_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
    end else if (acc_done_q) begin
      opnd_valid_q <= 1'b1;
    end else if (div_ready) begin
      opnd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_done_q) begin
      opnd_num_q           <= acc1_q[EcdDotW-1] ? EcdDotW'(-acc1_q) : EcdDotW'(acc1_q);
      opnd_den_q           <= a_positive ? acc0_q[EcdDotW-2:0] : '0;
      opnd_tag_q.fit.b_neg <= acc1_q[EcdDotW-1];
      opnd_tag_q.fit.a_pos <= a_positive;
      opnd_tag_q.fit.a_log <= log2_floor(acc0_q[EcdDotW-2:0]);
      opnd_tag_q.shift     <= shift_q;
    end
  end

  // Second division
  logic                    div_zero;
  logic                    div_overflow;
  ecd_ftag_t               div_tag;
  logic      [EcdQuoW-1:0] div_quo;

  bg_div #(
      .NUM_W (EcdDotW),
      .DEN_W (EcdDotW - 1),
      .QUO_W (EcdQuoW),
      .FRAC_W(EcdFracW),
      .TAG_T (ecd_ftag_t)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (opnd_valid_q),
      .req_ready_o   (div_ready),
      .req_num_i     (opnd_num_q),
      .req_den_i     (opnd_den_q),
      .req_tag_i     (opnd_tag_q),
      .rsp_valid_o   (fit_valid_o),
      .rsp_ready_i   (fit_ready_i),
      .rsp_quo_o     (div_quo),
      /* verilator lint_off PINCONNECTEMPTY */  // remainder unused, the quotient is floored
      .rsp_rem_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (div_tag)
  );

  assign fit_o.quo   = div_quo;
  assign fit_o.fail  = div_zero || div_overflow;
  assign fit_o.tag   = div_tag.fit;
  assign fit_o.shift = div_tag.shift;

`ifndef SYNTHESIS
  // Operands leave before the next group's products arrive
  a_opnd_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_done_q |-> !opnd_valid_q)
  else $error("bg_ecd_refit: operands still held when the next group's products arrived");
  a_hand_with_operands :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == HAND |-> opnd_valid_q)
  else $error("bg_ecd_refit: hand-over without operands");
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == SHIFT |-> shift_next <= 3'sd3 && shift_next >= -3'sd3)
  else $error("bg_ecd_refit: shift outside -3 to 3");
  a_take_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> state_q == IDLE)
  else $error("bg_ecd_refit: group taken while busy");
`endif

endmodule
