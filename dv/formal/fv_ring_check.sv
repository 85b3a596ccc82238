// Reference model and properties of the whole ring writer, seen from its ports
//
// The model keeps the ring registers, the two input registers, the FIFO fill, RING_WR, next,
// the bursts in flight (live and stale), the records held with their drop marks and the burst
// engine, all from the host section's rules.
// A separate monitor watches the AXI channels alone: bursts accepted on AW, last beats and
// responses, the beat count and the addresses of the bursts not yet answered.
module fv_ring_check
  import bg_host_pkg::*;
#(
    parameter int unsigned FIFO_DEPTH = 2,
    parameter int unsigned ADDR_W     = 40,
    parameter bit          PPM_EN     = 1'b1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         bus_valid_i,
    input  bg_host_req_t                 bus_req_i,
    input  logic                         rsp_valid_i,
    input  bg_host_rsp_t                 rsp_i,
    input  logic                         rec_valid_i,
    input  bg_pkg::bg_rec_t              rec_i,
    input  logic                         rec_ready_i,
    input  logic                         pulse_rec_valid_i,
    input  bg_pkg::bg_rec_t              pulse_rec_i,
    input  logic                         pulse_rec_ready_i,
    input  logic            [       3:0] awid_i,
    input  logic            [ADDR_W-1:0] awaddr_i,
    input  logic            [       7:0] awlen_i,
    input  logic            [       2:0] awsize_i,
    input  logic            [       1:0] awburst_i,
    input  logic            [       3:0] awcache_i,
    input  logic            [       2:0] awprot_i,
    input  logic                         awvalid_i,
    input  logic                         awready_i,
    input  logic            [      63:0] wdata_i,
    input  logic            [       7:0] wstrb_i,
    input  logic                         wlast_i,
    input  logic                         wvalid_i,
    input  logic                         wready_i,
    input  logic            [       1:0] bresp_i,
    input  logic                         bvalid_i,
    input  logic                         bready_i,
    input  logic                         thresh_i,
    input  logic                         err_i,
    input  logic                         ovf_i,
    output logic            [      31:0] wr_o,
    output logic            [      31:0] rd_o,
    output logic            [       2:0] flight_o,
    output logic                         enable_o,
    output logic                         resp_allowed_o
);

  localparam int unsigned MaxFlight = 4;
  localparam int unsigned Beats = 4;
  localparam int unsigned SizeMax = 20;
  localparam int unsigned BaseW = ADDR_W - 5;
  localparam int unsigned FillW = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned Slots = MaxFlight + 1;

  localparam logic [5:0] WordBaseLo = 6'h00;
  localparam logic [5:0] WordBaseHi = 6'h01;
  localparam logic [5:0] WordSize = 6'h02;
  localparam logic [5:0] WordCtrl = 6'h03;
  localparam logic [5:0] WordWr = 6'h04;
  localparam logic [5:0] WordRd = 6'h05;
  localparam logic [5:0] WordThresh = 6'h06;
  localparam logic [5:0] WordFullDrop = 6'h07;
  localparam logic [5:0] WordOvfDrop = 6'h08;
  localparam logic [5:0] WordErrDrop = 6'h09;
  localparam logic [5:0] WordStatus = 6'h0A;

  typedef struct packed {
    logic [3:0]        id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic [3:0]        cache;
    logic [2:0]        prot;
  } aw_t;

  typedef struct packed {
    logic [63:0] data;
    logic [7:0]  strb;
    logic        last;
  } w_t;

  // Model registers
  logic [BaseW-1:0] base_q;
  logic [4:0] size_q;
  logic enable_q;
  logic [31:0] rd_q;
  logic [31:0] thresh_q;
  logic [31:0] full_drop_q;
  logic [31:0] ovf_drop_q;
  logic [31:0] err_drop_q;
  logic a_full_q;
  logic b_full_q;
  logic b_first_q;
  logic [FillW-1:0] fill_q;
  logic [31:0] wr_q;
  logic [31:0] next_q;
  logic [2:0] flight_q;
  logic [2:0] stale_q;
  logic stopped_q;
  logic aw_pend_q;
  logic [2:0] beats_left_q;
  logic [ADDR_W-1:0] aw_addr_q;

  // Register access
  logic sel;
  logic write;
  logic [5:0] word;
  logic [31:0] wdata;
  logic mapped;
  logic refused;
  logic accepted;
  logic rearm;
  logic [63:0] base_full;
  logic [63:0] base_new;
  logic [31:0] value;

  assign sel = bus_valid_i && bus_req_i.tgt == TGT_RING;
  assign write = bus_req_i.write;
  assign word = bus_req_i.addr[7:2];
  assign wdata = bus_req_i.wdata;
  assign base_full = 64'({base_q, 5'b0});
  assign mapped = word <= WordStatus;
  assign refused = write && ((enable_q && (word == WordBaseLo || word == WordBaseHi
      || word == WordSize)) || (word == WordSize && (wdata == '0 || wdata > 32'(SizeMax))));
  assign accepted = sel && write && mapped && !refused;
  assign rearm = accepted && word == WordCtrl && wdata[0];

  always_comb begin
    base_new = base_full;
    if (word == WordBaseLo) base_new[31:5] = wdata[31:5];
    else base_new[63:32] = wdata;
  end

  always_comb begin
    case (word)
      WordBaseLo: value = base_full[31:0];
      WordBaseHi: value = base_full[63:32];
      WordSize: value = 32'(size_q);
      WordCtrl: value = 32'(enable_q);
      WordWr: value = wr_q;
      WordRd: value = rd_q;
      WordThresh: value = thresh_q;
      WordFullDrop: value = full_drop_q;
      WordOvfDrop: value = ovf_drop_q;
      WordErrDrop: value = err_drop_q;
      WordStatus: value = {27'b0, flight_q, stopped_q, enable_q && !stopped_q};
      default: value = '0;
    endcase
  end

  // Input registers and the FIFO fill; when both registers are full, the port that did not move
  // last goes first (the group records at the first tie after reset)
  logic in_a;
  logic in_b;
  logic move_a;
  logic move_b;
  logic moving;
  logic fifo_full;
  logic push;
  logic [1:0] ovf_inc;

  assign in_a = rec_valid_i;
  assign in_b = PPM_EN && pulse_rec_valid_i;
  assign move_a = a_full_q && (!b_full_q || !b_first_q);
  assign move_b = b_full_q && !move_a;
  assign moving = move_a || move_b;
  assign fifo_full = fill_q == FillW'(FIFO_DEPTH);
  assign push = moving && !fifo_full;
  assign ovf_inc = 2'(in_a && a_full_q && !move_a) + 2'(in_b && b_full_q && !move_b)
      + 2'(moving && fifo_full);

  // Head decision in the order of the rule list
  logic [31:0] ring_mask;
  logic [32:0] ring_size;
  logic [31:0] fill;
  logic full;
  logic head_valid;
  logic engine_free;
  logic drop_err;
  logic discard;
  logic drop_full;
  logic take;
  logic pop;

  assign ring_mask = (32'd1 << size_q) - 32'd1;
  assign ring_size = 33'd1 << size_q;
  assign fill = next_q - rd_q;
  assign full = 33'(fill) >= ring_size;
  assign head_valid = fill_q != '0;
  assign engine_free = !aw_pend_q && beats_left_q == '0;
  assign drop_err = head_valid && stopped_q;
  assign discard = head_valid && !stopped_q && !enable_q;
  assign drop_full = head_valid && !stopped_q && enable_q && full;
  assign take = head_valid && !stopped_q && enable_q && !full && flight_q < 3'(MaxFlight)
      && engine_free;
  assign pop = drop_err || discard || drop_full || take;

  function automatic logic [ADDR_W-1:0] slot_addr(logic [63:0] base, logic [31:0] index,
                                                  logic [31:0] mask);
    return ADDR_W'(base) + ADDR_W'({index & mask, 5'b0});
  endfunction

  // Responses, oldest burst first; stale bursts are answered before live ones
  logic resp;
  logic live;
  logic live_ok;
  logic live_err;
  logic resp_drop;

  assign resp = bvalid_i && rst_ni;
  assign live = stale_q == '0;
  assign live_ok = resp && live && bresp_i == 2'b00;
  assign live_err = resp && live && bresp_i != 2'b00;
  assign resp_drop = resp && !(live && bresp_i == 2'b00);

  function automatic logic [31:0] count_next(logic [31:0] count, logic clear, logic [1:0] inc);
    logic [32:0] sum;
    sum = 33'(count) + 33'(inc);
    if (clear) return 32'(inc);
    return sum[32] ? '1 : sum[31:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= 5'd1;
      enable_q <= 1'b0;
      rd_q <= '0;
      thresh_q <= '0;
      full_drop_q <= '0;
      ovf_drop_q <= '0;
      err_drop_q <= '0;
      a_full_q <= 1'b0;
      b_full_q <= 1'b0;
      b_first_q <= 1'b0;
      fill_q <= '0;
      wr_q <= '0;
      next_q <= '0;
      flight_q <= '0;
      stale_q <= '0;
      stopped_q <= 1'b0;
      aw_pend_q <= 1'b0;
      beats_left_q <= '0;
      aw_addr_q <= '0;
    end else begin
      // registers
      if (accepted) begin
        case (word)
          WordBaseLo, WordBaseHi: base_q <= base_new[ADDR_W-1:5];
          WordSize: size_q <= wdata[4:0];
          WordCtrl: enable_q <= wdata[0];
          WordRd: rd_q <= wdata;
          WordThresh: thresh_q <= wdata;
          default: ;
        endcase
      end
      full_drop_q <= count_next(full_drop_q, accepted && word == WordFullDrop, 2'(drop_full));
      ovf_drop_q <= count_next(ovf_drop_q, accepted && word == WordOvfDrop, ovf_inc);
      err_drop_q <= count_next(
          err_drop_q, accepted && word == WordErrDrop, 2'(drop_err) + 2'(resp_drop)
      );

      // input registers and FIFO
      a_full_q <= in_a || (a_full_q && !move_a);
      b_full_q <= in_b || (b_full_q && !move_b);
      if (moving) b_first_q <= move_a;
      fill_q   <= fill_q + FillW'(push) - FillW'(pop);

      // pointers
      flight_q <= flight_q + 3'(take) - 3'(resp);
      if (live_ok) wr_q <= wr_q + 32'd1;
      if (live_err) begin
        stale_q <= flight_q - 3'd1 + 3'(take);
        next_q <= wr_q;
        stopped_q <= 1'b1;
      end else begin
        if (resp && !live) stale_q <= stale_q - 3'd1;
        if (take) next_q <= next_q + 32'd1;
        if (rearm) stopped_q <= 1'b0;
      end

      // burst engine
      if (take) begin
        aw_pend_q <= 1'b1;
        beats_left_q <= 3'(Beats);
        aw_addr_q <= slot_addr(base_full, next_q, ring_mask);
      end else begin
        if (awready_i) aw_pend_q <= 1'b0;
        if (wready_i && beats_left_q != '0) beats_left_q <= beats_left_q - 3'd1;
      end
    end
  end

  assign wr_o = wr_q;
  assign rd_o = rd_q;
  assign flight_o = flight_q;
  assign enable_o = enable_q;

  // Records held: input registers, FIFO (oldest first) and the record in the burst engine. An
  // overflow drop marks the next record to enter the FIFO; a counted drop at the head or of a
  // burst in flight, or a discarded marked record, marks the next record taken.
  localparam int unsigned MarkBit = 41;

  bg_pkg::bg_rec_t a_rec_q;
  bg_pkg::bg_rec_t b_rec_q;
  bg_pkg::bg_rec_t queue_q[FIFO_DEPTH];
  bg_pkg::bg_rec_t queue_left[FIFO_DEPTH];
  bg_pkg::bg_rec_t push_rec;
  bg_pkg::bg_rec_t head;
  bg_pkg::bg_rec_t burst_q;
  logic in_mark_q;
  logic take_mark_q;
  logic [FillW-1:0] fill_left;

  assign head = queue_q[0];

  always_comb begin
    push_rec = move_a ? a_rec_q : b_rec_q;
    push_rec[MarkBit] = push_rec[MarkBit] || in_mark_q;
    fill_left = fill_q - FillW'(pop);
    for (int entry = 0; entry < FIFO_DEPTH; entry++) queue_left[entry] = queue_q[entry];
    if (pop) begin
      for (int entry = 0; entry < FIFO_DEPTH - 1; entry++) queue_left[entry] = queue_q[entry+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_mark_q   <= 1'b0;
      take_mark_q <= 1'b0;
    end else begin
      in_mark_q <= (in_mark_q && !push) || ovf_inc != '0;
      take_mark_q <= !take && (take_mark_q || resp_drop || drop_full || drop_err
          || (discard && head[MarkBit]));
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_a && (!a_full_q || move_a)) a_rec_q <= rec_i;
    if (in_b && (!b_full_q || move_b)) b_rec_q <= pulse_rec_i;
    for (int entry = 0; entry < FIFO_DEPTH; entry++) begin
      queue_q[entry] <= queue_left[entry];
      if (push && fill_left == FillW'(entry)) queue_q[entry] <= push_rec;
    end
    if (take) begin
      burst_q <= head;
      burst_q[MarkBit] <= head[MarkBit] || take_mark_q || resp_drop;
    end
  end

  logic [ 1:0] beat_index;
  logic [63:0] beat_data;

  assign beat_index = 2'(3'(Beats) - beats_left_q);
  assign beat_data  = burst_q[64*beat_index+:64];

  // Expected outputs one cycle after the access or event
  logic sel_q;
  bg_host_rsp_t rsp_exp_q;
  logic err_exp_q;
  logic ovf_exp_q;
  logic thresh_exp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= 1'b0;
      rsp_exp_q <= '0;
      err_exp_q <= 1'b0;
      ovf_exp_q <= 1'b0;
      thresh_exp_q <= 1'b0;
    end else begin
      sel_q <= sel;
      rsp_exp_q.err <= !mapped || refused;
      rsp_exp_q.rdata <= (mapped && !write) ? value : '0;
      err_exp_q <= live_err;
      ovf_exp_q <= drop_full || ovf_inc != '0;
      thresh_exp_q <= thresh_q != '0 && wr_q - rd_q >= thresh_q;
    end
  end

  // AXI monitor: bursts accepted on AW and finished on W but not yet answered, the beat count
  // and the accepted addresses, oldest first
  logic aw_hs;
  logic w_hs;
  logic b_hs;
  logic [2:0] aw_ahead_q;
  logic [2:0] w_ahead_q;
  logic [1:0] beat_q;
  logic [ADDR_W-1:0] addr_q[Slots];
  logic [ADDR_W-1:0] addr_left[Slots];
  logic [2:0] aw_left;

  assign aw_hs = awvalid_i && awready_i;
  assign w_hs = wvalid_i && wready_i;
  assign b_hs = bvalid_i && bready_i;
  assign resp_allowed_o = aw_ahead_q != '0 && w_ahead_q != '0;

  always_comb begin
    aw_left = aw_ahead_q;
    for (int slot = 0; slot < Slots; slot++) addr_left[slot] = addr_q[slot];
    if (b_hs && aw_ahead_q != '0) begin
      aw_left = aw_ahead_q - 3'd1;
      for (int slot = 0; slot < Slots - 1; slot++) addr_left[slot] = addr_q[slot+1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_ahead_q <= '0;
      w_ahead_q <= '0;
      beat_q <= '0;
      for (int slot = 0; slot < Slots; slot++) addr_q[slot] <= '0;
    end else begin
      aw_ahead_q <= aw_left + 3'(aw_hs);
      for (int slot = 0; slot < Slots; slot++) begin
        addr_q[slot] <= addr_left[slot];
        if (aw_hs && aw_left == 3'(slot)) addr_q[slot] <= awaddr_i;
      end
      w_ahead_q <= w_ahead_q + 3'(w_hs && wlast_i) - 3'(b_hs);
      if (w_hs) beat_q <= wlast_i ? 2'd0 : beat_q + 2'd1;
    end
  end

  // Handshake stalls of the previous cycle
  logic aw_stall_q;
  logic w_stall_q;
  aw_t  aw;
  aw_t  aw_exp;
  aw_t  aw_prev_q;
  w_t   w;
  w_t   w_prev_q;

  assign aw = '{awid_i, awaddr_i, awlen_i, awsize_i, awburst_i, awcache_i, awprot_i};
  assign w = '{wdata_i, wstrb_i, wlast_i};
  assign aw_exp = '{4'd0, aw_addr_q, 8'd3, 3'd3, 2'b01, 4'b0011, 3'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_stall_q <= 1'b0;
      w_stall_q  <= 1'b0;
    end else begin
      aw_stall_q <= awvalid_i && !awready_i;
      w_stall_q  <= wvalid_i && !wready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    aw_prev_q <= aw;
    w_prev_q  <= w;
  end

  // Model invariants: the live bursts follow the stale ones at RING_WR, RING_WR + 1 ..., the
  // monitor counts agree with the engine, and RING_WR and next stay within the ring
  logic [2:0] live_count;
  logic [31:0] unread;
  logic model_ok;

  assign live_count = flight_q - stale_q;
  assign unread = wr_q - rd_q;

  always_comb begin
    model_ok = size_q >= 5'd1 && size_q <= 5'(SizeMax) && fill_q <= FillW'(FIFO_DEPTH)
        && stale_q <= flight_q && flight_q <= 3'(MaxFlight)
        && next_q == wr_q + 32'(live_count) && (!stopped_q || live_count == '0)
        && aw_ahead_q == flight_q - 3'(aw_pend_q)
        && w_ahead_q == flight_q - 3'(beats_left_q != '0)
        && beats_left_q <= 3'(Beats) && beat_q == 2'(3'(Beats) - beats_left_q)
        && 33'(unread) <= ring_size && 33'(fill) <= ring_size;
    for (int slot = 0; slot < Slots; slot++) begin
      if (3'(slot) >= stale_q && 3'(slot) < aw_ahead_q && addr_q[slot] != slot_addr(
              base_full, wr_q + 32'(3'(slot) - stale_q), ring_mask
          ))
        model_ok = 1'b0;
    end
    if (aw_pend_q && live_count != '0 && aw_addr_q != slot_addr(
            base_full, next_q - 32'd1, ring_mask
        ))
      model_ok = 1'b0;
  end

  // Properties
  logic p_aw_valid;
  logic p_w_valid;
  logic p_aw_fields;
  logic p_w_fields;
  logic p_w_data;
  logic p_aw_hold;
  logic p_w_hold;
  logic p_outstanding;
  logic p_confirm;
  logic p_rsp;
  logic p_irq;
  logic p_ready;
  logic p_reset;
  logic p_model;

  assign p_aw_valid = awvalid_i == aw_pend_q;
  assign p_w_valid = wvalid_i == (beats_left_q != '0);
  assign p_aw_fields = !awvalid_i || aw == aw_exp;
  assign p_w_fields = !wvalid_i || (wstrb_i == 8'hFF && wlast_i == (beat_q == 2'd3));
  assign p_w_data = !wvalid_i || wdata_i == beat_data;
  assign p_aw_hold = !aw_stall_q || (awvalid_i && aw == aw_prev_q);
  assign p_w_hold = !w_stall_q || (wvalid_i && w == w_prev_q);
  assign p_outstanding = 4'(aw_ahead_q) + 4'(awvalid_i) <= 4'(MaxFlight)
      && 4'(w_ahead_q) + 4'(wvalid_i) <= 4'(MaxFlight);
  assign p_confirm = !live_ok || addr_q[0] == slot_addr(base_full, wr_q, ring_mask);
  assign p_rsp = rsp_valid_i == sel_q && (!sel_q || rsp_i == rsp_exp_q);
  assign p_irq = err_i == err_exp_q && ovf_i == ovf_exp_q && thresh_i == thresh_exp_q;
  assign p_ready = rec_ready_i == rst_ni && pulse_rec_ready_i == rst_ni && bready_i == rst_ni;
  assign p_reset = rst_ni || (!awvalid_i && !wvalid_i);
  assign p_model = model_ok;

`ifdef FORMAL
  always_comb begin
    a_ready : assert (p_ready);
    a_reset : assert (p_reset);
    if (rst_ni) begin
      a_aw_valid : assert (p_aw_valid);
      a_w_valid : assert (p_w_valid);
      a_aw_fields : assert (p_aw_fields);
      a_w_fields : assert (p_w_fields);
      a_w_data : assert (p_w_data);
      a_aw_hold : assert (p_aw_hold);
      a_w_hold : assert (p_w_hold);
      a_outstanding : assert (p_outstanding);
      a_confirm : assert (p_confirm);
      a_rsp : assert (p_rsp);
      a_irq : assert (p_irq);
      a_model : assert (p_model);
    end
  end
`else
  // Readies follow the reset, and no burst is presented in reset
  a_ready :
  assert property (@(posedge clk_i) p_ready)
  else $error("FAIL ring: record or response ready differs from rst_ni");
  a_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !awvalid_i && !wvalid_i)
  else $error("FAIL ring: AW or W valid during reset");

  // The engine presents exactly the bursts taken, from the cycle after the take
  a_aw_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i == aw_pend_q)
  else $error("FAIL ring: awvalid %b, expected %b", awvalid_i, aw_pend_q);
  a_w_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i == (beats_left_q != '0))
  else $error("FAIL ring: wvalid %b with %0d beats left", wvalid_i, beats_left_q);

  // Burst fields, the slot address, and WLAST on the fourth beat
  a_aw_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i |-> aw == aw_exp)
  else
    $error("FAIL ring: AW address %h, expected %h (or a fixed field wrong)", awaddr_i, aw_addr_q);
  a_w_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i |->
      wstrb_i == 8'hFF && wlast_i == (beat_q == 2'd3))
  else $error("FAIL ring: wlast %b on beat %0d, or wstrb %h", wlast_i, beat_q, wstrb_i);

  // Beat k of the burst carries record bits [64k+63:64k], the drop mark included
  a_w_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_w_data)
  else $error("FAIL ring: beat %0d data %h, expected %h", beat_index, wdata_i, beat_data);

  // AW and W hold while stalled
  a_aw_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) awvalid_i && !awready_i |=>
      awvalid_i && $stable(
      aw
  ))
  else $error("FAIL ring: AW changed while stalled");
  a_w_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i && !wready_i |=>
      wvalid_i && $stable(
      w
  ))
  else $error("FAIL ring: W changed while stalled");

  // At most four bursts outstanding on either channel
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_outstanding)
  else
    $error(
        "FAIL ring: %0d bursts outstanding on AW, %0d on W",
        aw_ahead_q + awvalid_i,
        w_ahead_q + wvalid_i
    );

  // A live OKAY confirms the oldest burst, written at the slot of RING_WR
  a_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_ok |-> addr_q[0] == slot_addr(
      base_full, wr_q, ring_mask
  ))
  else $error("FAIL ring: OKAY for address %h while RING_WR is %0d", addr_q[0], wr_q);

  // Register reads (RING_WR, counters, status) and the interrupt causes
  a_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sel |=> rsp_valid_i && rsp_i == $past(
      {!mapped || refused, (mapped && !write) ? value : 32'd0}
  ))
  else $error("FAIL ring: response %h, expected %h", rsp_i, rsp_exp_q);
  a_rsp_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !sel |=> !rsp_valid_i)
  else $error("FAIL ring: response without an access");
  a_irq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=> err_i == $past(
      live_err
  ) && ovf_i == $past(
      drop_full || ovf_inc != '0
  ) && thresh_i == $past(
      thresh_q != '0 && wr_q - rd_q >= thresh_q
  ))
  else
    $error(
        "FAIL ring: err/ovf/thresh %b%b%b, expected %b%b%b",
        err_i,
        ovf_i,
        thresh_i,
        err_exp_q,
        ovf_exp_q,
        thresh_exp_q
    );

  // Shape of the reference and the monitor, kept by construction
  a_model :
  assert property (@(posedge clk_i) disable iff (!rst_ni) p_model)
  else $error("FAIL ring: reference out of shape");
`endif

endmodule
