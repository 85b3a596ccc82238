// Random numbers and reporting for the library testbenches
package bg_lib_tb_pkg;

  // xorshift32, so a seed gives the same stimulus on every simulator
  /* verilator lint_off DECLFILENAME */
  // The generator class lives in the testbench package
  class bg_rng;
    /* verilator lint_on DECLFILENAME */
    logic [31:0] state;

    function new(logic [31:0] seed);
      state = seed ^ 32'h9e37_79b9;
      if (state == '0) state = 32'h1;
    endfunction

    function logic [31:0] next();
      state = state ^ (state << 13);
      state = state ^ (state >> 17);
      state = state ^ (state << 5);
      return state;
    endfunction

    function logic [63:0] next64();
      logic [31:0] high = next();
      return {high, next()};
    endfunction

    // Uniform in 0 .. count - 1
    function int unsigned below(int unsigned count);
      logic [63:0] product = 64'(next()) * 64'(count);
      return int'(product >> 32);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function logic [255:0] bits256();
      logic [255:0] value;
      for (int word = 0; word < 8; word++) value[word*32+:32] = next();
      return value;
    endfunction
  endclass

  function automatic void bg_fail(string test, string reason);
    $display("FAIL %s: %s", test, reason);
    $fatal(1);
  endfunction

  function automatic void bg_pass(string test);
    $display("PASS %s", test);
  endfunction

endpackage
