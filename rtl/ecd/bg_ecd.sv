// Envelope-to-cycle difference unit: measures each group's envelope delay against its carrier,
// filters it per slot and shifts the slot by whole carrier cycles when the filtered value leaves
// the band around the expected ECD. The point pipeline feeds the first divider, whose quotient
// picks the shift of the second fit pass in the refit stage, which feeds the group pipeline;
// headers wait in a FIFO beside them. A group is let in only when it has a place in every FIFO
// and point row up to the update output, so nothing is ever dropped inside the unit.
module bg_ecd #(
    parameter bg_pkg::bg_cfg_t CFG = bg_pkg::BG_CFG_DEFAULT,
    parameter type grp_t = bg_pkg::bg_grp_t,
    parameter type cfgbc_t = bg_pkg::bg_cfgbc_t,
    parameter type glb_t = bg_pkg::bg_glb_t,
    parameter type upd_t = bg_pkg::bg_upd_t,
    parameter type rec_t = bg_pkg::bg_rec_t
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  grp_t          grp_i,
    input  logic          grp_valid_i,
    output logic          grp_ready_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only two shadow words and a few global fields are kept
    input  cfgbc_t        cfg_i,
    input  logic          cfg_valid_i,
    output logic          cfg_ready_o,
    input  glb_t          glb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic   [47:0] inc_i,
    input  logic          tb_event_i,
    output upd_t          upd_o,
    output logic          upd_valid_o,
    input  logic          upd_ready_i,
    output rec_t          rec_o,
    output logic          rec_valid_o
);

  import bg_pkg::*;
  import bg_ecd_pkg::*;

  localparam int unsigned Groups = EcdGroups;
  localparam int unsigned CountW = $clog2(Groups + 1);
  localparam int unsigned UpdDepth = 4;
  localparam int unsigned UpdCountW = $clog2(UpdDepth + 1);

  logic live_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Settings words from the config broadcast
  logic cfg_take;

  assign cfg_ready_o = live_q;
  assign cfg_take = cfg_valid_i && live_q &&
      (cfg_i.word == BG_SW_ECD || cfg_i.word == BG_SW_ECD_EXP);

  // Group admission
  logic              in_group_q;
  logic [CountW-1:0] held_q;
  logic              beat_take;
  logic              group_open;
  logic              point_take;
  logic              group_done;

  assign grp_ready_o = live_q && (in_group_q || held_q < CountW'(Groups));
  assign beat_take   = grp_valid_i && grp_ready_o;
  assign group_open  = beat_take && !in_group_q && grp_i.point == '0;
  assign point_take  = beat_take && (in_group_q || grp_i.point == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_group_q <= 1'b0;
      held_q     <= '0;
    end else begin
      if (point_take) begin
        in_group_q <= !grp_i.last;
      end
      held_q <= held_q + CountW'(group_open) - CountW'(group_done);
    end
  end

  // Headers wait beside the pipelines
  ecd_hdr_t hdr_in;
  ecd_hdr_t hdr_head;
  logic     hdr_valid;

  always_comb begin
    hdr_in              = '0;
    hdr_in.slot         = grp_i.hdr.slot;
    hdr_in.seq          = grp_i.hdr.seq;
    hdr_in.parity       = grp_i.hdr.parity;
    hdr_in.start        = grp_i.hdr.start;
    hdr_in.coast        = grp_i.hdr.coast;
    hdr_in.measured     = grp_i.hdr.measured;
    hdr_in.blanked      = grp_i.hdr.blanked;
    hdr_in.lost         = grp_i.hdr.lost;
    hdr_in.cancelled    = grp_i.hdr.cancelled;
    hdr_in.late         = grp_i.hdr.late;
    hdr_in.g_n          = grp_i.hdr.g.n[15:0];
    hdr_in.g_frac       = grp_i.hdr.g.frac;
    hdr_in.sec          = grp_i.hdr.ts.sec[31:0];
    hdr_in.ns           = grp_i.hdr.ts.ns;
    hdr_in.phase_err    = grp_i.hdr.phase_err;
    hdr_in.phase_step   = grp_i.hdr.phase_step;
    hdr_in.rate         = grp_i.hdr.rate;
    hdr_in.snr          = grp_i.hdr.snr;
    hdr_in.lock         = grp_i.hdr.lock;
    hdr_in.notch        = grp_i.hdr.notch;
    hdr_in.adaptive     = CFG.e_en && grp_i.hdr.adaptive;
    hdr_in.fallback     = CFG.e_en && grp_i.hdr.fallback;
    hdr_in.sig_switch   = CFG.e_en && grp_i.hdr.sig_switch;
    hdr_in.switch_phase = grp_i.hdr.switch_phase;
  end

  logic hdr_in_ready;

  bg_fifo #(
      .T    (ecd_hdr_t),
      .DEPTH(Groups)
  ) u_hdr_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (group_open),
      .in_ready_o (hdr_in_ready),
      .in_data_i  (hdr_in),
      .out_valid_o(hdr_valid),
      .out_ready_i(group_done),
      .out_data_o (hdr_head),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level unused, admission counts groups
      .count_o    (),
      .full_o     (),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Point pipeline
  logic                         dot_valid;
  ecd_dot_t                     dot;
  logic                         x_valid;
  logic        [BG_POINT_W-1:0] x_index;
  logic signed [          31:0] x_value;

  bg_ecd_point u_point (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .pt_valid_i (point_take),
      .pt_index_i (grp_i.point),
      .pt_last_i  (grp_i.last),
      .pt_re_i    (grp_i.c.re),
      .pt_im_i    (grp_i.c.im),
      .pt_phase_i (grp_i.hdr.carrier_phase),
      .pt_sub_i   (grp_i.hdr.sub[31:16]),
      .weight_i   (glb_i.ecd_w),
      .x_valid_o  (x_valid),
      .x_index_o  (x_index),
      .x_o        (x_value),
      .dot_valid_o(dot_valid),
      .dot_o      (dot)
  );

  logic     dot_head_valid;
  logic     dot_in_ready;
  logic     dot_pop;
  ecd_dot_t dot_head;

  bg_fifo #(
      .T    (ecd_dot_t),
      .DEPTH(Groups)
  ) u_dot_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (dot_valid),
      .in_ready_o (dot_in_ready),
      .in_data_i  (dot),
      .out_valid_o(dot_head_valid),
      .out_ready_i(dot_pop),
      .out_data_o (dot_head),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level unused, admission counts groups
      .count_o    (),
      .full_o     (),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Divider operands
  logic                   opnd_valid_q;
  logic     [EcdDotW-1:0] opnd_num_q;
  logic     [EcdDotW-2:0] opnd_den_q;
  ecd_tag_t               opnd_tag_q;
  logic                   div_req_ready;
  logic                   a_positive;

  assign dot_pop    = dot_head_valid && (!opnd_valid_q || div_req_ready);
  assign a_positive = !dot_head.a[EcdDotW-1] && dot_head.a != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      opnd_valid_q <= 1'b0;
    end else if (dot_pop) begin
      opnd_valid_q <= 1'b1;
    end else if (div_req_ready) begin
      opnd_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dot_pop) begin
      opnd_num_q       <= dot_head.b[EcdDotW-1] ? EcdDotW'(-dot_head.b) : EcdDotW'(dot_head.b);
      opnd_den_q       <= a_positive ? dot_head.a[EcdDotW-2:0] : '0;
      opnd_tag_q.b_neg <= dot_head.b[EcdDotW-1];
      opnd_tag_q.a_pos <= a_positive;
      opnd_tag_q.a_log <= log2_floor(dot_head.a[EcdDotW-2:0]);
    end
  end

  // First division
  logic                   div_rsp_valid;
  logic                   div_rsp_ready;
  logic     [EcdQuoW-1:0] div_quo;
  logic                   div_zero;
  logic                   div_overflow;
  ecd_tag_t               div_tag;

  bg_div #(
      .NUM_W (EcdDotW),
      .DEN_W (EcdDotW - 1),
      .QUO_W (EcdQuoW),
      .FRAC_W(EcdFracW),
      .TAG_T (ecd_tag_t)
  ) u_div (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_valid_i   (opnd_valid_q),
      .req_ready_o   (div_req_ready),
      .req_num_i     (opnd_num_q),
      .req_den_i     (opnd_den_q),
      .req_tag_i     (opnd_tag_q),
      .rsp_valid_o   (div_rsp_valid),
      .rsp_ready_i   (div_rsp_ready),
      .rsp_quo_o     (div_quo),
      /* verilator lint_off PINCONNECTEMPTY */  // remainder unused, the quotient is floored
      .rsp_rem_o     (),
      /* verilator lint_on PINCONNECTEMPTY */
      .rsp_div_zero_o(div_zero),
      .rsp_overflow_o(div_overflow),
      .rsp_tag_o     (div_tag)
  );

  // Second pass
  logic     fit_valid;
  ecd_fit_t fit;

  bg_ecd_refit u_refit (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .x_valid_i       (x_valid),
      .x_index_i       (x_index),
      .x_i             (x_value),
      .first_valid_i   (div_rsp_valid),
      .first_ready_o   (div_rsp_ready),
      .first_quo_i     (div_quo),
      .first_overflow_i(div_overflow || div_zero),
      .first_tag_i     (div_tag),
      .weight_i        (glb_i.ecd_w),
      .fit_valid_o     (fit_valid),
      .fit_ready_i     (group_done),
      .fit_o           (fit)
  );

  // Update credits: a group enters the group pipeline only with a place in the update FIFO
  logic    [UpdCountW-1:0] upd_owed_q;
  logic                    group_idle;
  logic                    upd_push;
  logic                    upd_pop;
  logic                    upd_in_ready;
  bg_upd_t                 upd_in;
  bg_upd_t                 upd_head;

  assign group_done = fit_valid && hdr_valid && group_idle && upd_owed_q < UpdCountW'(UpdDepth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_owed_q <= '0;
    end else begin
      upd_owed_q <= upd_owed_q + UpdCountW'(group_done) - UpdCountW'(upd_pop);
    end
  end

  // Group pipeline
  bg_ecd_group #(
      .CFG(CFG)
  ) u_group (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .idle_o     (group_idle),
      .take_i     (group_done),
      .hdr_i      (hdr_head),
      .fit_i      (fit),
      .set_we_i   (cfg_take),
      .set_slot_i (cfg_i.slot),
      .set_exp_i  (cfg_i.word == BG_SW_ECD_EXP),
      .set_data_i (cfg_i.data),
      .div_i      (glb_i.div),
      .inc_i      (inc_i),
      .tb_event_i (tb_event_i),
      .upd_valid_o(upd_push),
      .upd_o      (upd_in),
      .rec_valid_o(rec_valid_o),
      .rec_o      (rec_o)
  );

  bg_fifo #(
      .T    (bg_upd_t),
      .DEPTH(UpdDepth)
  ) u_upd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_push),
      .in_ready_o (upd_in_ready),
      .in_data_i  (upd_in),
      .out_valid_o(upd_valid_o),
      .out_ready_i(upd_ready_i),
      .out_data_o (upd_head),
      /* verilator lint_off PINCONNECTEMPTY */  // fill level unused, admission counts groups
      .count_o    (),
      .full_o     (),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign upd_pop = upd_valid_o && upd_ready_i;
  assign upd_o   = upd_t'(upd_head);

`ifndef SYNTHESIS
  // Admission keeps every FIFO from overflowing
  a_hdr_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) group_open |-> hdr_in_ready)
  else $error("bg_ecd: group admitted with the header FIFO full");
  a_dot_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dot_valid |-> dot_in_ready)
  else $error("bg_ecd: dot products met a full FIFO");
  a_upd_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_push |-> upd_in_ready)
  else $error("bg_ecd: update met a full FIFO");
  a_hdr_with_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fit_valid |-> hdr_valid)
  else $error("bg_ecd: fit without its header");
  a_held_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= CountW'(Groups))
  else $error("bg_ecd: more groups held than the FIFOs take");
  // A new group starts only after the last beat of the previous one
  a_group_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && in_group_q |-> grp_i.point != '0)
  else $error("bg_ecd: new group before the last beat of the previous one");
  a_group_points :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take && in_group_q |-> (grp_i.last == (grp_i.point == 4'd15)))
  else $error("bg_ecd: last flag not on point 15");
  // Handshake rules
  a_upd_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      upd_valid_o && !upd_ready_i |=> upd_valid_o && $stable(
      upd_o
  ))
  else $error("bg_ecd: update changed or dropped while it waited");
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !upd_valid_o && !rec_valid_o && !grp_ready_o &&
      !cfg_ready_o)
  else $error("bg_ecd: valid or ready during reset");
  a_grp_input_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni ##1 !rst_ni |-> !grp_valid_i && !cfg_valid_i)
  else $error("bg_ecd: group or broadcast beat during reset");
  a_grp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grp_valid_i && !grp_ready_o |=> grp_valid_i && $stable(
      grp_i
  ))
  else $error("bg_ecd: group beat changed or dropped while it waited");
`endif

endmodule
