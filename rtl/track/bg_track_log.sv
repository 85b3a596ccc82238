// Base-2 logarithm of a 64-bit value in 2^-12 units, two register stages: the leading one,
// then the eight bits below it through the mantissa table. The input must hold for both.
module bg_track_log (
    input  logic        clk_i,
    input  logic [63:0] value_i,
    output logic [17:0] log_o
);

  logic [ 5:0] lead_q;
  /* verilator lint_off UNUSEDSIGNAL */  // only the eight bits below the leading one are used
  logic [63:0] norm;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [5:0] lead_one(logic [63:0] value);
    logic [5:0] index;
    index = '0;
    for (int i = 0; i < 64; i++) begin
      if (value[i]) index = 6'(i);
    end
    return index;
  endfunction

  assign norm = value_i << (6'd63 - lead_q);

  always_ff @(posedge clk_i) begin
    lead_q <= lead_one(value_i);
    log_o  <= (value_i == '0) ? '0 : {lead_q, bg_track_pkg::log_mant(norm[62:55])};
  end

endmodule
