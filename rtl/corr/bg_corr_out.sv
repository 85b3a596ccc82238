// Result buffer of the correlator. Descriptors are queued in job order when a job starts; a
// window's accumulators land in one of two banks when each channel finishes, and a descriptor is
// sent once the datapath has completed its job, as 16 point beats or as one beat.
module bg_corr_out #(
    parameter  bg_pkg::bg_cfg_t CFG      = bg_pkg::BG_CFG_DEFAULT,
    parameter  type             job_t    = bg_pkg::bg_job_t,
    parameter  type             rsp_t    = bg_pkg::bg_corr_rsp_t,
    localparam int unsigned     OutBanks = 2
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    // Descriptors in job order
    input  logic                                       desc_valid_i,
    output logic                                       desc_ready_o,
    input  job_t                                       desc_job_i,
    input  bg_pkg::bg_res_e                            desc_res_i,
    input  logic                                       desc_bank_i,
    output logic               [         OutBanks-1:0] obank_free_o,
    // Datapath results
    input  logic                                       dump_valid_i,
    input  logic               [bg_pkg::BG_CHAN_W-1:0] dump_chan_i,
    input  logic                                       dump_bank_i,
    input  bg_pkg::bg_cplx40_t [ bg_pkg::BG_LANES-1:0] dump_acc_i,
    input  logic                                       done_i,
    // Results
    output rsp_t                                       rsp_o,
    output logic                                       rsp_valid_o,
    input  logic                                       rsp_ready_i
);

  import bg_pkg::*;

  localparam int unsigned DescDepth = 4;
  localparam int unsigned CountW = $clog2(DescDepth + 1);

  typedef struct packed {
    job_t    job;
    bg_res_e res;
    logic    bank;
  } desc_t;

  // Descriptor queue
  desc_t desc_in;
  desc_t head;
  logic head_valid;
  logic pop;
  logic [CountW-1:0] queued;
  logic fifo_full;
  logic fifo_empty;
  logic unused_fifo;

  assign unused_fifo = fifo_full ^ fifo_empty;

  assign desc_in = '{job: desc_job_i, res: desc_res_i, bank: desc_bank_i};

  bg_fifo #(
      .T    (desc_t),
      .DEPTH(DescDepth)
  ) u_desc (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (desc_valid_i),
      .in_ready_o (desc_ready_o),
      .in_data_i  (desc_in),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      .count_o    (queued),
      .full_o     (fifo_full),
      .empty_o    (fifo_empty)
  );

  // Result banks
  bg_cplx40_t [1:0][BG_POINTS-1:0] loop0_q;
  bg_cplx40_t [1:0][BG_POINTS-1:0] loop1_q;
  bg_cplx40_t [1:0][BG_POINTS-1:0] loop2;

  always_ff @(posedge clk_i) begin
    if (dump_valid_i) begin
      if (dump_chan_i == BG_CHAN_W'(0)) loop0_q[dump_bank_i] <= dump_acc_i;
      if (dump_chan_i == BG_CHAN_W'(1)) loop1_q[dump_bank_i] <= dump_acc_i;
    end
  end

  if (CFG.e_en) begin : g_loop2
    bg_cplx40_t [1:0][BG_POINTS-1:0] loop2_q;

    always_ff @(posedge clk_i) begin
      if (dump_valid_i && (dump_chan_i == BG_CHAN_W'(2))) loop2_q[dump_bank_i] <= dump_acc_i;
    end

    assign loop2 = loop2_q;
  end else begin : g_no_loop2
    assign loop2 = '0;
  end

  // Completion count and bank ownership
  logic [CountW-1:0] completed_q;
  logic [1:0] busy_q;
  logic [BG_POINT_W-1:0] point_q;
  logic head_window;
  logic beat_last;
  logic load;

  assign head_window = (head.res == BG_RES_OK);
  assign beat_last = !head_window || (point_q == BG_POINT_W'(BG_POINTS - 1));
  assign load = head_valid && (completed_q != '0) && (!rsp_valid_o || rsp_ready_i);
  assign pop = load && beat_last;
  assign obank_free_o = ~busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completed_q <= '0;
      busy_q <= '0;
      point_q <= '0;
    end else begin
      completed_q <= completed_q + CountW'(done_i) - CountW'(pop);
      for (int bank = 0; bank < 2; bank++) begin
        if (desc_valid_i && desc_ready_o && (desc_res_i == BG_RES_OK)
            && (desc_bank_i == bank[0])) begin
          busy_q[bank] <= 1'b1;
        end else if (pop && head_window && (head.bank == bank[0])) begin
          busy_q[bank] <= 1'b0;
        end
      end
      if (load) point_q <= beat_last ? '0 : point_q + 1'b1;
    end
  end

  // Output register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_o <= 1'b0;
    end else if (load) begin
      rsp_valid_o <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      rsp_o.job <= head.job;
      rsp_o.res <= head.res;
      rsp_o.point <= head_window ? point_q : '0;
      rsp_o.last <= beat_last;
      rsp_o.c0 <= head_window ? loop0_q[head.bank][point_q] : '0;
      rsp_o.c1 <= head_window ? loop1_q[head.bank][point_q] : '0;
      rsp_o.c2 <= head_window ? loop2[head.bank][point_q] : '0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_rsp_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("bg_corr_out: result changed while waiting");
  a_no_valid_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !rsp_valid_o)
  else $error("bg_corr_out: result valid during reset");
  a_desc_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_valid_i |-> desc_ready_o)
  else $error("bg_corr_out: descriptor pushed into a full queue");
  a_done_queued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> (completed_q < queued))
  else $error("bg_corr_out: completion without a queued job");
  a_dump_busy_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_valid_i |-> busy_q[dump_bank_i])
  else $error("bg_corr_out: dump into a free bank");
  a_dump_chan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dump_valid_i |-> (dump_chan_i < BG_CHAN_W'(CFG.e_en ? BG_CHANS : BG_LOOPS)))
  else $error("bg_corr_out: dump of a channel that is not built");
  a_start_free_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_i && (desc_res_i == BG_RES_OK) |-> !busy_q[desc_bank_i])
  else $error("bg_corr_out: window started on a busy bank");
`endif

endmodule
