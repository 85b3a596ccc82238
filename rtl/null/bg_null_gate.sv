// Pulse gate of bg_null. Predicted pulse intervals wait in a 64-entry FIFO in arrival order.
// While a sample scans, every head entry that starts at or before the sample's last input
// sample leaves the FIFO, one per cycle, and a heavy one moves the exclusion end E. The scan
// is over in the first cycle whose head does not qualify, and the sample is excluded when it
// starts at or before E.
module bg_null_gate
  import bg_pkg::*;
  import bg_null_pkg::*;
#(
    parameter type gate_t = bg_pkg::bg_gate_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */  // the slot number plays no part in the gate
    input  gate_t                gate_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 gate_valid_i,
    input  logic                 scan_i,
    input  logic  [BG_IDX_W-1:0] lo_i,
    input  logic  [BG_IDX_W-1:0] hi_i,
    input  logic                 gate_en_i,
    input  logic  [        15:0] thresh_i,
    input  logic  [        11:0] tail_i,
    output logic                 scan_done_o,
    output logic                 exclude_o
);

  // Interval FIFO; an interval that finds it full is dropped
  null_gate_entry_t entry_in;
  null_gate_entry_t head;
  logic             head_valid;
  logic             full;
  logic             push;
  logic             pop;

  assign entry_in = '{first: gate_i.first, last: gate_i.last, power: gate_i.power};
  assign push     = gate_valid_i && !full;

  bg_fifo #(
      .T    (null_gate_entry_t),
      .DEPTH(NullGateDepth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push),
      /* verilator lint_off PINCONNECTEMPTY */  // full_o tells the same
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (entry_in),
      .out_valid_o(head_valid),
      .out_ready_i(pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */  // the fill level is not needed
      .count_o    (),
      .full_o     (full),
      .empty_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Head removal
  logic                head_due;
  logic                heavy;
  logic [BG_IDX_W-1:0] reach;

  assign head_due    = head_valid && idx_le(head.first, hi_i);
  assign pop         = scan_i && head_due;
  assign scan_done_o = scan_i && !head_due;
  assign heavy       = gate_en_i && head.power > BG_POWER_W'({thresh_i, 8'd0});
  assign reach       = head.last + BG_IDX_W'(tail_i);

  // Exclusion end
  logic                seen_q;
  logic [BG_IDX_W-1:0] end_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      end_q  <= '0;
    end else if (pop && heavy && (!seen_q || idx_lt(end_q, reach))) begin
      seen_q <= 1'b1;
      end_q  <= reach;
    end
  end

  assign exclude_o = seen_q && idx_le(lo_i, end_q);

`ifndef SYNTHESIS
  // The scheduler's lead and the FIFO's depth leave room for every interval
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) gate_valid_i |-> !full)
  else $error("bg_null_gate: gate interval dropped, FIFO full");
`endif

endmodule
