// One bg_fifo configuration with random valid/ready phases, checked against a queue
module tb_bg_fifo_unit #(
    parameter type                T              = logic [7:0],
    parameter int unsigned        DEPTH          = 4,
    parameter int unsigned        FLOP_MAX_DEPTH = 16,
    parameter bit                 EXPECT_RAM     = 0,
    parameter logic        [31:0] SEED           = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned pops_o,
    output int unsigned fulls_o,
    output int unsigned streams_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_fifo";
  localparam int unsigned Width = $bits(T);
  localparam int unsigned CntW = $clog2(DEPTH + 1);
  localparam int unsigned PhaseCycles = 400;

  logic            in_valid;
  logic            in_ready;
  T                in_data;
  logic            out_valid;
  logic            out_ready;
  T                out_data;
  logic [CntW-1:0] count;
  logic            full;
  logic            empty;

  bg_fifo #(
      .T             (T),
      .DEPTH         (DEPTH),
      .FLOP_MAX_DEPTH(FLOP_MAX_DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count),
      .full_o     (full),
      .empty_o    (empty)
  );

  // Storage chosen at elaboration
  initial begin
    if (u_dut.UseRam != EXPECT_RAM) begin
      bg_fail(Test, $sformatf(
              "DEPTH %0d: RAM storage is %0d, expected %0d", DEPTH, u_dut.UseRam, EXPECT_RAM));
    end
  end

  // Stimulus and reference
  T            model       [$];
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned phase_left;
  int unsigned pops;
  int unsigned fulls;
  int unsigned streams;
  bg_rng       rng;

  assign pops_o = pops;
  assign fulls_o = fulls;
  assign streams_o = streams;

  function automatic int unsigned pick_percent();
    case (rng.below(
        5
    ))
      0: return 10;
      1: return 50;
      2: return 90;
      default: return 100;
    endcase
  endfunction

  initial begin
    rng = new(SEED);
    pops = 0;
    fulls = 0;
    streams = 0;
    phase_left = 0;
    in_percent = 100;
    out_percent = 100;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = T'(Width'(0));
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        in_valid  <= 1'b0;
        out_ready <= 1'b0;
        in_data   <= T'(Width'(0));
        model.delete();
      end else begin
        // Outputs against the queue: every stored word is visible, so no bubble and latency 1
        if (count != CntW'(model.size()) || full != (model.size() == DEPTH) ||
            empty != (model.size() == 0) || in_ready != (model.size() != DEPTH)) begin
          bg_fail(Test, $sformatf(
                  "DEPTH %0d: count %0d full %0b empty %0b ready %0b, model %0d",
                  DEPTH,
                  count,
                  full,
                  empty,
                  in_ready,
                  model.size()
                  ));
        end
        if (out_valid != (model.size() != 0)) begin
          bg_fail(Test, $sformatf(
                  "DEPTH %0d: out_valid %0b with %0d words stored", DEPTH, out_valid, model.size()
                  ));
        end
        if (out_valid && out_data !== model[0]) begin
          bg_fail(Test, $sformatf("DEPTH %0d: popped %h, expected %h", DEPTH, out_data, model[0]));
        end

        // Transfers at this edge
        if (full) fulls++;
        if (in_valid && in_ready && out_valid && out_ready) streams++;
        if (out_valid && out_ready) begin
          void'(model.pop_front());
          pops++;
        end
        if (in_valid && in_ready) model.push_back(in_data);

        // Traffic phases: each side 10, 50, 90 or 100 percent active
        if (phase_left == 0) begin
          phase_left  = PhaseCycles;
          in_percent  = pick_percent();
          out_percent = pick_percent();
        end
        phase_left--;

        // A stalled push keeps its word, anything else may change
        if (!(in_valid && !in_ready)) begin
          in_valid <= rng.chance(in_percent);
          in_data  <= T'(Width'(rng.bits256()));
        end
        out_ready <= rng.chance(out_percent);
      end
    end
  end

endmodule
