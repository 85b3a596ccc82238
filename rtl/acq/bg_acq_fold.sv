// Fold buffers of the acquisition unit. Each 62.5 kHz beat of both loops is added into entry e of
// the filling bank, where e counts samples from the start of the current fold interval, whose
// length alternates between floor(L) and ceil(L) under an exact 35-bit fraction. An entry is
// written instead of added the first time an accumulation reaches it, so the banks are never
// cleared. Every bank and loop is split over four one-port RAMs by the low two address bits, so
// the pass reader fetches four consecutive entries per cycle from the bank that is not filling.
module bg_acq_fold #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type bb_t = bg_pkg::bg_bb_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    localparam int unsigned FoldDepth = int'(CFG.fold_depth),
    localparam int unsigned SubDepth = FoldDepth / bg_acq_pkg::ACQ_SUBS,
    localparam int unsigned SubAddrW = $clog2(SubDepth),
    localparam int unsigned LenW = $clog2(FoldDepth) + 1,
    localparam int unsigned WordW = bg_acq_pkg::ACQ_WORD_W,
    localparam int unsigned Subs = bg_acq_pkg::ACQ_SUBS,
    localparam int unsigned LfracW = bg_acq_pkg::ACQ_LFRAC_W,
    localparam int unsigned FoldsW = bg_acq_pkg::ACQ_FOLDS_W,
    localparam int unsigned OriginW = bg_acq_pkg::ACQ_ORIGIN_W
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // 62.5 kHz beats, already qualified by the ready
    input  logic                             bb_valid_i,
    input  bb_t                              bb_i,
    // Null matrix publications
    input  mat_t                             mat_i,
    input  logic                             mat_valid_i,
    // Accumulation control and settings
    input  logic                             run_i,
    input  logic                             restart_i,
    input  logic [   LenW-1:0]               lint_i,
    input  logic [ LfracW-1:0]               lfrac_i,
    input  logic [ FoldsW-1:0]               folds_i,
    input  logic                             swap_ok_i,
    output logic                             done_o,
    output logic                             done_bank_o,
    output logic [OriginW-1:0]               done_origin_o,
    // Pass reader, data one cycle after the enables
    input  logic                             rd_bank_i,
    input  logic                             rd_loop_i,
    input  logic [   Subs-1:0]               rd_en_i,
    input  logic [   Subs-1:0][SubAddrW-1:0] rd_addr_i,
    output logic [   Subs-1:0][   WordW-1:0] rd_data_o
);

  import bg_pkg::*;

  localparam int unsigned PartW = WordW / 2;

  typedef struct packed {
    logic            bank;
    logic [LenW-1:0] addr;
    logic            first;
    bg_cplx16_t      x0;
    bg_cplx16_t      x1;
  } op_t;

  // Accumulation state
  logic               fill_bank_q;
  logic [   LenW-1:0] entry_q;
  logic [ FoldsW-1:0] fold_q;
  logic [ LfracW-1:0] phi_q;
  logic [   LenW-1:0] reach_q;
  logic [OriginW-1:0] origin_q;
  logic [   LenW-1:0] fold_len;
  logic               beat;
  logic               fold_end;
  logic               accum_end;

  assign beat = bb_valid_i && run_i && !restart_i;
  assign fold_len = lint_i + LenW'(phi_q < lfrac_i);
  assign fold_end = (entry_q + 1'b1 == fold_len);
  assign accum_end = fold_end && (fold_q + 1'b1 == folds_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q  <= '0;
      fold_q   <= '0;
      phi_q    <= '0;
      reach_q  <= '0;
      origin_q <= '0;
    end else if (restart_i) begin
      entry_q <= '0;
      fold_q  <= '0;
      phi_q   <= '0;
      reach_q <= '0;
    end else if (beat) begin
      if (entry_q == '0 && fold_q == '0) begin
        origin_q <= bb_i.m[OriginW-1:0];
      end
      if (entry_q >= reach_q) begin
        reach_q <= entry_q + 1'b1;
      end
      if (accum_end) begin
        entry_q <= '0;
        fold_q  <= '0;
        phi_q   <= '0;
        reach_q <= '0;
      end else if (fold_end) begin
        entry_q <= '0;
        fold_q  <= fold_q + 1'b1;
        phi_q   <= phi_q - lfrac_i;
      end else begin
        entry_q <= entry_q + 1'b1;
      end
    end
  end

  // Fold input: the counted beat itself, or three cycles later with the nulling product
  logic                     in_valid;
  logic       [   LenW-1:0] in_addr;
  logic                     in_first;
  logic                     in_final;
  bg_cplx16_t               in_x0;
  bg_cplx16_t               in_x1;
  logic       [OriginW-1:0] wr_origin;

  if (CFG.e_en) begin : g_null
    typedef struct packed {
      logic [LenW-1:0] addr;
      logic            first;
      logic            final_write;
    } ctl_t;

    localparam int unsigned Delay = 3;

    logic [  Delay-1:0] dvalid_q;
    ctl_t [  Delay-1:0] dctl_q;
    logic [OriginW-1:0] fin_origin_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dvalid_q <= '0;
        dctl_q <= '0;
        fin_origin_q <= '0;
      end else begin
        dvalid_q <= {dvalid_q[Delay-2:0], beat};
        if (beat) begin
          dctl_q[0] <= '{addr: entry_q, first: entry_q >= reach_q, final_write: accum_end};
        end
        for (int d = 1; d < Delay; d++) begin
          if (dvalid_q[d-1]) begin
            dctl_q[d] <= dctl_q[d-1];
          end
        end
        // A restart turns a last write still in the product into an ordinary one
        if (restart_i) begin
          for (int d = 0; d < Delay; d++) begin
            dctl_q[d].final_write <= 1'b0;
          end
        end
        // The next accumulation may set its origin before this one's last write
        if (beat && accum_end) begin
          fin_origin_q <= origin_q;
        end
      end
    end

    bg_acq_null #(
        .bb_t (bb_t),
        .mat_t(mat_t)
    ) u_null (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .mat_i      (mat_i),
        .mat_valid_i(mat_valid_i),
        .beat_i     (beat),
        .first_i    (entry_q == '0 && fold_q == '0),
        .bb_i       (bb_i),
        .z0_o       (in_x0),
        .z1_o       (in_x1)
    );

    assign in_valid  = dvalid_q[Delay-1];
    assign in_addr   = dctl_q[Delay-1].addr;
    assign in_first  = dctl_q[Delay-1].first;
    assign in_final  = dctl_q[Delay-1].final_write;
    assign wr_origin = fin_origin_q;
  end else begin : g_direct
    assign in_valid  = beat;
    assign in_addr   = entry_q;
    assign in_first  = entry_q >= reach_q;
    assign in_final  = accum_end;
    assign in_x0     = bb_i.loop0;
    assign in_x1     = bb_i.loop1;
    assign wr_origin = origin_q;

    /* verilator lint_off UNUSEDSIGNAL */  // the loops go to the fold unchanged in this build
    logic unused_mat;
    assign unused_mat = mat_valid_i ^ (^mat_i) ^ (^bb_i.loop2);
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Read, add, write pipeline
  op_t                                                 op1_q;
  op_t                                                 op2_q;
  logic                                                final1_q;
  logic                                                final2_q;
  logic                                                bank3_q;
  logic [SubAddrW+1:0]                                 addr3_q;
  logic                                                final3_q;
  logic                                                valid1_q;
  logic                                                valid2_q;
  logic                                                valid3_q;
  logic [ OriginW-1:0]                                 origin3_q;
  logic [   WordW-1:0]                                 wdata0_q;
  logic [   WordW-1:0]                                 wdata1_q;
  logic [         1:0][Subs-1:0][WordW-1:0]            bank_data;
  logic [         1:0][     1:0][ Subs-1:0][WordW-1:0] ram_rdata;
  logic [   WordW-1:0]                                 sum0;
  logic [   WordW-1:0]                                 sum1;

  function automatic logic [WordW-1:0] add_word(logic [WordW-1:0] old, bg_cplx16_t x, logic first);
    logic signed [PartW-1:0] re;
    logic signed [PartW-1:0] im;
    re = PartW'(x.re);
    im = PartW'(x.im);
    if (!first) begin
      re = re + $signed(old[PartW-1:0]);
      im = im + $signed(old[WordW-1:PartW]);
    end
    return {im, re};
  endfunction

  assign sum0 = add_word(ram_rdata[op2_q.bank][0][op2_q.addr[1:0]], op2_q.x0, op2_q.first);
  assign sum1 = add_word(ram_rdata[op2_q.bank][1][op2_q.addr[1:0]], op2_q.x1, op2_q.first);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_q <= 1'b0;
      valid2_q <= 1'b0;
      valid3_q <= 1'b0;
      final1_q <= 1'b0;
      final2_q <= 1'b0;
      final3_q <= 1'b0;
    end else begin
      valid1_q <= in_valid;
      valid2_q <= valid1_q;
      valid3_q <= valid2_q;
      if (in_valid) begin
        final1_q <= in_final;
      end
      if (valid1_q) begin
        final2_q <= final1_q;
      end
      if (valid2_q) begin
        final3_q <= final2_q;
      end
      // A restart turns the old accumulation's last write into an ordinary one
      if (restart_i) begin
        final1_q <= 1'b0;
        final2_q <= 1'b0;
        final3_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid) begin
      op1_q <= '{bank: fill_bank_q, addr: in_addr, first: in_first, x0: in_x0, x1: in_x1};
    end
    if (valid1_q) begin
      op2_q <= op1_q;
    end
    if (valid2_q) begin
      bank3_q <= op2_q.bank;
      addr3_q <= op2_q.addr[SubAddrW+1:0];
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      wdata0_q  <= sum0;
      wdata1_q  <= sum1;
      origin3_q <= wr_origin;
    end
  end

  // Swap at the last write of an accumulation
  logic done_q;
  logic done_bank_q;
  logic [OriginW-1:0] done_origin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_bank_q   <= 1'b0;
      done_q        <= 1'b0;
      done_bank_q   <= 1'b0;
      done_origin_q <= '0;
    end else begin
      done_q <= 1'b0;
      if (valid3_q && final3_q && run_i && !restart_i && swap_ok_i) begin
        fill_bank_q   <= !fill_bank_q;
        done_q        <= 1'b1;
        done_bank_q   <= bank3_q;
        done_origin_q <= origin3_q;
      end
    end
  end

  assign done_o = done_q;
  assign done_bank_o = done_bank_q;
  assign done_origin_o = done_origin_q;

  // RAMs: bank k, loop l, sub-RAM s holds entries with address mod 4 equal to s
  logic rd_bank_q;
  logic rd_loop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_bank_q <= 1'b0;
      rd_loop_q <= 1'b0;
    end else if (rd_en_i != '0) begin
      rd_bank_q <= rd_bank_i;
      rd_loop_q <= rd_loop_i;
    end
  end

  for (genvar k = 0; k < 2; k++) begin : g_bank
    for (genvar l = 0; l < 2; l++) begin : g_loop
      for (genvar s = 0; s < Subs; s++) begin : g_sub
        logic                fold_rd;
        logic                fold_wr;
        logic                pass_rd;
        logic                req;
        logic                we;
        logic [SubAddrW-1:0] addr;
        logic [   WordW-1:0] wdata;

        assign fold_rd = valid1_q && op1_q.bank == 1'(k) && op1_q.addr[1:0] == 2'(s);
        assign fold_wr = valid3_q && bank3_q == 1'(k) && addr3_q[1:0] == 2'(s);
        assign pass_rd = rd_en_i[s] && rd_bank_i == 1'(k) && rd_loop_i == 1'(l);

        always_comb begin
          req   = fold_rd || fold_wr || pass_rd;
          we    = fold_wr;
          wdata = (l == 0) ? wdata0_q : wdata1_q;
          if (fold_wr) begin
            addr = addr3_q[SubAddrW+1:2];
          end else if (fold_rd) begin
            addr = op1_q.addr[SubAddrW+1:2];
          end else begin
            addr = rd_addr_i[s];
          end
        end

        bg_ram_sp #(
            .DEPTH(SubDepth),
            .WIDTH(WordW)
        ) u_ram (
            .clk_i  (clk_i),
            .rst_ni (rst_ni),
            .req_i  (req),
            .we_i   (we),
            .addr_i (addr),
            .wdata_i(wdata),
            .rdata_o(ram_rdata[k][l][s])
        );
      end
    end
  end

  for (genvar s = 0; s < Subs; s++) begin : g_out
    assign bank_data[0][s] = ram_rdata[rd_bank_q][0][s];
    assign bank_data[1][s] = ram_rdata[rd_bank_q][1][s];
    assign rd_data_o[s] = bank_data[rd_loop_q][s];
  end

`ifndef SYNTHESIS
  // Sub-RAMs of the pass reader's bank that the fold pipeline reads or writes
  logic [Subs-1:0] fold_touch;

  always_comb begin
    fold_touch = '0;
    if (valid1_q && op1_q.bank == rd_bank_i) fold_touch[op1_q.addr[1:0]] = 1'b1;
    if (valid3_q && bank3_q == rd_bank_i) fold_touch[addr3_q[1:0]] = 1'b1;
  end

  // Assertions
  a_pass_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fold_touch & rd_en_i) == '0)
  else $error("bg_acq_fold: pass read of the bank that is folding");
  a_beat_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bb_valid_i |=> !bb_valid_i [* 3])
  else $error("bg_acq_fold: 62.5 kHz beats closer than four cycles");
  a_entry_in_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> entry_q < LenW'(FoldDepth))
  else $error("bg_acq_fold: entry beyond the fold depth");
  a_pipe_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(valid1_q && valid3_q))
  else $error("bg_acq_fold: read and write of one fold pipeline collide");
`endif

endmodule
