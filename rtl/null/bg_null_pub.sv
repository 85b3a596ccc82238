// Publication of bg_null: at every block end the mode of the ending block picks the matrix (the
// identity marker, the new M or the last one again), stamped with the block's m_last and K. A
// skipped block publishes nothing in RUN only. The snapshot state for the host follows every block
// that was not skipped, in its publication cycle.
module bg_null_pub
  import bg_pkg::*;
  import bg_null_pkg::*;
#(
    parameter type mat_t  = bg_pkg::bg_null_mat_t,
    parameter type stat_t = bg_pkg::bg_null_stat_t
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           done_i,
    input  logic                                           skip_i,
    input  bg_null_mode_e                                  mode_i,
    input  logic          [            3:0]                k_i,
    input  logic          [   BG_IDX_W-1:0]                m_last_i,
    input  logic signed   [NullEntries-1:0][   NullRW-1:0] rs_i,
    input  logic          [   BG_CHANS-1:0][BG_NULL_W-1:0] m_diag_i,
    input  bg_cplx16_t    [   BG_CHANS-1:0]                m_off_i,
    input  logic                                           rb_sat_i,
    input  logic                                           m_sat_i,
    input  logic          [   NullMsbW-1:0]                m_exp_i,
    input  logic          [    NullSrW-1:0]                r_exp_i,
    output mat_t                                           mat_o,
    output logic                                           mat_valid_o,
    output stat_t                                          stat_o
);

  // Identity marker, also the matrix after reset
  mat_t ident;

  always_comb begin
    ident       = '0;
    ident.ident = 1'b1;
    for (int chan = 0; chan < BG_CHANS; chan++) begin
      ident.diag[chan] = BG_NULL_IDENT_DIAG;
    end
  end

  // Matrix by mode
  mat_t mat_q;
  mat_t mat_d;
  logic mat_valid_q;
  logic publish;

  // OFF and HOLD publish at a skipped block end too, so a mode change always reaches the users
  assign publish = done_i || skip_i && mode_i != BG_NULL_RUN;

  always_comb begin
    case (mode_i)
      BG_NULL_RUN: begin
        mat_d      = '0;
        mat_d.sat  = rb_sat_i || m_sat_i;
        mat_d.diag = m_diag_i;
        mat_d.off  = m_off_i;
      end
      BG_NULL_HOLD: mat_d = mat_q;
      default: mat_d = ident;
    endcase
    mat_d.m_last = m_last_i;
    mat_d.k      = k_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mat_q       <= ident;
      mat_valid_q <= 1'b0;
    end else begin
      if (publish) begin
        mat_q <= mat_d;
      end
      mat_valid_q <= publish;
    end
  end

  assign mat_o       = mat_q;
  assign mat_valid_o = mat_valid_q;

  // Snapshot state and events
  logic signed [  NullRW-1:0] r_q        [NullEntries];
  logic        [NullMsbW-1:0] m_exp_q;
  logic        [ NullSrW-1:0] r_exp_q;
  logic                       sat_evt_q;
  logic                       skip_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int entry = 0; entry < NullEntries; entry++) begin
        r_q[entry] <= '0;
      end
      m_exp_q    <= '0;
      r_exp_q    <= '0;
      sat_evt_q  <= 1'b0;
      skip_evt_q <= 1'b0;
    end else begin
      if (done_i) begin
        for (int entry = 0; entry < NullEntries; entry++) begin
          r_q[entry] <= rs_i[entry];
        end
        m_exp_q <= m_exp_i;
        r_exp_q <= r_exp_i;
      end
      sat_evt_q  <= done_i && (rb_sat_i || m_sat_i);
      skip_evt_q <= skip_i;
    end
  end

  always_comb begin
    stat_o = '0;
    for (int chan = 0; chan < BG_CHANS; chan++) begin
      stat_o.r_diag[chan] = r_q[chan];
    end
    stat_o.r_off[BG_OFF_01] = '{re: r_q[Ent01Re], im: r_q[Ent01Im]};
    stat_o.r_off[BG_OFF_02] = '{re: r_q[Ent02Re], im: r_q[Ent02Im]};
    stat_o.r_off[BG_OFF_12] = '{re: r_q[Ent12Re], im: r_q[Ent12Im]};
    stat_o.mat              = mat_q;
    stat_o.m_exp            = m_exp_q;
    stat_o.r_exp            = r_exp_q;
    stat_o.pub_evt          = mat_valid_q;
    stat_o.sat_evt          = sat_evt_q;
    stat_o.skip_evt         = skip_evt_q;
  end

`ifndef SYNTHESIS
  a_done_or_skip :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(done_i && skip_i))
  else $error("bg_null_pub: a block both published and skipped");
`endif

endmodule
