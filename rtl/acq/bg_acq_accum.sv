// Block accumulators of the acquisition unit. Each tap sum from the correlator is scaled, signed
// by both hypotheses' code bits and added into the coherent sum of its offset, loop and
// hypothesis; the first pulse of a loop writes instead of adding. Four two-port RAMs hold the
// offsets of one block by offset mod 4, so up to four sums land per cycle. After the block's last
// chunk the offsets are read back, one per two cycles, and passed on once per hypothesis.
module bg_acq_accum #(
    parameter type acq_rsp_t = bg_pkg::bg_acq_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   alive_i,
    input  logic                   live_i,
    input  logic                   abort_i,
    input  bg_pkg::bg_acq_mode_e   mode_i,
    // Chunk descriptors in header order
    input  logic                   desc_valid_i,
    input  bg_acq_pkg::acq_chunk_t desc_i,
    // Tap sums, never stalled
    input  logic                   acq_rsp_valid_i,
    output logic                   acq_rsp_ready_o,
    input  acq_rsp_t               acq_rsp_i,
    // Scan output
    output logic                   item_valid_o,
    output bg_acq_pkg::acq_item_t  item_o,
    output logic                   scan_done_o,
    output logic                   busy_o
);

  import bg_pkg::*;
  import bg_acq_pkg::*;

  localparam int unsigned AccW = ACQ_ACC_W;
  localparam int unsigned WordW = 8 * AccW;
  localparam int unsigned Depth = 64;
  localparam int unsigned AddrW = 6;
  localparam int unsigned Lanes = 4;
  localparam int unsigned ZW = 32;
  // Tap sums are {re, im} of BG_ACC_W bits each, and we keep the top ZW bits of each part
  localparam int unsigned TapW = 2 * BG_ACC_W;
  localparam int unsigned ReLo = TapW - ZW;
  localparam int unsigned ImHi = BG_ACC_W - 1;
  localparam int unsigned ImLo = BG_ACC_W - ZW;

  // Descriptor FIFO
  acq_chunk_t head;
  logic head_valid;
  logic head_pop;
  logic desc_ready;
  logic [2:0] desc_count;
  logic desc_full;
  logic desc_empty;
  logic unused_desc;

  assign unused_desc = desc_ready ^ desc_full ^ desc_empty ^ (^desc_count);

  bg_fifo #(
      .T    (acq_chunk_t),
      .DEPTH(4)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready),
      .in_data_i  (desc_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      .count_o    (desc_count),
      .full_o     (desc_full),
      .empty_o    (desc_empty)
  );

  assign acq_rsp_ready_o = alive_i;

  logic [2:0] per_beat;
  always_comb begin
    unique case (mode_i)
      BG_ACQ_SUM16: per_beat = 3'd1;
      BG_ACQ_SUM8: per_beat = 3'd2;
      default: per_beat = 3'd4;
    endcase
  end

  // Stage A: lane mapping of one response beat
  logic rsp_fire;
  logic [8:0] resp_q;
  logic [Lanes-1:0] a_en_q;
  logic [Lanes-1:0][AddrW-1:0] a_addr_q;
  logic [Lanes-1:0][1:0][ZW-1:0] a_z_q;
  acq_chunk_t a_desc_q;
  logic a_final_q;

  logic [Lanes-1:0][TapW-1:0] rsp_sums;

  assign rsp_sums = acq_rsp_i.sum;
  assign rsp_fire = acq_rsp_valid_i && acq_rsp_ready_o;
  assign head_pop = rsp_fire && acq_rsp_i.last;

  logic [Lanes-1:0][10:0] beat_pos;

  always_comb begin
    for (int q = 0; q < Lanes; q++) begin
      beat_pos[q] = 11'(resp_q) * 11'(per_beat) + 11'(q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_q    <= '0;
      a_en_q    <= '0;
      a_final_q <= 1'b0;
    end else begin
      a_en_q    <= '0;
      a_final_q <= 1'b0;
      if (rsp_fire) begin
        resp_q <= acq_rsp_i.last ? 9'd0 : resp_q + 1'b1;
        for (int q = 0; q < Lanes; q++) begin
          if (3'(q) < acq_rsp_i.count) begin
            a_en_q[beat_pos[q][1:0]] <= 1'b1;
          end
        end
        a_final_q <= acq_rsp_i.last && head.final_chunk;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_fire) begin
      for (int q = 0; q < Lanes; q++) begin
        if (3'(q) < acq_rsp_i.count) begin
          a_addr_q[beat_pos[q][1:0]] <= AddrW'(beat_pos[q] >> 2);
          a_z_q[beat_pos[q][1:0]][0] <= rsp_sums[q][TapW-1:ReLo];
          a_z_q[beat_pos[q][1:0]][1] <= rsp_sums[q][ImHi:ImLo];
        end
      end
      a_desc_q <= head;
    end
  end

  // Stage B: read data arrives, new coherent sums
  logic [Lanes-1:0] b_en_q;
  logic [Lanes-1:0][AddrW-1:0] b_addr_q;
  logic [Lanes-1:0][1:0][ZW-1:0] b_z_q;
  // The final-chunk flag travels in the reset b_final_q, so that bit of the copy is not read
  /* verilator lint_off UNUSEDSIGNAL */
  acq_chunk_t b_desc_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic b_final_q;
  logic [Lanes-1:0][WordW-1:0] rdata;
  logic [Lanes-1:0][WordW-1:0] wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_en_q    <= '0;
      b_final_q <= 1'b0;
    end else begin
      b_en_q    <= a_en_q;
      b_final_q <= a_final_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_addr_q <= a_addr_q;
    b_z_q    <= a_z_q;
    b_desc_q <= a_desc_q;
  end

  function automatic logic [AccW-1:0] step(logic [AccW-1:0] old, logic [ZW-1:0] z, logic neg,
                                           logic first);
    logic signed [AccW-1:0] value;
    logic signed [AccW-1:0] base;
    value = AccW'($signed(z));
    if (neg) value = -value;
    base = first ? '0 : $signed(old);
    return base + value;
  endfunction

  // Word layout: field (loop, hypothesis, part) at ((2 x loop + hypothesis) x 2 + part) x AccW
  always_comb begin
    for (int s = 0; s < Lanes; s++) begin
      wdata[s] = rdata[s];
      for (int l = 0; l < 2; l++) begin
        for (int h = 0; h < 2; h++) begin
          for (int p = 0; p < 2; p++) begin
            if (b_desc_q.loop == 1'(l)) begin
              wdata[s][((l*2+h)*2+p)*AccW+:AccW] = step(
                rdata[s][((l*2+h)*2+p)*AccW+:AccW],
                b_z_q[s][p],
                (h == 0) ? b_desc_q.sign_m : b_desc_q.sign_s,
                b_desc_q.first
              );
            end
          end
        end
      end
    end
  end

  // Stage C: write back
  logic [Lanes-1:0] c_en_q;
  logic [Lanes-1:0][AddrW-1:0] c_addr_q;
  logic [Lanes-1:0][WordW-1:0] c_data_q;
  logic c_final_q;
  logic c_last_q;
  logic [ACQ_OFS_W-1:0] c_base_q;
  logic [ACQ_OFS_W-1:0] c_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_en_q    <= '0;
      c_final_q <= 1'b0;
    end else begin
      c_en_q    <= b_en_q;
      c_final_q <= b_final_q;
    end
  end

  always_ff @(posedge clk_i) begin
    c_addr_q  <= b_addr_q;
    c_data_q  <= wdata;
    c_last_q  <= b_desc_q.last_block;
    c_base_q  <= b_desc_q.base;
    c_count_q <= b_desc_q.count;
  end

  // Scan of a finished block: read at even steps, one item per hypothesis
  logic                 scan_q;
  logic [ACQ_OFS_W-1:0] scan_idx_q;
  logic                 scan_phase_q;
  logic                 scan_last_q;
  logic [ACQ_OFS_W-1:0] scan_base_q;
  logic [ACQ_OFS_W-1:0] scan_count_q;
  logic                 scan_read;
  logic                 out_valid_q;
  logic [ACQ_OFS_W-1:0] out_idx_q;
  logic                 out_phase_q;
  logic [          1:0] out_lane_q;
  logic                 out_end_q;

  assign scan_read = scan_q && !scan_phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q       <= 1'b0;
      scan_idx_q   <= '0;
      scan_phase_q <= 1'b0;
      scan_last_q  <= 1'b0;
      scan_base_q  <= '0;
      scan_count_q <= '0;
      out_valid_q  <= 1'b0;
      out_idx_q    <= '0;
      out_phase_q  <= 1'b0;
      out_lane_q   <= '0;
      out_end_q    <= 1'b0;
    end else if (abort_i) begin
      scan_q      <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= scan_q;
      if (scan_q) begin
        out_idx_q <= scan_idx_q;
        out_phase_q <= scan_phase_q;
        out_lane_q <= scan_idx_q[1:0];
        out_end_q <= scan_phase_q && (scan_idx_q + 1'b1 == scan_count_q);
        scan_phase_q <= !scan_phase_q;
        if (scan_phase_q) begin
          scan_idx_q <= scan_idx_q + 1'b1;
          if (scan_idx_q + 1'b1 == scan_count_q) begin
            scan_q <= 1'b0;
          end
        end
      end else if (c_final_q && live_i) begin
        scan_q       <= 1'b1;
        scan_idx_q   <= '0;
        scan_phase_q <= 1'b0;
        scan_last_q  <= c_last_q;
        scan_base_q  <= c_base_q;
        scan_count_q <= c_count_q;
      end
    end
  end

  // Lane RAMs
  for (genvar s = 0; s < Lanes; s++) begin : g_lane
    logic             re;
    logic [AddrW-1:0] raddr;

    assign re = a_en_q[s] || (scan_read && scan_idx_q[1:0] == 2'(s));
    assign raddr = a_en_q[s] ? a_addr_q[s] : AddrW'(scan_idx_q >> 2);

    bg_ram_tp #(
        .DEPTH(Depth),
        .WIDTH(WordW)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .we_i   (c_en_q[s]),
        .waddr_i(c_addr_q[s]),
        .wdata_i(c_data_q[s]),
        .re_i   (re),
        .raddr_i(raddr),
        .rdata_o(rdata[s])
    );
  end

  always_comb begin
    logic [WordW-1:0] word;
    word = rdata[out_lane_q];
    item_o = '0;
    item_o.offset = scan_base_q + out_idx_q;
    item_o.code_set = out_phase_q;
    item_o.last = out_end_q && scan_last_q;
    for (int l = 0; l < 2; l++) begin
      for (int p = 0; p < 2; p++) begin
        item_o.sums[l*2+p] = word[((l*2+int'(out_phase_q))*2+p)*AccW+:AccW];
      end
    end
  end

  assign item_valid_o = out_valid_q;
  assign scan_done_o = out_valid_q && out_end_q;
  assign busy_o = head_valid || (a_en_q != '0) || (b_en_q != '0) || (c_en_q != '0) || scan_q
      || out_valid_q || a_final_q || b_final_q || c_final_q;

`ifndef SYNTHESIS
  // Assertions
  a_rsp_with_chunk :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_fire |-> head_valid)
  else $error("bg_acq_accum: tap sums without a chunk");
  a_desc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_ready)
  else $error("bg_acq_accum: chunk descriptor FIFO overflow");
  a_scan_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_read |-> a_en_q == '0)
  else $error("bg_acq_accum: scan read meets a tap sum");
  a_no_ready_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !acq_rsp_ready_o)
  else $error("bg_acq_accum: ready during reset");
`endif

endmodule
