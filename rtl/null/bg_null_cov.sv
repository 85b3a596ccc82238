// Sample path of bg_null. Every beat enters a small input FIFO in its own cycle, with its
// block-end flag and its block's gate settings. One sample at a time, the path scans the gate and,
// unless the sample is excluded, counts it, issues its 18 covariance products once it owns the
// multiplier and adds the returning pair sums into the nine block sums. After a block's last
// sample the engine takes the count, reads the sums and clears them, and the next block's samples
// wait in the FIFO until it has.
module bg_null_cov
  import bg_pkg::*;
  import bg_null_pkg::*;
#(
    parameter type bb_t   = bg_pkg::bg_bb_t,
    parameter type gate_t = bg_pkg::bg_gate_t
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the low 32 bits of the index are needed
    input  bb_t                                         bb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                        bb_valid_i,
    input  logic        [            4:0]               block_exp_i,
    input  logic                                        gate_en_i,
    input  logic        [           15:0]               thresh_i,
    input  logic        [           11:0]               tail_i,
    input  gate_t                                       gate_i,
    input  logic                                        gate_valid_i,
    // last sample of a block arrived
    output logic                                        block_end_o,
    // multiplier
    output logic                                        mul_req_o,
    input  logic                                        mul_grant_i,
    output logic                                        mul_valid_o,
    output logic signed [    NullOpW-1:0]               mul_a_o,
    output logic signed [    NullOpW-1:0]               mul_b_o,
    output logic                                        mul_neg_o,
    output logic                                        mul_first_o,
    output logic                                        mul_last_o,
    output logic        [ NullEntryW-1:0]               mul_entry_o,
    output logic                                        mul_done_o,
    input  logic                                        sum_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a pair sum fits in 33 bits
    input  logic signed [   NullAccW-1:0]               sum_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [ NullEntryW-1:0]               sum_entry_i,
    // block end to the engine
    output logic                                        end_valid_o,
    input  logic                                        end_ready_i,
    output logic        [ NullCountW-1:0]               count_o,
    output logic signed [NullEntries-1:0][NullCovW-1:0] sums_o,
    input  logic                                        sums_read_i,
    input  logic                                        sums_clear_i
);

  typedef enum logic [1:0] {
    IDLE,
    SCAN,
    ISSUE
  } state_e;

  state_e                 state_q;
  logic                   accept;
  logic                   block_end;
  logic                   scan_done;
  logic                   exclude;
  logic                   counted;
  logic                   issue;
  logic                   issue_done;
  logic   [NullStepW-1:0] step_q;
  logic                   end_q;
  logic                   end_pending_q;
  logic                   take;

  // Block end on arrival: the low B bits of m all ones
  logic   [ BG_IDX_W-1:0] block_mask;

  assign block_mask  = ~({BG_IDX_W{1'b1}} << block_exp_i);
  assign block_end   = (bb_i.m[BG_IDX_W-1:0] & block_mask) == block_mask;
  assign block_end_o = bb_valid_i && block_end;

  // Input FIFO
  null_in_t in_word;
  null_in_t head;
  logic     head_valid;
  logic     in_room;

  always_comb begin
    in_word              = '0;
    in_word.part[SmpRe0] = bb_i.loop0.re;
    in_word.part[SmpIm0] = bb_i.loop0.im;
    in_word.part[SmpRe1] = bb_i.loop1.re;
    in_word.part[SmpIm1] = bb_i.loop1.im;
    in_word.part[SmpRe2] = bb_i.loop2.re;
    in_word.part[SmpIm2] = bb_i.loop2.im;
    in_word.m            = bb_i.m[BG_IDX_W-3:0];
    in_word.last         = block_end;
    in_word.gate_en      = gate_en_i;
    in_word.thresh       = thresh_i;
    in_word.tail         = tail_i;
  end

  bg_fifo #(
      .T    (null_in_t),
      .DEPTH(NullInDepth)
  ) u_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (bb_valid_i),
      .in_ready_o (in_room),
      .in_data_i  (in_word),
      .out_valid_o(head_valid),
      .out_ready_i(accept),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
      .count_o    (),
      .full_o     (),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The next block waits in the FIFO until the engine has read the block sums
  assign accept = head_valid && state_q == IDLE && !end_pending_q && !sums_read_i;

  // Sample kept for its scan and products
  logic signed [NullSmpW-1:0] part_q    [NullParts];
  logic        [BG_IDX_W-1:0] lo_q;
  logic        [BG_IDX_W-1:0] hi_q;
  logic                       gate_en_q;
  logic        [        15:0] thresh_q;
  logic        [        11:0] tail_q;
  logic        [BG_IDX_W-1:0] origin;

  assign origin = {head.m, 2'b00};

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int part = 0; part < NullParts; part++) begin
        part_q[part] <= head.part[part];
      end
      lo_q      <= origin - NullLoLead;
      hi_q      <= origin - NullHiLead;
      gate_en_q <= head.gate_en;
      thresh_q  <= head.thresh;
      tail_q    <= head.tail;
    end
  end

  // Gate
  bg_null_gate #(
      .gate_t(gate_t)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .gate_i      (gate_i),
      .gate_valid_i(gate_valid_i),
      .scan_i      (state_q == SCAN),
      .lo_i        (lo_q),
      .hi_i        (hi_q),
      .gate_en_i   (gate_en_q),
      .thresh_i    (thresh_q),
      .tail_i      (tail_q),
      .scan_done_o (scan_done),
      .exclude_o   (exclude)
  );

  assign counted    = scan_done && !exclude;

  // Sequence: scan, then the products once the multiplier is ours
  assign issue      = state_q == ISSUE && mul_grant_i;
  assign issue_done = issue && step_q == NullStepW'(NullCovSteps - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= IDLE;
      step_q  <= '0;
      end_q   <= 1'b0;
    end else begin
      case (state_q)
        IDLE: begin
          if (accept) begin
            state_q <= SCAN;
            end_q   <= head.last;
          end
        end
        SCAN: begin
          if (scan_done) begin
            state_q <= exclude ? IDLE : ISSUE;
            step_q  <= '0;
          end
        end
        default: begin
          if (issue) begin
            step_q <= step_q + 1'b1;
          end
          if (issue_done) begin
            state_q <= IDLE;
          end
        end
      endcase
    end
  end

  // Products
  null_cov_op_t op;

  // Operand select over the six parts only
  logic signed [NullSmpW-1:0] part_a;
  logic signed [NullSmpW-1:0] part_b;

  assign op = cov_op(step_q);

  always_comb begin
    part_a = part_q[0];
    part_b = part_q[0];
    for (int part = 1; part < NullParts; part++) begin
      if (op.a == NullSmpSelW'(part)) part_a = part_q[part];
      if (op.b == NullSmpSelW'(part)) part_b = part_q[part];
    end
  end

  assign mul_req_o   = state_q == ISSUE;
  assign mul_valid_o = issue;
  assign mul_a_o     = NullOpW'(part_a);
  assign mul_b_o     = NullOpW'(part_b);
  assign mul_neg_o   = op.neg;
  assign mul_first_o = !step_q[0];
  assign mul_last_o  = step_q[0];
  assign mul_entry_o = NullEntryW'(step_q[NullStepW-1:1]);
  assign mul_done_o  = issue_done;

  // Pair sums in flight, so the block end waits for the last one
  localparam int unsigned FlightW = 4;
  logic [FlightW-1:0] flight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= flight_q + FlightW'(issue && mul_last_o) - FlightW'(sum_valid_i);
    end
  end

  // Block sums and count
  logic signed [  NullCovW-1:0] sums_q  [NullEntries];
  logic        [NullCountW-1:0] count_q;
  logic signed [  NullCovW-1:0] sum_old;

  always_comb begin
    sum_old = sums_q[0];
    for (int entry = 1; entry < NullEntries; entry++) begin
      if (sum_entry_i == NullEntryW'(entry)) sum_old = sums_q[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        sums_q[entry] <= '0;
      end
    end else if (sums_clear_i) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        sums_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        if (sum_valid_i && sum_entry_i == NullEntryW'(entry)) begin
          sums_q[entry] <= sum_old + NullCovW'(sum_i);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (take) begin
      count_q <= '0;
    end else if (counted) begin
      count_q <= count_q + 1'b1;
    end
  end

  for (genvar entry = 0; entry < NullEntries; entry++) begin : g_sums
    assign sums_o[entry] = sums_q[entry];
  end

  assign count_o     = count_q;

  // Block end, offered once the block's last sample is scanned and its sums are in
  assign end_valid_o = end_pending_q && flight_q == '0;
  assign take        = end_valid_o && end_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_pending_q <= 1'b0;
    end else if ((scan_done && exclude || issue_done) && end_q) begin
      end_pending_q <= 1'b1;
    end else if (take) begin
      end_pending_q <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Every beat finds room, and the block end's count and clear never meet a sample
  a_in_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_i |-> in_room)
  else $error("bg_null_cov: beat lost, input FIFO full");
  a_take_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !counted)
  else $error("bg_null_cov: sample counted while the block end is taken");
  a_clear_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sums_clear_i && sum_valid_i))
  else $error("bg_null_cov: block sums written while the engine clears them");
  a_count_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counted |-> count_q != '1)
  else $error("bg_null_cov: sample count overflow");
  a_flight_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   flight_q <= FlightW'(NullEntries) && !(sum_valid_i && flight_q == '0))
  else $error("bg_null_cov: pair sums in flight out of range");
  a_grant_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid_o |-> mul_req_o)
  else $error("bg_null_cov: product issued without a request");
`endif

endmodule
