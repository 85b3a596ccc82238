// One bg_ram_sp configuration under random reads and writes, checked against a reference array
module tb_bg_ram_sp_unit #(
    parameter int unsigned        DEPTH        = 64,
    parameter int unsigned        WIDTH        = 32,
    parameter string              IMPL         = "auto",
    parameter int                 EXPECT_MACRO = -1,
    parameter logic        [31:0] SEED         = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned checks_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_ram_sp";
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             req;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  bg_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .IMPL (IMPL)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Implementation chosen at elaboration
  if (EXPECT_MACRO < 0) begin : g_expect_behav
    initial begin
      if (u_dut.UseMacro) bg_fail(Test, $sformatf("%0dx%0d: macro tiling chosen", DEPTH, WIDTH));
    end
  end else begin : g_expect_macro
    initial begin
      if (u_dut.g_macro.Macro != EXPECT_MACRO) begin
        bg_fail(Test, $sformatf(
                "%0dx%0d: macro %0d chosen, expected %0d",
                DEPTH,
                WIDTH,
                u_dut.g_macro.Macro,
                EXPECT_MACRO
                ));
      end
    end
  end

  // Stimulus and reference
  logic        [WIDTH-1:0] model        [DEPTH];
  bit                      known        [DEPTH];
  logic        [WIDTH-1:0] expected;
  bit                      expect_valid;
  int unsigned             checks;
  bg_rng                   rng;

  assign checks_o = checks;

  initial begin
    rng = new(SEED);
    checks = 0;
    expect_valid = 0;
    for (int i = 0; i < DEPTH; i++) known[i] = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        req <= 1'b0;
        we <= 1'b0;
        addr <= '0;
        wdata <= '0;
        expect_valid = 0;
      end else begin
        // Output of the read taken at the previous edge, or the word held since
        if (expect_valid) begin
          if (rdata !== expected) begin
            bg_fail(Test, $sformatf(
                    "%0dx%0d %s: read %h, expected %h", DEPTH, WIDTH, IMPL, rdata, expected));
          end
          checks++;
        end

        // Access taken at this edge
        if (req && we) begin
          model[addr] = wdata;
          known[addr] = 1;
        end
        if (req && !we) begin
          expect_valid = known[addr];
          expected = model[addr];
        end

        // Next access: a few hot addresses, the ends, or anywhere
        req <= rng.chance(75);
        we  <= rng.chance(45);
        case (rng.below(
            4
        ))
          0: addr <= AddrW'(rng.below((DEPTH < 8) ? DEPTH : 8));
          1: addr <= rng.chance(50) ? '0 : AddrW'(DEPTH - 1);
          default: addr <= AddrW'(rng.below(DEPTH));
        endcase
        wdata <= WIDTH'(rng.bits256());
      end
    end
  end

endmodule
