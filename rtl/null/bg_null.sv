// Adaptive nulling: estimates the three-channel covariance over blocks of 250 kHz samples,
// leaving out samples under strong stations' pulses, and publishes the normalized adjugate of
// the smoothed and loaded covariance at every block end. Beats wait in a small FIFO while the
// sample path is busy, and the sample path and the block-end engine share one pipelined
// multiplier a whole schedule at a time. Without the E channel the unit is a tie-off that holds
// the identity marker.
module bg_null #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type bb_t = bg_pkg::bg_bb_t,
    parameter type glb_t = bg_pkg::bg_glb_t,
    parameter type gate_t = bg_pkg::bg_gate_t,
    parameter type mat_t = bg_pkg::bg_null_mat_t,
    parameter type stat_t = bg_pkg::bg_null_stat_t
) (
    input  logic  clk_i,
    input  logic  rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // only the nulling settings are read
    input  glb_t  glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bb_t   bb_i,
    input  logic  bb_valid_i,
    input  gate_t gate_i,
    input  logic  gate_valid_i,
    output mat_t  mat_o,
    output logic  mat_valid_o,
    output stat_t stat_o
);

  import bg_pkg::*;
  import bg_null_pkg::*;

  if (CFG.e_en) begin : g_null

    // Settings, taken in the first cycle after reset and with the last sample of every block
    logic                        live_q;
    bg_null_cfg_t                cfg_q;
    /* verilator lint_off UNUSEDSIGNAL */  // DEN_E is read by tracking alone
    bg_null_cfg_t                cfg;
    /* verilator lint_on UNUSEDSIGNAL */
    logic         [BG_IDX_W-1:0] m_last_q;
    logic                        block_end;

    // Settings the block end works with
    typedef struct packed {
      bg_null_mode_e mode;
      logic [4:0]    b;
      logic [3:0]    shift;
      logic [3:0]    l;
      logic [3:0]    k;
      logic [16:0]   min;
    } block_cfg_t;

    block_cfg_t block_cfg_q;

    assign cfg = live_q ? cfg_q : glb_i.null_cfg;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        live_q <= 1'b0;
      end else begin
        live_q <= 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cfg_q       <= '0;
        block_cfg_q <= '0;
        m_last_q    <= '0;
      end else begin
        if (!live_q || block_end) begin
          cfg_q <= glb_i.null_cfg;
        end
        if (block_end) begin
          block_cfg_q <= '{
              mode: cfg.mode,
              b: cfg.b,
              shift: cfg.shift,
              l: cfg.l,
              k: cfg.k,
              min: cfg.min
          };
          m_last_q <= bb_i.m[BG_IDX_W-1:0];
        end
      end
    end

    // Multiplier owner, one whole schedule at a time
    typedef enum logic [1:0] {
      OWN_NONE,
      OWN_COV,
      OWN_ENG
    } owner_e;

    owner_e owner_q;
    logic   cov_req;
    logic   cov_valid;
    logic   cov_done;
    logic   eng_req;
    logic   eng_valid;
    logic   eng_done;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_q <= OWN_NONE;
      end else begin
        case (owner_q)
          OWN_NONE: begin
            if (eng_req) begin
              owner_q <= OWN_ENG;
            end else if (cov_req) begin
              owner_q <= OWN_COV;
            end
          end
          OWN_COV: begin
            if (cov_done) begin
              owner_q <= OWN_NONE;
            end
          end
          default: begin
            if (eng_done) begin
              owner_q <= OWN_NONE;
            end
          end
        endcase
      end
    end

    // Multiplier
    logic signed [   NullOpW-1:0] cov_a;
    logic signed [   NullOpW-1:0] cov_b;
    logic                         cov_neg;
    logic                         cov_first;
    logic                         cov_last;
    logic        [NullEntryW-1:0] cov_entry;
    logic signed [   NullOpW-1:0] eng_a;
    logic signed [   NullOpW-1:0] eng_b;
    logic                         eng_neg;
    logic                         eng_first;
    logic                         eng_last;
    logic        [NullEntryW-1:0] eng_entry;
    logic                         sum_valid;
    logic signed [  NullAccW-1:0] sum;
    null_tag_t                    sum_tag;
    logic                         use_eng;

    assign use_eng = owner_q == OWN_ENG;

    bg_null_mul u_mul (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .valid_i    (cov_valid || eng_valid),
        .a_i        (use_eng ? eng_a : cov_a),
        .b_i        (use_eng ? eng_b : cov_b),
        .neg_i      (use_eng ? eng_neg : cov_neg),
        .first_i    (use_eng ? eng_first : cov_first),
        .last_i     (use_eng ? eng_last : cov_last),
        .tag_i      ('{adj: use_eng, entry: use_eng ? eng_entry : cov_entry}),
        .sum_valid_o(sum_valid),
        .sum_o      (sum),
        .sum_tag_o  (sum_tag)
    );

    // Sample path
    logic                                        end_valid;
    logic                                        eng_ready;
    logic        [ NullCountW-1:0]               count;
    logic signed [NullEntries-1:0][NullCovW-1:0] sums;
    logic                                        sums_clear;
    logic                                        sums_read;

    bg_null_cov #(
        .bb_t  (bb_t),
        .gate_t(gate_t)
    ) u_cov (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .bb_i        (bb_i),
        .bb_valid_i  (bb_valid_i),
        .block_exp_i (cfg.b),
        .gate_en_i   (cfg.gate_en),
        .thresh_i    (cfg.thresh),
        .tail_i      (cfg.tail),
        .gate_i      (gate_i),
        .gate_valid_i(gate_valid_i),
        .block_end_o (block_end),
        .mul_req_o   (cov_req),
        .mul_grant_i (owner_q == OWN_COV),
        .mul_valid_o (cov_valid),
        .mul_a_o     (cov_a),
        .mul_b_o     (cov_b),
        .mul_neg_o   (cov_neg),
        .mul_first_o (cov_first),
        .mul_last_o  (cov_last),
        .mul_entry_o (cov_entry),
        .mul_done_o  (cov_done),
        .sum_valid_i (sum_valid && !sum_tag.adj),
        .sum_i       (sum),
        .sum_entry_i (sum_tag.entry),
        .end_valid_o (end_valid),
        .end_ready_i (eng_ready),
        .count_o     (count),
        .sums_o      (sums),
        .sums_read_i (sums_read),
        .sums_clear_i(sums_clear)
    );

    // Block-end engine
    logic                                         eng_skip;
    logic                                         eng_end;
    logic signed [NullEntries-1:0][   NullRW-1:0] rs;
    logic        [   BG_CHANS-1:0][BG_NULL_W-1:0] m_diag;
    bg_cplx16_t  [   BG_CHANS-1:0]                m_off;
    logic                                         rb_sat;
    logic                                         m_sat;
    logic        [   NullMsbW-1:0]                m_exp;
    logic        [    NullSrW-1:0]                r_exp;

    bg_null_engine u_engine (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (end_valid && eng_ready),
        .ready_o     (eng_ready),
        .count_i     (count),
        .block_exp_i (block_cfg_q.b),
        .avg_shift_i (block_cfg_q.shift),
        .load_exp_i  (block_cfg_q.l),
        .min_i       (block_cfg_q.min),
        .sums_i      (sums),
        .sums_clear_o(sums_clear),
        .sums_read_o (sums_read),
        .mul_req_o   (eng_req),
        .mul_grant_i (use_eng),
        .mul_valid_o (eng_valid),
        .mul_a_o     (eng_a),
        .mul_b_o     (eng_b),
        .mul_neg_o   (eng_neg),
        .mul_first_o (eng_first),
        .mul_last_o  (eng_last),
        .mul_entry_o (eng_entry),
        .mul_done_o  (eng_done),
        .sum_valid_i (sum_valid && sum_tag.adj),
        .sum_i       (sum),
        .sum_entry_i (sum_tag.entry),
        .skip_o      (eng_skip),
        .done_o      (eng_end),
        .rs_o        (rs),
        .m_diag_o    (m_diag),
        .m_off_o     (m_off),
        .rb_sat_o    (rb_sat),
        .m_sat_o     (m_sat),
        .m_exp_o     (m_exp),
        .r_exp_o     (r_exp)
    );

    // Publication
    bg_null_pub #(
        .mat_t (mat_t),
        .stat_t(stat_t)
    ) u_pub (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .done_i     (eng_end),
        .skip_i     (eng_skip),
        .mode_i     (block_cfg_q.mode),
        .k_i        (block_cfg_q.k),
        .m_last_i   (m_last_q),
        .rs_i       (rs),
        .m_diag_i   (m_diag),
        .m_off_i    (m_off),
        .rb_sat_i   (rb_sat),
        .m_sat_i    (m_sat),
        .m_exp_i    (m_exp),
        .r_exp_i    (r_exp),
        .mat_o      (mat_o),
        .mat_valid_o(mat_valid_o),
        .stat_o     (stat_o)
    );

`ifndef SYNTHESIS
    // Publication or skip within 400 cycles of the block's last sample
    localparam int unsigned WaitW = $clog2(NullPubLimit + 2);
    logic             waiting_q;
    logic [WaitW-1:0] wait_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q <= 1'b0;
        wait_q    <= '0;
      end else if (block_end) begin
        waiting_q <= 1'b1;
        wait_q    <= WaitW'(1);
      end else if (mat_valid_o || stat_o.skip_evt) begin
        waiting_q <= 1'b0;
      end else if (waiting_q && wait_q <= WaitW'(NullPubLimit)) begin
        wait_q <= wait_q + 1'b1;
      end
    end

    a_pub_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     waiting_q |-> wait_q <= WaitW'(NullPubLimit))
    else $error("bg_null: no publication within %0d cycles of a block end", NullPubLimit);
    a_end_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) block_end |-> !waiting_q)
    else $error("bg_null: block end before the previous one was published");
    a_pub_expected :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mat_valid_o || stat_o.skip_evt |-> waiting_q)
    else $error("bg_null: publication without a block end");

    // Multiplier schedule: one owner, products of the owner only
    a_mul_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(cov_valid && eng_valid))
    else $error("bg_null: both schedules issued a product in one cycle");
    a_mul_cov_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) cov_valid |-> owner_q == OWN_COV)
    else $error("bg_null: covariance product issued without the multiplier");
    a_mul_eng_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) eng_valid |-> owner_q == OWN_ENG)
    else $error("bg_null: adjugate product issued without the multiplier");
    a_mul_owner_busy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (owner_q != OWN_COV || cov_valid) && (owner_q != OWN_ENG || eng_valid))
    else $error("bg_null: a schedule paused while it owned the multiplier");

    // The engine is idle at every block end and reads the block sums before the next block
    // writes them
    a_end_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni) end_valid |-> eng_ready)
    else $error("bg_null: block end waits for the engine");
    a_sums_read_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     sums_read |-> !(sum_valid && !sum_tag.adj))
    else $error("bg_null: block sums written while the engine reads them");

    // Settings within their register ranges
    a_block_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     block_end |-> cfg.b >= 5'(BG_NULL_BLOCK_MIN) && cfg.b <= 5'(BG_NULL_BLOCK_MAX))
    else
      $error(
          "bg_null: block exponent %0d outside %0d to %0d",
          cfg.b,
          BG_NULL_BLOCK_MIN,
          BG_NULL_BLOCK_MAX
      );
    a_mode_legal :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     block_end |-> cfg.mode != bg_null_mode_e'(2'd3))
    else $error("bg_null: mode 3 is not a mode");
`endif

  end else begin : g_none

    // Nothing is built, and the matrix stays the identity marker
    /* verilator lint_off UNUSEDSIGNAL */  // the inputs have no reader in this build
    logic unused;
    assign unused = ^{clk_i, rst_ni, glb_i, bb_i, bb_valid_i, gate_i, gate_valid_i};
    /* verilator lint_on UNUSEDSIGNAL */

    always_comb begin
      mat_o       = '0;
      mat_o.ident = 1'b1;
      for (int chan = 0; chan < BG_CHANS; chan++) begin
        mat_o.diag[chan] = BG_NULL_IDENT_DIAG;
      end
    end

    assign mat_valid_o = 1'b0;
    assign stat_o      = '0;

  end

endmodule
