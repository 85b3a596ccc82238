// Energies, local maxima and the running top eight of one pass. Each item's four coherent sums
// are scaled and squared in split 16-bit products and added, so the two loops combine
// non-coherently. An offset is a local maximum of its hypothesis when its energy is above the
// previous offset's and not below the next one's, around the fold circle, so offsets 0 and L-1
// are decided after the last item. Candidates enter a sorted list of eight, one per cycle.
module bg_acq_peak (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clear_i,
    input  logic                                         item_valid_i,
    input  bg_acq_pkg::acq_item_t                        item_i,
    output bg_pkg::bg_acq_peak_t  [bg_pkg::BG_PEAKS-1:0] peaks_o,
    output logic                                         done_o,
    output logic                                         busy_o
);

  import bg_pkg::*;
  import bg_acq_pkg::*;

  localparam int unsigned OfsW = ACQ_OFS_W;
  localparam int unsigned EW = ACQ_ENERGY_W;
  localparam int unsigned Sums = ACQ_ITEM_SUMS;
  // Each sum loses its two low bits before the split squares
  localparam int unsigned XW = ACQ_ACC_W - 2;

  // Wrap steps 1 to 4 take the last offset and then offset 0 of code set 0, then of code set 1.
  // Step 3 is reached by counting and needs no name.
  localparam logic [2:0] EndIdle = 3'd0;
  localparam logic [2:0] EndSet0Last = 3'd1;
  localparam logic [2:0] EndSet0Zero = 3'd2;
  localparam logic [2:0] EndSet1Zero = 3'd4;

  typedef struct packed {
    logic [OfsW-1:0] offset;
    logic            code_set;
    logic            last;
  } tag_t;

  // Stage 1: scale
  logic                    v1_q;
  tag_t                    t1_q;
  logic [Sums-1:0][XW-1:0] x1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v1_q <= 1'b0;
    end else begin
      v1_q <= item_valid_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_q.offset   <= item_i.offset;
    t1_q.code_set <= item_i.code_set;
    t1_q.last     <= item_i.last;
    for (int k = 0; k < Sums; k++) begin
      x1_q[k] <= item_i.sums[k][ACQ_ACC_W-1:2];
    end
  end

  // Stage 2: partial products of the squares
  logic                  v2_q;
  tag_t                  t2_q;
  logic [Sums-1:0][31:0] hh_q;
  logic [Sums-1:0][32:0] hl_q;
  logic [Sums-1:0][31:0] ll_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v2_q <= 1'b0;
    end else begin
      v2_q <= v1_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t2_q <= t1_q;
    for (int k = 0; k < Sums; k++) begin
      logic signed [15:0] hi;
      logic signed [16:0] lo;
      hi = $signed(x1_q[k][XW-1:16]);
      lo = $signed({1'b0, x1_q[k][15:0]});
      hh_q[k] <= 32'(hi * hi);
      hl_q[k] <= 33'(hi * lo);
      ll_q[k] <= 32'(lo * lo);
    end
  end

  // Stage 3: squares
  logic                    v3_q;
  tag_t                    t3_q;
  logic [Sums-1:0][EW-1:0] sq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v3_q <= 1'b0;
    end else begin
      v3_q <= v2_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t3_q <= t2_q;
    for (int k = 0; k < Sums; k++) begin
      sq_q[k] <= ({hh_q[k], 32'd0}) + (EW'($signed(hl_q[k])) << 17) + EW'(ll_q[k]);
    end
  end

  // Stage 4 and 5: energy
  logic                  v4_q;
  tag_t                  t4_q;
  logic [   1:0][EW-1:0] pair_q;
  logic                  v5_q;
  tag_t                  t5_q;
  logic [EW-1:0]         energy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      v4_q <= 1'b0;
      v5_q <= 1'b0;
    end else begin
      v4_q <= v3_q && !clear_i;
      v5_q <= v4_q && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    t4_q      <= t3_q;
    pair_q[0] <= sq_q[0] + sq_q[1];
    pair_q[1] <= sq_q[2] + sq_q[3];
    t5_q      <= t4_q;
    energy_q  <= pair_q[0] + pair_q[1];
  end

  // Local maxima per hypothesis
  logic         [1:0][     1:0] seen_q;
  logic         [1:0][  EW-1:0] prev_q;
  logic         [1:0][  EW-1:0] prev2_q;
  logic         [1:0][OfsW-1:0] prev_ofs_q;
  logic         [1:0][  EW-1:0] first0_q;
  logic         [1:0][  EW-1:0] first1_q;
  logic         [2:0]           end_step_q;
  logic                         cand_valid_q;
  bg_acq_peak_t                 cand_q;
  logic                         h;
  logic                         end_start;

  assign h = t5_q.code_set;
  assign end_start = v5_q && t5_q.last && h;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      prev_q       <= '0;
      prev2_q      <= '0;
      prev_ofs_q   <= '0;
      first0_q     <= '0;
      first1_q     <= '0;
      end_step_q   <= '0;
      cand_valid_q <= 1'b0;
      cand_q       <= '0;
    end else if (clear_i) begin
      seen_q       <= '0;
      end_step_q   <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      cand_valid_q <= 1'b0;
      if (v5_q) begin
        prev_q[h]     <= energy_q;
        prev_ofs_q[h] <= t5_q.offset;
        prev2_q[h]    <= prev_q[h];
        if (seen_q[h] == 2'd0) begin
          first0_q[h] <= energy_q;
          seen_q[h]   <= 2'd1;
        end else if (seen_q[h] == 2'd1) begin
          first1_q[h] <= energy_q;
          seen_q[h]   <= 2'd2;
        end else begin
          cand_valid_q    <= prev_q[h] > prev2_q[h] && prev_q[h] >= energy_q;
          cand_q.valid    <= 1'b1;
          cand_q.code_set <= h;
          cand_q.offset   <= prev_ofs_q[h];
          cand_q.energy   <= prev_q[h];
        end
      end
      // Wrap decisions for the last offset and offset 0 of each hypothesis
      if (end_start) begin
        end_step_q <= EndSet0Last;
      end else if (end_step_q != EndIdle) begin
        logic hyp;
        hyp = (end_step_q == EndSet0Last || end_step_q == EndSet0Zero) ? 1'b0 : 1'b1;
        end_step_q      <= (end_step_q == EndSet1Zero) ? EndIdle : end_step_q + 1'b1;
        cand_q.valid    <= 1'b1;
        cand_q.code_set <= hyp;
        // Odd steps take the last offset
        if (end_step_q[0]) begin
          cand_valid_q  <= prev_q[hyp] > prev2_q[hyp] && prev_q[hyp] >= first0_q[hyp];
          cand_q.offset <= prev_ofs_q[hyp];
          cand_q.energy <= prev_q[hyp];
        end else begin
          cand_valid_q  <= first0_q[hyp] > prev_q[hyp] && first0_q[hyp] >= first1_q[hyp];
          cand_q.offset <= '0;
          cand_q.energy <= first0_q[hyp];
        end
      end
    end
  end

  // Sorted insert
  bg_acq_peak_t [BG_PEAKS-1:0] list_q;
  logic [BG_PEAKS-1:0] beats;
  logic done_q;
  logic finish;

  function automatic logic better(bg_acq_peak_t a, bg_acq_peak_t b);
    if (!b.valid) return a.valid;
    if (a.energy != b.energy) return a.energy > b.energy;
    return {a.offset, a.code_set} < {b.offset, b.code_set};
  endfunction

  always_comb begin
    for (int i = 0; i < BG_PEAKS; i++) begin
      beats[i] = better(cand_q, list_q[i]);
    end
  end

  assign finish = (end_step_q == EndSet1Zero);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_q <= '0;
      done_q <= 1'b0;
    end else if (clear_i) begin
      list_q <= '0;
      done_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (cand_valid_q) begin
        for (int i = 0; i < BG_PEAKS; i++) begin
          if (beats[i]) begin
            list_q[i] <= (i == 0 || !beats[i-1]) ? cand_q : list_q[i-1];
          end
        end
      end
      // The fourth wrap candidate is in cand_q one cycle after finish, so done follows it
      if (finish) begin
        done_q <= 1'b1;
      end
    end
  end

  // done_q rises in the cycle the last candidate is inserted; the list is complete one cycle later
  logic done2_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done2_q <= 1'b0;
    end else begin
      done2_q <= done_q && !clear_i;
    end
  end

  assign peaks_o = list_q;
  assign done_o = done2_q;
  assign busy_o = v1_q || v2_q || v3_q || v4_q || v5_q || (end_step_q != '0) || cand_valid_q
      || done_q || done2_q;

`ifndef SYNTHESIS
  // Assertions
  for (genvar i = 1; i < BG_PEAKS; i++) begin : g_order
    a_list_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        list_q[i].valid |-> list_q[i-1].valid && !better(
        list_q[i], list_q[i-1]
    ))
    else $error("bg_acq_peak: peak list out of order");
  end
  a_end_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) end_step_q != '0 |-> !v5_q)
  else $error("bg_acq_peak: item after the last one of a pass");
`endif

endmodule
