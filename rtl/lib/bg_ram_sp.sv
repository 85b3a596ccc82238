// One-port RAM wrapper. Up to 4,096 bits it is a behavioural array, above that a tiling of
// ASAP7 fakeram macros, picked at elaboration for the smallest footprint. A read returns its
// word one cycle later and rdata_o keeps it until the next read. There is no write mask.
module bg_ram_sp #(
    parameter int unsigned DEPTH  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter string       IMPL   = "auto",
    parameter int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertions sample the reset as data
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // Macro catalogue
  localparam int unsigned FAKERAM7_2048X39 = 0;
  localparam int unsigned FAKERAM7_256X256 = 1;
  localparam int unsigned FAKERAM7_64X256 = 2;
  localparam int unsigned FAKERAM_256X128 = 3;
  localparam int unsigned FAKERAM_256X64 = 4;
  localparam int unsigned FAKERAM7_256X32 = 5;
  localparam int unsigned FAKERAM7_128X64 = 6;
  localparam int unsigned FAKERAM_512X8 = 7;
  localparam int unsigned NumMacros = 8;
  localparam int unsigned BehavMaxBits = 4096;

  function automatic int unsigned macro_depth(int unsigned macro);
    case (macro)
      FAKERAM7_2048X39: return 2048;
      FAKERAM7_64X256: return 64;
      FAKERAM7_128X64: return 128;
      FAKERAM_512X8: return 512;
      default: return 256;
    endcase
  endfunction

  function automatic int unsigned macro_width(int unsigned macro);
    case (macro)
      FAKERAM7_2048X39: return 39;
      FAKERAM7_256X256: return 256;
      FAKERAM7_64X256: return 256;
      FAKERAM_256X128: return 128;
      FAKERAM_256X64: return 64;
      FAKERAM7_256X32: return 32;
      FAKERAM7_128X64: return 64;
      default: return 8;
    endcase
  endfunction

  // Footprint in um^2 from the LEF size plus the 2 um placement halo on every side
  function automatic int unsigned macro_cost(int unsigned macro);
    case (macro)
      FAKERAM7_2048X39: return 4151;
      FAKERAM7_256X256: return 3278;
      FAKERAM7_64X256: return 1892;
      FAKERAM_256X128: return 1823;
      FAKERAM_256X64: return 953;
      FAKERAM7_256X32: return 569;
      FAKERAM7_128X64: return 530;
      default: return 376;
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
      if (req_i && we_i) begin
        mem[addr_i] <= wdata_i;
      end
      if (req_i && !we_i) begin
        rdata_q <= mem[addr_i];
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

    logic [MacroAddrW-1:0] local_addr;
    logic [RowW-1:0] row;
    logic [RowW-1:0] row_q;
    logic [PadW-1:0] wdata_pad;
    /* verilator lint_off UNUSEDSIGNAL */
    // Columns past WIDTH are written with zeros and never used, rows past Rows read as zero
    logic [PadW-1:0] row_rdata[2**RowW];
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [WIDTH-1:0] hold_q;

    // Address split and padding
    if (Rows > 1) begin : g_rows
      assign row = addr_i[ADDR_W-1:MacroAddrW];
      assign local_addr = addr_i[MacroAddrW-1:0];
    end else begin : g_one_row
      assign row = '0;
      always_comb begin
        local_addr = '0;
        local_addr[ADDR_W-1:0] = addr_i;
      end
    end

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      logic ce;
      assign ce = req_i && (Rows == 1 || row == RowW'(r));

      for (genvar c = 0; c < Cols; c++) begin : g_col
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] rd;
        assign wd = wdata_pad[c*MacroWidth+:MacroWidth];
        assign row_rdata[r][c*MacroWidth+:MacroWidth] = rd;

        case (Macro)
          FAKERAM7_2048X39: begin : g_tile
            fakeram7_2048x39 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM7_256X256: begin : g_tile
            fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM7_64X256: begin : g_tile
            fakeram7_64x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM_256X128: begin : g_tile
            fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM_256X64: begin : g_tile
            fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM7_256X32: begin : g_tile
            fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM7_128X64: begin : g_tile
            fakeram7_128x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          FAKERAM_512X8: begin : g_tile
            fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (we_i),
                .addr_in(local_addr),
                .wd_in  (wd),
                .rd_out (rd)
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
        row_q  <= '0;
      end else begin
        read_q <= req_i && !we_i;
        if (req_i && !we_i) begin
          row_q <= row;
        end
      end
    end

    // The macro output is undefined after a write or an idle cycle, so we show the held word then
    assign rdata_o = read_q ? row_rdata[row_q][WIDTH-1:0] : hold_q;

    always_ff @(posedge clk_i) begin
      hold_q <= rdata_o;
    end
  end

`ifndef SYNTHESIS
  initial begin
    a_addr_width :
    assert (ADDR_W == ((DEPTH > 1) ? $clog2(DEPTH) : 1))
    else $error("bg_ram_sp: ADDR_W must keep its default");
    a_impl :
    assert (IMPL == "auto" || IMPL == "behav" || IMPL == "macro")
    else $error("bg_ram_sp: IMPL must be auto, behav or macro");
  end

  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i))
  else $error("bg_ram_sp: unknown request");
  a_we_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(we_i))
  else $error("bg_ram_sp: unknown write enable on a request");

  if (DEPTH != 2 ** ADDR_W) begin : g_range_check
    a_addr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> addr_i < ADDR_W'(DEPTH))
    else $error("bg_ram_sp: address beyond DEPTH");
  end
`endif

endmodule
