// Two-port RAM wrapper with one write and one read port on the same clock. Up to 4,096 bits it
// is a behavioural array, above that a tiling of ASAP7 fakeregfile macros. A read returns its
// word one cycle later, rdata_o keeps it until the next read, and a read of the word being
// written in the same cycle returns the old word.
module bg_ram_tp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 64,
    parameter string       IMPL   = "auto",
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro catalogue
  localparam int unsigned FAKEREGFILE_128X64 = 0;
  localparam int unsigned FAKEREGFILE_64X64 = 1;
  localparam int unsigned FAKEREGFILE_32X46 = 2;
  localparam int unsigned NumMacros = 3;
  localparam int unsigned BehavMaxBits = 4096;

  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      FAKEREGFILE_128X64: return 128;
      FAKEREGFILE_64X64: return 64;
      default: return 32;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      FAKEREGFILE_32X46: return 46;
      default: return 64;
    endcase
  endfunction

  // Footprint in um^2 from the LEF size plus the 2 um placement halo on every side
  function automatic int unsigned macro_cost(int unsigned macro);
    case (macro)
      FAKEREGFILE_128X64: return 465;
      FAKEREGFILE_64X64: return 396;
      default: return 210;
    endcase
  endfunction

  function automatic int unsigned tiles(int unsigned need, int unsigned size);
    int unsigned count = 1;
    while (count * size < need) count++;
    return count;
  endfunction

  function automatic int unsigned tiling_cost(int unsigned macro);
    int unsigned rows = tiles(DEPTH, macro_depth(macro));
    int unsigned cols = tiles(WIDTH, macro_width(macro));
    return rows * cols * macro_cost(macro);
  endfunction

  // Ties keep the earlier, larger macro
  function automatic int unsigned pick_macro();
    int unsigned best = 0;
    for (int unsigned macro = 1; macro < NumMacros; macro++) begin
      if (tiling_cost(macro) < tiling_cost(best)) begin
        best = macro;
      end
    end
    return best;
  endfunction

  localparam bit UseMacro = (IMPL == "macro") || (IMPL == "auto" && DEPTH * WIDTH > BehavMaxBits);

  if (!UseMacro) begin : g_behav
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem[waddr_i] <= wdata_i;
      end
      if (re_i) begin
        rdata_q <= mem[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro
    localparam int unsigned Macro = pick_macro();
    localparam int unsigned MacroDepth = macro_depth(Macro);
    localparam int unsigned MacroWidth = macro_width(Macro);
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = tiles(DEPTH, MacroDepth);
    localparam int unsigned Cols = tiles(WIDTH, MacroWidth);
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadW = Cols * MacroWidth;

    logic [MacroAddrW-1:0] wlocal;
    logic [MacroAddrW-1:0] rlocal;
    logic [RowW-1:0] wrow;
    logic [RowW-1:0] rrow;
    logic [RowW-1:0] rrow_q;
    logic [PadW-1:0] wdata_pad;
    logic [MacroWidth-1:0] wmask;
    /* verilator lint_off UNUSEDSIGNAL */
    // Columns past WIDTH are written with zeros and never used, rows past Rows read as zero
    logic [PadW-1:0] row_rdata[2**RowW];
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [WIDTH-1:0] hold_q;

    // Address split and padding
    if (Rows > 1) begin : g_rows
      assign wrow   = waddr_i[ADDR_W-1:MacroAddrW];
      assign rrow   = raddr_i[ADDR_W-1:MacroAddrW];
      assign wlocal = waddr_i[MacroAddrW-1:0];
      assign rlocal = raddr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
      always_comb begin
        wlocal = '0;
        rlocal = '0;
        wlocal[ADDR_W-1:0] = waddr_i;
        rlocal[ADDR_W-1:0] = raddr_i;
      end
    end

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    assign wmask = '1;

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic wen;
      logic ren;
      assign wen = we_i && (Rows == 1 || wrow == RowW'(r));
      assign ren = re_i && (Rows == 1 || rrow == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        case (Macro)
          FAKEREGFILE_128X64: begin : g_tile
            fakeregfile_128x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wlocal),
                .wdata_in (wd),
                .wmask_in (wmask),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rlocal),
                .rdata_out(rd)
            );
          end
          FAKEREGFILE_64X64: begin : g_tile
            fakeregfile_64x64 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wlocal),
                .wdata_in (wd),
                .wmask_in (wmask),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rlocal),
                .rdata_out(rd)
            );
          end
          FAKEREGFILE_32X46: begin : g_tile
            fakeregfile_32x46 u_macro (
                .wclk     (clk_i),
                .wen_in   (wen),
                .waddr_in (wlocal),
                .wdata_in (wd),
                .wmask_in (wmask),
                .rclk     (clk_i),
                .ren_in   (ren),
                .raddr_in (rlocal),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end

    for (genvar r = Rows; r < 2 ** RowW; r++) begin : g_empty_row
      assign row_rdata[r] = '0;
    end

    // Read data select and hold
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
        rrow_q <= '0;
      end else begin
        read_q <= re_i;
        if (re_i) begin
          rrow_q <= rrow;
        end
      end
    end

    // The macro output is undefined after an idle cycle, so we show the held word then
    assign rdata_o = read_q ? row_rdata[rrow_q][WIDTH-1:0] : hold_q;

    always_ff @(posedge clk_i) begin
      hold_q <= rdata_o;
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_addr_width :
    assert (ADDR_W == ((DEPTH > 1) ? $clog2(DEPTH) : 1))
    else $error("bg_ram_tp: ADDR_W must keep its default");
    a_impl :
    assert (IMPL == "auto" || IMPL == "behav" || IMPL == "macro")
    else $error("bg_ram_tp: IMPL must be auto, behav or macro");
  end

  a_enables_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({we_i, re_i}))
  else $error("bg_ram_tp: unknown write or read enable");

  if (DEPTH != 2 ** ADDR_W) begin : g_range_check
    a_waddr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) we_i |-> waddr_i < ADDR_W'(DEPTH))
    else $error("bg_ram_tp: write address beyond DEPTH");
    a_raddr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) re_i |-> raddr_i < ADDR_W'(DEPTH))
    else $error("bg_ram_tp: read address beyond DEPTH");
  end
`endif

endmodule
