// Pass sequencer of the acquisition unit. It walks the pass as blocks of offsets, then loops, then
// the pulses of the A and B groups, and sends one correlator chunk of 256 fold samples per step.
// A reader fetches up to four consecutive fold entries per cycle into a small sample FIFO, and a
// chunk header is offered only once the FIFO is primed, so the beats that follow have no gaps.
// After the last chunk of a block we wait until the block accumulators have been scanned.
module bg_acq_seq #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type acq_req_t = bg_pkg::bg_acq_req_t,
    parameter type acq_smp_t = bg_pkg::bg_acq_smp_t,
    parameter type desc_t = bg_acq_pkg::acq_chunk_t,
    localparam int unsigned FoldDepth = int'(CFG.fold_depth),
    localparam int unsigned SubAddrW = $clog2(FoldDepth / bg_acq_pkg::ACQ_SUBS),
    localparam int unsigned LenW = $clog2(FoldDepth) + 1,
    localparam int unsigned WordW = bg_acq_pkg::ACQ_WORD_W,
    localparam int unsigned Subs = bg_acq_pkg::ACQ_SUBS
) (
    input logic clk_i,
    input logic rst_ni,
    // Pass control and latched settings
    input logic start_i,
    input logic abort_i,
    input logic bank_i,
    input logic [LenW-1:0] len_i,
    input bg_pkg::bg_acq_mode_e mode_i,
    input logic [bg_acq_pkg::ACQ_PULSES_W-1:0] pulses_i,
    input logic [bg_acq_pkg::ACQ_SPACING_W-1:0] spacing_i,
    input logic [bg_acq_pkg::ACQ_GRI_W+bg_pkg::BG_FRAC_W-1:0] gri_i,
    input logic [bg_acq_pkg::ACQ_CODES-1:0][bg_acq_pkg::ACQ_CODE_W-1:0] codes_i,
    input logic [bg_pkg::BG_LANES-1:0][bg_acq_pkg::ACQ_TAP_W-1:0] taps_i,
    input logic [bg_acq_pkg::ACQ_SHIFT_W-1:0] shift_i,
    output logic busy_o,
    // Fold reader
    output logic rd_bank_o,
    output logic rd_loop_o,
    output logic [Subs-1:0] rd_en_o,
    output logic [Subs-1:0][SubAddrW-1:0] rd_addr_o,
    input logic [Subs-1:0][WordW-1:0] rd_data_i,
    // Correlator chunks
    output logic acq_req_valid_o,
    input logic acq_req_ready_i,
    output acq_req_t acq_req_o,
    output logic acq_smp_valid_o,
    input logic acq_smp_ready_i,
    output acq_smp_t acq_smp_o,
    // Chunk descriptors to the block accumulators, and their scan
    output logic desc_valid_o,
    output desc_t desc_o,
    input logic scan_done_i
);

  import bg_pkg::*;

  localparam int unsigned FifoDepth = 24;
  localparam int unsigned FifoCntW = 5;
  localparam int unsigned ChunkSamples = 256;
  localparam int unsigned PrimeLevel = 12;
  localparam int unsigned HeadLen = 3;
  localparam int unsigned IssueLevel = 16;
  localparam int unsigned PosW = 58;
  localparam int unsigned PartW = WordW / 2;

  // Mode geometry
  logic [2:0] per_beat;
  logic [8:0] nbeats;
  logic [8:0] block_len;

  always_comb begin
    unique case (mode_i)
      BG_ACQ_SUM16: begin
        per_beat  = 3'd1;
        nbeats    = 9'd256;
        block_len = 9'd240;
      end
      BG_ACQ_SUM8: begin
        per_beat  = 3'd2;
        nbeats    = 9'd128;
        block_len = 9'd248;
      end
      default: begin
        per_beat  = 3'd4;
        nbeats    = 9'd64;
        block_len = 9'd252;
      end
    endcase
  end

  // Step state: block base, loop, group, pulse and the pulse position in 2^-32 samples
  logic            issuing_q;
  logic            wait_scan_q;
  logic [LenW-1:0] base_q;
  logic            loop_q;
  logic            group_q;
  logic [     3:0] pulse_q;
  logic [PosW-1:0] pos_q;

  logic            reader_idle;
  logic            sender_idle;
  logic            issue;
  logic [LenW+1:0] base_next;
  logic            last_pulse;
  logic            last_block;
  logic [    21:0] delay_raw;
  logic [LenW-1:0] delay;
  logic [  LenW:0] start_raw;
  logic [LenW-1:0] start_addr;
  logic [     4:0] pulse_count;
  logic            sign_m;
  logic            sign_s;
  logic [LenW-1:0] scan_len;

  assign pulse_count = (pulses_i == '0) ? 5'd1 : (pulses_i > 5'd16) ? 5'd16 : pulses_i;
  assign last_pulse = group_q && (5'(pulse_q) + 1'b1 == pulse_count);
  assign base_next = (LenW + 2)'(base_q) + (LenW + 2)'(block_len);
  assign last_block = base_next >= (LenW + 2)'(len_i);
  assign scan_len = last_block ? len_i - base_q : LenW'(block_len);

  // Pulse delay in fold entries, rounded half up, and the chunk's first entry
  assign delay_raw = 22'((pos_q + (PosW'(1) << 35)) >> 36);
  assign delay = (22'(delay_raw) >= 22'(len_i)) ? LenW'(22'(delay_raw) - 22'(len_i)) :
      LenW'(delay_raw);
  assign start_raw = (LenW + 1)'(base_q) + (LenW + 1)'(delay);
  assign start_addr = (start_raw >= (LenW + 1)'(len_i)) ? LenW'(start_raw - (LenW + 1)'(len_i)) :
      LenW'(start_raw);

  assign sign_m = group_q ? codes_i[1][pulse_q] : codes_i[0][pulse_q];
  assign sign_s = group_q ? codes_i[3][pulse_q] : codes_i[2][pulse_q];

  assign issue = issuing_q && !wait_scan_q && reader_idle && sender_idle && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issuing_q   <= 1'b0;
      wait_scan_q <= 1'b0;
      base_q      <= '0;
      loop_q      <= 1'b0;
      group_q     <= 1'b0;
      pulse_q     <= '0;
      pos_q       <= '0;
    end else if (abort_i) begin
      issuing_q   <= 1'b0;
      wait_scan_q <= 1'b0;
    end else if (start_i) begin
      issuing_q   <= 1'b1;
      wait_scan_q <= 1'b0;
      base_q      <= '0;
      loop_q      <= 1'b0;
      group_q     <= 1'b0;
      pulse_q     <= '0;
      pos_q       <= '0;
    end else begin
      if (scan_done_i) begin
        wait_scan_q <= 1'b0;
      end
      if (issue) begin
        if (5'(pulse_q) + 1'b1 != pulse_count) begin
          pulse_q <= pulse_q + 1'b1;
          pos_q   <= pos_q + {10'd0, spacing_i, 32'd0};
        end else if (!group_q) begin
          group_q <= 1'b1;
          pulse_q <= '0;
          pos_q   <= {2'd0, gri_i};
        end else begin
          group_q <= 1'b0;
          pulse_q <= '0;
          pos_q   <= '0;
          loop_q  <= !loop_q;
          if (loop_q) begin
            base_q <= LenW'(base_next);
            if (last_block) begin
              issuing_q <= 1'b0;
            end else begin
              wait_scan_q <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Chunk descriptor, handed on when the correlator takes the header
  typedef struct packed {
    logic            first;
    logic            loop;
    logic            sign_m;
    logic            sign_s;
    logic            final_chunk;
    logic            last_block;
    logic [LenW-1:0] base;
    logic [LenW-1:0] count;
  } chunk_t;

  chunk_t chunk_q;
  chunk_t chunk_d;

  always_comb begin
    chunk_d.first = !group_q && pulse_q == '0;
    chunk_d.loop = loop_q;
    chunk_d.sign_m = sign_m;
    chunk_d.sign_s = sign_s;
    chunk_d.final_chunk = loop_q && last_pulse;
    chunk_d.last_block = last_block;
    chunk_d.base = base_q;
    chunk_d.count = scan_len;
  end

  // Reader: four consecutive entries of the circle per cycle. Entries past the wrap (0 to 2) may
  // share a sub-RAM with the entries before it, so we take them from a copy of entries 0 to 2 that
  // is read in the issue cycle, while the reader is otherwise idle.
  logic                           rd_active_q;
  logic [    LenW-1:0]            ptr_q;
  logic [         8:0]            remaining_q;
  logic                           rd_loop_q;
  logic [         2:0]            inflight_q;
  logic [    Subs-1:0][      1:0] inflight_sub_q;
  logic [    Subs-1:0]            inflight_head_q;
  logic [FifoCntW-1:0]            count_q;
  logic [    Subs-1:0][      1:0] sub;
  logic [    Subs-1:0][      1:0] entry_low;
  logic [    Subs-1:0]            wrapped;
  logic [         2:0]            take;
  logic                           room;
  logic                           head_rd;
  logic                           head_rd_q;
  logic [ HeadLen-1:0][WordW-1:0] head_q;

  always_comb begin
    for (int k = 0; k < Subs; k++) begin
      logic [LenW:0] raw;
      raw = (LenW + 1)'(ptr_q) + (LenW + 1)'(k);
      wrapped[k] = raw >= (LenW + 1)'(len_i);
      sub[k] = 2'(raw);
      entry_low[k] = 2'(raw) - 2'(len_i);
    end
    take = (remaining_q < 9'(Subs)) ? 3'(remaining_q) : 3'(Subs);
  end

  // Next pointer after four entries wraps like the others
  logic [  LenW:0] ptr_four_raw;
  logic [LenW-1:0] ptr_four;
  assign ptr_four_raw = (LenW + 1)'(ptr_q) + (LenW + 1)'(Subs);
  assign ptr_four = (ptr_four_raw >= (LenW + 1)'(len_i)) ?
      LenW'(ptr_four_raw - (LenW + 1)'(len_i)) : LenW'(ptr_four_raw);

  assign room = (6'(count_q) + 6'(inflight_q)) <= 6'(IssueLevel);
  assign reader_idle = !rd_active_q && inflight_q == '0;
  // The abort is left out of the head read to keep the settings compare off the RAM enables
  assign head_rd = issuing_q && !wait_scan_q && reader_idle && sender_idle;

  // Lanes before the wrap are consecutive entries, so they meet distinct sub-RAMs
  always_comb begin
    rd_en_o   = '0;
    rd_addr_o = '0;
    if (head_rd) begin
      for (int s = 0; s < HeadLen; s++) begin
        rd_en_o[s] = 1'b1;
      end
    end else if (rd_active_q && room) begin
      for (int k = 0; k < Subs; k++) begin
        if (3'(k) < take && !wrapped[k]) begin
          rd_en_o[sub[k]]   = 1'b1;
          rd_addr_o[sub[k]] = SubAddrW'(((LenW + 1)'(ptr_q) + (LenW + 1)'(k)) >> 2);
        end
      end
    end
  end

  assign rd_bank_o = bank_i;
  assign rd_loop_o = rd_active_q ? rd_loop_q : loop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_active_q     <= 1'b0;
      ptr_q           <= '0;
      remaining_q     <= '0;
      rd_loop_q       <= 1'b0;
      inflight_q      <= '0;
      inflight_sub_q  <= '0;
      inflight_head_q <= '0;
      head_rd_q       <= 1'b0;
    end else begin
      inflight_q <= '0;
      head_rd_q  <= head_rd;
      if (issue) begin
        rd_active_q <= 1'b1;
        ptr_q       <= start_addr;
        remaining_q <= 9'(ChunkSamples);
        rd_loop_q   <= loop_q;
      end else if (rd_active_q && room) begin
        inflight_q      <= take;
        inflight_head_q <= wrapped;
        for (int k = 0; k < Subs; k++) begin
          inflight_sub_q[k] <= wrapped[k] ? entry_low[k] : sub[k];
        end
        ptr_q       <= ptr_four;
        remaining_q <= remaining_q - 9'(take);
        if (remaining_q == 9'(take)) begin
          rd_active_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_rd_q) begin
      head_q <= rd_data_i[HeadLen-1:0];
    end
  end

  // Sample FIFO
  bg_cplx16_t [FifoDepth-1:0] fifo_q;
  bg_cplx16_t [FifoDepth-1:0] fifo_d;
  bg_cplx16_t [Subs-1:0] push_data;
  logic [2:0] pop;
  logic smp_fire;

  // The fold count bounds every entry by 2^shift full-scale samples, so the shifted parts fit 16
  // bits and their upper bits are copies of the sign
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bg_cplx16_t scale(logic [WordW-1:0] word,
                                       logic [bg_acq_pkg::ACQ_SHIFT_W-1:0] shift);
    bg_cplx16_t value;
    logic signed [PartW-1:0] re;
    logic signed [PartW-1:0] im;
    re = $signed(word[PartW-1:0]) >>> shift;
    im = $signed(word[WordW-1:PartW]) >>> shift;
    value.re = re[15:0];
    value.im = im[15:0];
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int k = 0; k < Subs; k++) begin
      logic [WordW-1:0] word;
      word = rd_data_i[inflight_sub_q[k]];
      if (inflight_head_q[k]) begin
        word = (inflight_sub_q[k] == 2'd0) ? head_q[0] :
            (inflight_sub_q[k] == 2'd1) ? head_q[1] : head_q[2];
      end
      push_data[k] = scale(word, shift_i);
    end
  end

  assign pop = smp_fire ? per_beat : 3'd0;

  always_comb begin
    logic [FifoCntW-1:0] level;
    fifo_d = fifo_q;
    for (int i = 0; i < FifoDepth; i++) begin
      if (i + int'(pop) < FifoDepth) begin
        fifo_d[i] = fifo_q[i+int'(pop)];
      end
    end
    level = count_q - FifoCntW'(pop);
    for (int k = 0; k < Subs; k++) begin
      if (3'(k) < inflight_q) begin
        fifo_d[level+FifoCntW'(k)] = push_data[k];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q - FifoCntW'(pop) + FifoCntW'(inflight_q);
    end
  end

  always_ff @(posedge clk_i) begin
    fifo_q <= fifo_d;
  end

  // Sender: header once the FIFO is primed, then the beats back to back
  logic       hdr_pending_q;
  logic       beats_active_q;
  logic [8:0] beats_left_q;
  logic       hdr_fire;

  assign acq_req_valid_o = hdr_pending_q && count_q >= FifoCntW'(PrimeLevel);
  assign hdr_fire = acq_req_valid_o && acq_req_ready_i;
  assign acq_smp_valid_o = beats_active_q && count_q >= FifoCntW'(per_beat);
  assign smp_fire = acq_smp_valid_o && acq_smp_ready_i;
  assign sender_idle = !hdr_pending_q && !beats_active_q;

  always_comb begin
    acq_req_o = '0;
    acq_req_o.mode = mode_i;
    acq_req_o.coef = taps_i;
    acq_req_o.nbeats = 16'(nbeats);
    acq_smp_o = '0;
    for (int q = 0; q < 4; q++) begin
      if (3'(q) < per_beat) begin
        acq_smp_o.smp[q] = {fifo_q[q].im, fifo_q[q].re};
      end
    end
    acq_smp_o.last = beats_left_q == 9'd1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_pending_q  <= 1'b0;
      beats_active_q <= 1'b0;
      beats_left_q   <= '0;
      chunk_q        <= '0;
    end else begin
      if (issue) begin
        hdr_pending_q <= 1'b1;
        chunk_q       <= chunk_d;
      end
      if (hdr_fire) begin
        hdr_pending_q  <= 1'b0;
        beats_active_q <= 1'b1;
        beats_left_q   <= nbeats;
      end
      if (smp_fire) begin
        beats_left_q <= beats_left_q - 1'b1;
        if (beats_left_q == 9'd1) begin
          beats_active_q <= 1'b0;
        end
      end
    end
  end

  assign desc_valid_o = hdr_fire;
  always_comb begin
    desc_o = '0;
    desc_o.first = chunk_q.first;
    desc_o.loop = chunk_q.loop;
    desc_o.sign_m = chunk_q.sign_m;
    desc_o.sign_s = chunk_q.sign_s;
    desc_o.final_chunk = chunk_q.final_chunk;
    desc_o.last_block = chunk_q.last_block;
    desc_o.base = $bits(desc_o.base)'(chunk_q.base);
    desc_o.count = $bits(desc_o.count)'(chunk_q.count);
  end
  assign busy_o = issuing_q || !reader_idle || !sender_idle || count_q != '0;

`ifndef SYNTHESIS
  // Bank and loop of the copy of entries 0 to 2
  logic [2:0] head_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_tag_q <= '0;
    end else if (head_rd) begin
      head_tag_q <= {1'b1, bank_i, loop_q};
    end else if (start_i) begin
      head_tag_q <= '0;
    end
  end

  // Assertions
  a_req_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_req_valid_o && !acq_req_ready_i |=> acq_req_valid_o && $stable(
      acq_req_o
  ))
  else $error("bg_acq_seq: header dropped or changed while waiting");
  a_beats_unbroken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beats_active_q |-> acq_smp_valid_o)
  else $error("bg_acq_seq: gap in a chunk's beats");
  a_smp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      acq_smp_valid_o && !acq_smp_ready_i |=> acq_smp_valid_o && $stable(
      acq_smp_o
  ))
  else $error("bg_acq_seq: beat changed while waiting");
  a_fifo_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      6'(count_q) + 6'(inflight_q) <= 6'(FifoDepth))
  else $error("bg_acq_seq: sample FIFO overflow");
  a_no_traffic_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !acq_req_valid_o && !acq_smp_valid_o)
  else $error("bg_acq_seq: chunk traffic during reset");
  a_ptr_in_circle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_active_q |-> ptr_q < len_i)
  else $error("bg_acq_seq: read pointer outside the fold circle");
  a_head_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_head_q != '0 && inflight_q != '0 |-> head_tag_q == {1'b1, bank_i, rd_loop_q})
  else $error("bg_acq_seq: wrapped entries taken from a copy of another bank or loop");
  a_issue_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> count_q == '0)
  else $error("bg_acq_seq: chunk started with samples left over");
`endif

endmodule
