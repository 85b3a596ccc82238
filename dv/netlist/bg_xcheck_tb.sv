// Gate-level reset check: every control output of bg_top is known after reset, from unknown state
`timescale 1ns / 1ps

module bg_xcheck_tb;

  localparam int unsigned ResetCycles = 16;
  localparam int unsigned CheckCycles = 2000;
  localparam int unsigned HandshakeLimit = 50;
  localparam int unsigned AdcLatency = 3;
  localparam int unsigned DivReset = 320;
  localparam int unsigned MinStrobes = 4;
  localparam int unsigned ReportLimit = 20;
  localparam logic [31:0] IdValue = 32'h4247_4C4E;

  // Register offsets (global registers)
  localparam logic [15:0] RegId = 16'h000;
  localparam logic [15:0] RegCtrl = 16'h010;
  localparam logic [15:0] RegAdcLat = 16'h018;
  localparam logic [31:0] CtrlAdcEn = 32'h1;

  logic        clk;
  logic        rst_n;
  logic        adc_sample_o;
  logic        adc_valid_i;
  logic [15:0] adc_a_i;
  logic [15:0] adc_b_i;
  logic [15:0] adc_e_i;
  logic [15:0] s_axil_awaddr;
  logic [ 2:0] s_axil_awprot;
  logic        s_axil_awvalid;
  logic        s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [ 3:0] s_axil_wstrb;
  logic        s_axil_wvalid;
  logic        s_axil_wready;
  logic [ 1:0] s_axil_bresp;
  logic        s_axil_bvalid;
  logic        s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic [ 2:0] s_axil_arprot;
  logic        s_axil_arvalid;
  logic        s_axil_arready;
  logic [31:0] s_axil_rdata;
  logic [ 1:0] s_axil_rresp;
  logic        s_axil_rvalid;
  logic        s_axil_rready;
  logic [ 3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [ 7:0] m_axi_awlen;
  logic [ 2:0] m_axi_awsize;
  logic [ 1:0] m_axi_awburst;
  logic [ 3:0] m_axi_awcache;
  logic [ 2:0] m_axi_awprot;
  logic        m_axi_awvalid;
  logic        m_axi_awready;
  logic [63:0] m_axi_wdata;
  logic [ 7:0] m_axi_wstrb;
  logic        m_axi_wlast;
  logic        m_axi_wvalid;
  logic        m_axi_wready;
  logic [ 3:0] m_axi_bid;
  logic [ 1:0] m_axi_bresp;
  logic        m_axi_bvalid;
  logic        m_axi_bready;
  logic        pps_o;
  logic [ 4:0] pps_fine_o;
  logic        irq_o;

  bg_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .adc_sample_o  (adc_sample_o),
      .adc_valid_i   (adc_valid_i),
      .adc_a_i       (adc_a_i),
      .adc_b_i       (adc_b_i),
      .adc_e_i       (adc_e_i),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .pps_o         (pps_o),
      .pps_fine_o    (pps_fine_o),
      .irq_o         (irq_o)
  );

  // Clock, 320 MHz
  initial clk = 1'b0;
  always #1.5625 clk = ~clk;

  // Controls under check, in the order of the report
  localparam int unsigned Controls = 11;
  localparam string ControlNames[Controls] = '{
      "s_axil_awready",
      "s_axil_wready",
      "s_axil_bvalid",
      "s_axil_arready",
      "s_axil_rvalid",
      "m_axi_awvalid",
      "m_axi_wvalid",
      "m_axi_bready",
      "pps_o",
      "irq_o",
      "adc_sample_o"
  };
  logic [Controls-1:0] controls;
  assign controls = {
    adc_sample_o,
    irq_o,
    pps_o,
    m_axi_bready,
    m_axi_wvalid,
    m_axi_awvalid,
    s_axil_rvalid,
    s_axil_arready,
    s_axil_bvalid,
    s_axil_wready,
    s_axil_awready
  };

  // Each cycle's outputs are read at the falling edge, after the rising edge that set them
  bit checking;
  int unsigned checked_cycles;
  int unsigned unknown_cycles;
  int unsigned strobes;
  longint unsigned cycle;
  longint unsigned last_strobe;
  int unsigned first_strobe;

  always @(negedge clk) begin
    cycle <= cycle + 1;
    if (checking) begin
      checked_cycles <= checked_cycles + 1;
      if ($isunknown(controls)) begin
        unknown_cycles <= unknown_cycles + 1;
        for (int i = 0; i < Controls; i++) begin
          if ($isunknown(controls[i]) && unknown_cycles < ReportLimit) begin
            $error("cycle %0d after reset: %s is %b", checked_cycles, ControlNames[i], controls[i]);
          end
        end
      end
      if (adc_sample_o === 1'b1) begin
        if (strobes > 0 && cycle - last_strobe != longint'(DivReset)) begin
          $error("strobe %0d came %0d cycles after the last, not %0d", strobes,
                 cycle - last_strobe, DivReset);
        end
        if (strobes == 0) first_strobe <= checked_cycles;
        strobes <= strobes + 1;
        last_strobe <= cycle;
      end
    end
  end

  // Converter: answers each strobe after AdcLatency cycles with a counting sample
  logic [AdcLatency-1:0] strobe_line;
  always @(posedge clk) begin
    strobe_line <= {strobe_line[AdcLatency-2:0], adc_sample_o === 1'b1};
    adc_valid_i <= strobe_line[AdcLatency-1];
    if (strobe_line[AdcLatency-1]) begin
      adc_a_i <= adc_a_i + 16'd37;
      adc_b_i <= adc_b_i - 16'd53;
      adc_e_i <= adc_e_i + 16'd71;
    end
  end

  // Register slave access
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data);
    int unsigned waited = 0;
    bit aw_taken, w_taken;
    s_axil_awaddr  = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    while (s_axil_awvalid || s_axil_wvalid) begin
      aw_taken = s_axil_awvalid && s_axil_awready === 1'b1;
      w_taken  = s_axil_wvalid && s_axil_wready === 1'b1;
      @(negedge clk);
      if (aw_taken) s_axil_awvalid = 1'b0;
      if (w_taken) s_axil_wvalid = 1'b0;
      if (++waited > HandshakeLimit) begin
        $error("write of 0x%03h: no address or data handshake in %0d cycles", address, waited);
        $finish;
      end
    end
    while (s_axil_bvalid !== 1'b1) begin
      @(negedge clk);
      if (++waited > HandshakeLimit) begin
        $error("write of 0x%03h: no response in %0d cycles", address, waited);
        $finish;
      end
    end
    if (s_axil_bresp !== 2'b00) $error("write of 0x%03h: response %b", address, s_axil_bresp);
    @(negedge clk);
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data);
    int unsigned waited = 0;
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    while (s_axil_arvalid) begin
      if (s_axil_arready === 1'b1) begin
        @(negedge clk);
        s_axil_arvalid = 1'b0;
      end else begin
        @(negedge clk);
      end
      if (++waited > HandshakeLimit) begin
        $error("read of 0x%03h: no address handshake in %0d cycles", address, waited);
        $finish;
      end
    end
    while (s_axil_rvalid !== 1'b1) begin
      @(negedge clk);
      if (++waited > HandshakeLimit) begin
        $error("read of 0x%03h: no data in %0d cycles", address, waited);
        $finish;
      end
    end
    if (s_axil_rresp !== 2'b00) $error("read of 0x%03h: response %b", address, s_axil_rresp);
    data = s_axil_rdata;
    @(negedge clk);
  endtask

  // Stimulus
  logic [31:0] id;

  initial begin
    rst_n          = 1'b0;
    adc_a_i        = '0;
    adc_b_i        = '0;
    adc_e_i        = '0;
    strobe_line    = '0;
    adc_valid_i    = 1'b0;
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    m_axi_awready  = 1'b1;
    m_axi_wready   = 1'b1;
    m_axi_bid      = '0;
    m_axi_bresp    = '0;
    m_axi_bvalid   = 1'b0;
    cycle          = 0;

    repeat (ResetCycles) @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    checking = 1'b1;

    // Unknown data outputs at release show that the run starts from unknown state
    @(negedge clk);
    $display("xcheck: %0d unknown bits on m_axi_wdata, m_axi_awaddr and s_axil_rdata at release",
             $countbits({m_axi_wdata, m_axi_awaddr, s_axil_rdata}, 1'bx, 1'bz));

    // Leave the reset synchronizer, then start the converter at the reset divider
    repeat (3) @(negedge clk);
    axil_read(RegId, id);
    if (id !== IdValue) $error("ID reads 0x%08h, not 0x%08h", id, IdValue);
    axil_write(RegAdcLat, AdcLatency);
    axil_write(RegCtrl, CtrlAdcEn);

    while (checked_cycles < CheckCycles) @(negedge clk);
    checking = 1'b0;
    @(negedge clk);

    if (strobes < MinStrobes) begin
      $error("%0d strobes in %0d cycles, fewer than %0d", strobes, checked_cycles, MinStrobes);
    end
    $display("xcheck: %0d cycles checked after reset, %0d with an unknown control, %0d strobes",
             checked_cycles, unknown_cycles, strobes);
    $display("xcheck: first strobe in cycle %0d after reset", first_strobe);
    if (unknown_cycles == 0 && strobes >= MinStrobes) $display("PASS xcheck");
    else $display("FAIL xcheck");
    $finish;
  end

endmodule
