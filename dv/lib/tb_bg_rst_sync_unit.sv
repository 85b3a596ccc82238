// One bg_rst_sync depth against a count of rising edges since the last assertion
module tb_bg_rst_sync_unit #(
    parameter int unsigned STAGES = 2
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned releases_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_rst_sync";

  logic rst_out;

  bg_rst_sync #(
      .STAGES(STAGES)
  ) u_dut (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_out)
  );

  // The stimulus never moves the reset within two time units after a clock edge, so each check
  // one unit after an event sees that event alone
  int unsigned highs;
  int unsigned releases;
  time         last_edge;

  assign releases_o = releases;

  initial begin
    highs = 0;
    last_edge = 0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        highs = 0;
        #1;
        if (rst_out !== 1'b0) bg_fail(Test, $sformatf("STAGES %0d: not asserted at once", STAGES));
      end else begin
        last_edge = $time;
        if (highs < STAGES) highs++;
        #1;
        if (rst_out !== (highs >= STAGES)) begin
          bg_fail(
              Test, $sformatf(
              "STAGES %0d: output %b after %0d edges with the input high", STAGES, rst_out, highs));
        end
      end
    end
  end

  // Release only on a clock edge
  initial begin
    releases = 0;
    forever begin
      @(posedge rst_out);
      if ($time != last_edge) begin
        bg_fail(Test, $sformatf("STAGES %0d: released between clock edges", STAGES));
      end
      releases++;
    end
  end

endmodule
