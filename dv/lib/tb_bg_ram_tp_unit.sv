// One bg_ram_tp configuration under random reads and writes, checked against a reference array
module tb_bg_ram_tp_unit #(
    parameter int unsigned        DEPTH        = 64,
    parameter int unsigned        WIDTH        = 32,
    parameter string              IMPL         = "auto",
    parameter int                 EXPECT_MACRO = -1,
    parameter logic        [31:0] SEED         = 1
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    output int unsigned checks_o,
    output int unsigned collisions_o
);
  import bg_lib_tb_pkg::*;

  localparam string Test = "tb_bg_ram_tp";
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic             we;
  logic [AddrW-1:0] waddr;
  logic [WIDTH-1:0] wdata;
  logic             re;
  logic [AddrW-1:0] raddr;
  logic [WIDTH-1:0] rdata;

  bg_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .IMPL (IMPL)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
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
  int unsigned             collisions;
  bg_rng                   rng;

  assign checks_o = checks;
  assign collisions_o = collisions;

  initial begin
    rng = new(SEED);
    checks = 0;
    collisions = 0;
    expect_valid = 0;
    for (int i = 0; i < DEPTH; i++) known[i] = 0;
    we = 1'b0;
    re = 1'b0;
    waddr = '0;
    raddr = '0;
    wdata = '0;
    forever begin
      @(posedge clk_i or negedge rst_ni);
      if (!rst_ni) begin
        we <= 1'b0;
        re <= 1'b0;
        waddr <= '0;
        raddr <= '0;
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

        // Accesses taken at this edge: the read sees the word before the write
        if (re) begin
          expect_valid = known[raddr];
          expected = model[raddr];
          if (we && waddr == raddr && known[raddr]) collisions++;
        end
        if (we) begin
          model[waddr] = wdata;
          known[waddr] = 1;
        end

        // Next accesses: a few hot addresses, the ends, anywhere, or the same word on both ports
        we <= rng.chance(60);
        re <= rng.chance(60);
        case (rng.below(
            4
        ))
          0: waddr <= AddrW'(rng.below((DEPTH < 8) ? DEPTH : 8));
          1: waddr <= rng.chance(50) ? '0 : AddrW'(DEPTH - 1);
          default: waddr <= AddrW'(rng.below(DEPTH));
        endcase
        case (rng.below(
            5
        ))
          0: raddr <= AddrW'(rng.below((DEPTH < 8) ? DEPTH : 8));
          1: raddr <= rng.chance(50) ? '0 : AddrW'(DEPTH - 1);
          2: raddr <= AddrW'(rng.below(DEPTH));
          default: raddr <= waddr;
        endcase
        wdata <= WIDTH'(rng.bits256());
      end
    end
  end

endmodule
