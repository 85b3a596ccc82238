// Body of the register map test, shared by the default and the reduced build
// Registers of blocks 0x0000 to 0x0AFF, and slot-region addresses that need no template port
logic [15:0] map_addrs[$];

function automatic bit skip_addr(logic [15:0] addr);
  // Templates and shadow words are covered by the commit test
  return (addr >= 16'h4000 && addr < 16'h6000) || (addr >= 16'h1000 && addr < 16'h1800);
endfunction

task automatic sweep_reads();
  for (int a = 0; a < 16'h0B00; a += 4) check_read(16'(a));
  for (int a = 16'h1800; a < 16'h1810; a += 4) check_read(16'(a));
  for (int a = 16'h2000; a < 16'h2040; a += 4) check_read(16'(a));
  for (int a = 16'h2400; a < 16'h2440; a += 4) check_read(16'(a));
  for (int a = 16'h23F0; a < 16'h2410; a += 4) check_read(16'(a));
  for (int a = 16'h3000; a < 16'h3090; a += 4) check_read(16'(a));
  for (int k = 0; k < 200; k++) begin
    logic [15:0] addr;
    addr = 16'($urandom) & 16'hFFFC;
    if (!skip_addr(addr)) check_read(addr);
  end
endtask

// Time-base strobes seen on tb_cmd_o
int strobe_count = 0;
int strobe_which = -1;
bg_tb_cmd_t strobe_cmd;
always @(posedge clk) begin
  if (rst_n) begin
    automatic
    int
    n = int'(tb_cmd.load) + int'(tb_cmd.step) + int'(tb_cmd.slew)
          + int'(tb_cmd.inc_set) + int'(tb_cmd.slew_stop);
    if (n > 1) fail("several time-base strobes in one cycle");
    if (n == 1) begin
      strobe_count++;
      strobe_which = tb_cmd.load ? 0 : tb_cmd.step ? 1 : tb_cmd.slew ? 2 : tb_cmd.inc_set ? 3 : 4;
      strobe_cmd   = tb_cmd;
    end
  end
end

task automatic check_tb_cmd_operands();
  int v;
  int r;
  longint sec;
  r   = hm_read(16'h110, v);
  sec = longint'(unsigned'(v));
  r   = hm_read(16'h114, v);
  sec = sec | (longint'(v) << 32);
  if (strobe_cmd.load_time.sec != 48'(sec)) fail("load_time.sec operand");
  r = hm_read(16'h118, v);
  if (strobe_cmd.load_time.ns != 32'(v)) fail("load_time.ns operand");
  r = hm_read(16'h11C, v);
  if (strobe_cmd.load_time.frac != 16'(v)) fail("load_time.frac operand");
  r = hm_read(16'h120, v);
  if (strobe_cmd.step_val[47:16] != 32'(v)) fail("step_val ns operand");
  r = hm_read(16'h124, v);
  if (strobe_cmd.step_val[15:0] != 16'(v)) fail("step_val frac operand");
  r = hm_read(16'h104, v);
  if (strobe_cmd.inc[31:0] != 32'(v)) fail("inc frac operand");
  r = hm_read(16'h108, v);
  if (strobe_cmd.inc[47:32] != 16'(v)) fail("inc ns operand");
  r = hm_read(16'h128, v);
  if (strobe_cmd.slew_inc[31:0] != 32'(v)) fail("slew_inc frac operand");
  r = hm_read(16'h12C, v);
  if (strobe_cmd.slew_inc[47:32] != 16'(v)) fail("slew_inc ns operand");
  r = hm_read(16'h130, v);
  if (strobe_cmd.slew_cycles != 32'(v)) fail("slew_cycles operand");
endtask

task automatic check_glb();
  int v;
  int r;
  r = hm_read(16'h010, v);
  if (glb.adc_en != v[0] || glb.sched_en != v[1]) fail("glb CTRL");
  r = hm_read(16'h014, v);
  if (glb.div != 10'(v)) fail("glb div");
  r = hm_read(16'h018, v);
  if (glb.adc_lat != 12'(v)) fail("glb adc_lat");
  r = hm_read(16'h01C, v);
  if (glb.dc_shift != 4'(v)) fail("glb dc_shift");
  r = hm_read(16'h150, v);
  if (glb.pps_en != v[0]) fail("glb pps_en");
  r = hm_read(16'h154, v);
  if (glb.pps_offset_ns != 32'(v)) fail("glb pps_offset_ns");
  r = hm_read(16'h158, v);
  if (glb.pps_offset_frac != 16'(v)) fail("glb pps_offset_frac");
  r = hm_read(16'h15C, v);
  if (glb.pps_width != 24'(v)) fail("glb pps_width");
  for (int j = 0; j < 16; j++) begin
    r = hm_read(16'h800 + 16'(4 * j), v);
    if (glb.ecd_w[0][j] != 16'(v)) fail($sformatf("glb ecd_w[0][%0d]", j));
    r = hm_read(16'h840 + 16'(4 * j), v);
    if (glb.ecd_w[1][j] != 16'(v)) fail($sformatf("glb ecd_w[1][%0d]", j));
  end
  for (int i = 0; i < 8; i++) begin
    r = hm_read(16'h720 + 16'(4 * i), v);
    if (glb.ppm_offset[i] != 16'(v)) fail($sformatf("glb ppm_offset[%0d]", i));
  end
  r = hm_read(16'h700, v);
  if (glb.ppm_en != v[0] || glb.ppm_noff != v[3:1]) fail("glb PPM_CTRL");
  r = hm_read(16'h600, v);
  if (glb.notch_en != v[0] || glb.notch_step != v[7:4]) fail("glb NOTCH_CTRL");
  for (int k = 0; k < 16; k++) begin
    r = hm_read(16'h640 + 16'(8 * k), v);
    if (glb.notch_cfg[k/8][k%8] != 32'(v)) fail($sformatf("glb notch_cfg %0d", k));
  end
  for (int i = 0; i < 8; i++) begin
    r = hm_read(16'hA40 + 16'(8 * i), v);
    if (glb.notch_cfg[2][i] != 32'(v)) fail($sformatf("glb notch_cfg[2][%0d]", i));
  end
  r = hm_read(16'h608, v);
  if (glb.notch_link != v[0]) fail("glb notch_link");
  r = hm_read(16'h900, v);
  if (glb.null_cfg.mode != bg_null_mode_e'(v[1:0])) fail("glb null_cfg.mode");
  r = hm_read(16'h904, v);
  if (glb.null_cfg.b != v[4:0] || glb.null_cfg.shift != v[11:8]) fail("glb NULL_BLOCK");
  r = hm_read(16'h908, v);
  if (glb.null_cfg.l != v[3:0] || glb.null_cfg.den_e != v[13:8]) fail("glb NULL_LOAD");
  r = hm_read(16'h90C, v);
  if (glb.null_cfg.k != v[3:0]) fail("glb NULL_AVG");
  r = hm_read(16'h910, v);
  if (glb.null_cfg.min != v[16:0]) fail("glb NULL_MIN");
  r = hm_read(16'h914, v);
  if (glb.null_cfg.thresh != v[15:0] || glb.null_cfg.tail != v[27:16]
      || glb.null_cfg.gate_en != v[31]) begin
    fail("glb NULL_GATE");
  end
endtask

// Nulling status port: random covariance, matrix and exponents, held while registers are read
task automatic null_status_random();
  for (int c = 0; c < 3; c++) begin
    null_stat.r_diag[c] <= $urandom;
    null_stat.r_off[c] <= {$urandom, $urandom};
    null_stat.mat.diag[c] <= 16'($urandom);
    null_stat.mat.off[c] <= $urandom;
  end
  null_stat.mat.ident <= 1'($urandom);
  null_stat.mat.sat <= 1'($urandom);
  null_stat.mat.m_last <= $urandom;
  null_stat.mat.k <= 4'($urandom);
  null_stat.m_exp <= 6'($urandom);
  null_stat.r_exp <= 4'($urandom);
  @(posedge clk);
  for (int c = 0; c < 3; c++) begin
    hm_null_r(c, int'(null_stat.r_diag[c]));
    hm_null_r(3 + 2 * c, int'(null_stat.r_off[c].re));
    hm_null_r(4 + 2 * c, int'(null_stat.r_off[c].im));
    hm_null_m(2 + c, int'({null_stat.mat.off[c].im, null_stat.mat.off[c].re}));
  end
  hm_null_m(0, int'({null_stat.mat.diag[1], null_stat.mat.diag[0]}));
  hm_null_m(1, int'({14'b0, null_stat.mat.sat, null_stat.mat.ident, null_stat.mat.diag[2]}));
  hm_null_m(5, int'(null_stat.mat.m_last));
  hm_null_exp(int'(null_stat.m_exp), int'(null_stat.r_exp));
endtask

// Cycles of random nulling events and weight beats, each beat for a random slot
task automatic null_events_random(input int cycles);
  repeat (cycles) begin
    logic pub;
    logic sat;
    logic skip;
    pub  = ($urandom_range(0, 3) == 0);
    sat  = ($urandom_range(0, 3) == 0);
    skip = ($urandom_range(0, 3) == 0);
    null_stat.pub_evt <= pub;
    null_stat.sat_evt <= sat;
    null_stat.skip_evt <= skip;
    nullu_valid <= ($urandom_range(0, 2) == 0);
    nullu.slot <= 5'($urandom);
    nullu.adaptive <= 1'($urandom);
    nullu.fallback <= 1'($urandom);
    for (int c = 0; c < 3; c++) nullu.u[c] <= {18'($urandom), 18'($urandom)};
    @(posedge clk);
    hm_null_events(int'(pub), int'(sat), int'(skip), int'(nullu_valid && nullu.fallback));
    if (nullu_valid) begin
      hm_nullu(int'(nullu.slot), int'(nullu.adaptive), int'(nullu.fallback), int'(nullu.u[0].re),
               int'(nullu.u[0].im), int'(nullu.u[1].re), int'(nullu.u[1].im), int'(nullu.u[2].re),
               int'(nullu.u[2].im));
    end
  end
  null_stat.pub_evt <= 1'b0;
  null_stat.sat_evt <= 1'b0;
  null_stat.skip_evt <= 1'b0;
  nullu_valid <= 1'b0;
  @(posedge clk);
endtask

task automatic check_null_block();
  for (int a = 16'h0900; a < 16'h0990; a += 4) check_read(16'(a));
  for (int s = 0; s < 4; s++) begin
    for (int w = 0; w < 8; w++) check_read(16'h2400 + 16'(32 * s + 4 * w));
  end
endtask

task automatic check_irq_line();
  repeat (3) @(posedge clk);
  if (irq_o != ((hm_irq_status() & hm_irq_enable()) != 0)) begin
    fail($sformatf("irq_o %0b, status 0x%0h enable 0x%0h", irq_o, hm_irq_status(), hm_irq_enable()
         ));
  end
endtask

// Interesting write data for a register
function automatic logic [31:0] pick_data(logic [15:0] addr);
  int r;
  r = $urandom_range(0, 9);
  unique case (addr)
    16'h014: return (r < 7) ? 32'($urandom_range(32, 1023)) : $urandom;
    16'h154: return (r < 7) ? 32'($urandom_range(0, 999_999_999)) : $urandom;
    16'h308: return (r < 7) ? 32'($urandom_range(1, 20)) : 32'($urandom_range(0, 40));
    16'h010: return (r < 6) ? 32'($urandom_range(0, 3) & 2) : $urandom;
    16'h30C: return (r < 6) ? 32'(0) : $urandom;
    16'h118: return (r < 7) ? 32'($urandom_range(0, 999_999_999)) : $urandom;
    16'h120: begin
      if (r < 3) return 32'($urandom_range(0, 999_999_999));
      if (r < 5) return -32'($urandom_range(0, 1_000_000_000));
      if (r < 7) return (r == 5) ? 32'd999_999_999 : -32'd1_000_000_000;
      return $urandom;
    end
    16'h100: begin
      if (r < 6) return 32'(1) << $urandom_range(0, 4);
      return $urandom;
    end
    16'h900: return (r < 7) ? 32'($urandom_range(0, 2)) | ($urandom & ~32'h3) : $urandom;
    16'h904: return (r < 7) ? 32'($urandom_range(8, 16)) | ($urandom & ~32'h1F) : $urandom;
    default: return $urandom;
  endcase
endfunction

// Write performed at edge k + 2 of an idle engine, with a hardware event in that same cycle
task automatic write_against_event(input logic [15:0] addr, input logic [31:0] data,
                                   input bg_err_t tb_e, input bg_err_t sc_e, input bg_err_t co_e,
                                   input bit stepped_pulse);
  logic [1:0] resp;
  s_axil_awaddr  <= addr;
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  @(posedge clk);
  if (!(s_axil_awready && s_axil_wready)) fail("write not accepted at once");
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  @(posedge clk);
  tbase_err <= tb_e;
  sched_err <= sc_e;
  corr_err <= co_e;
  tb_stat.stepped <= stepped_pulse;
  @(posedge clk);
  tbase_err <= '0;
  sched_err <= '0;
  corr_err <= '0;
  tb_stat.stepped <= 1'b0;
  wait_b(resp);
  if (resp != 2'(hm_write(int'(addr), int'(data), 4'hF))) fail("race write response");
  hm_errors(int'(tb_e.lost_window) + int'(sc_e.lost_window) + int'(co_e.lost_window),
            int'(tb_e.adc_frame) + int'(sc_e.adc_frame) + int'(co_e.adc_frame),
            int'(tb_e.late_update) + int'(sc_e.late_update) + int'(co_e.late_update),
            int'(tb_e.queue_full || sc_e.queue_full || co_e.queue_full));
  hm_pps_skip(int'(tb_e.pps_skip) + int'(sc_e.pps_skip) + int'(co_e.pps_skip));
  if (stepped_pulse) hm_stepped();
endtask

// The same with a publication at the performing edge of a write accepted with the engine idle
task automatic write_against_null_event(input logic [15:0] addr, input logic [31:0] data);
  logic [1:0] resp;
  s_axil_awaddr  <= addr;
  s_axil_awvalid <= 1'b1;
  s_axil_wdata   <= data;
  s_axil_wstrb   <= 4'hF;
  s_axil_wvalid  <= 1'b1;
  @(posedge clk);
  if (!(s_axil_awready && s_axil_wready)) fail("write not accepted at once");
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  @(posedge clk);
  null_stat.pub_evt <= 1'b1;
  @(posedge clk);
  null_stat.pub_evt <= 1'b0;
  wait_b(resp);
  if (resp != 2'(hm_write(int'(addr), int'(data), 4'hF))) fail("race write response");
  hm_null_events(1, 0, 0, 0);
endtask

// Read performed at edge k + 2 of an idle engine, with a step pulse in that cycle
task automatic read_against_step(input logic [15:0] addr);
  logic [31:0] data;
  int exp_data;
  int r;
  s_axil_araddr  <= addr;
  s_axil_arvalid <= 1'b1;
  s_axil_rready  <= 1'b1;
  @(posedge clk);
  if (!s_axil_arready) fail("read not accepted at once");
  s_axil_arvalid <= 1'b0;
  @(posedge clk);
  tb_stat.stepped <= 1'b1;
  @(posedge clk);
  tb_stat.stepped <= 1'b0;
  do @(posedge clk); while (!s_axil_rvalid);
  data = s_axil_rdata;
  s_axil_rready <= 1'b0;
  r = hm_read(int'(addr), exp_data);
  hm_stepped();
  if (data != 32'(exp_data))
    fail($sformatf("TB_STATUS read 0x%08h expected 0x%08h", data, exp_data));
endtask

// Random error pulses for a number of cycles
task automatic random_errors(input int cycles);
  repeat (cycles) begin
    bg_err_t e[3];
    for (int s = 0; s < 3; s++) begin
      e[s] = '0;
      if ($urandom_range(0, 3) == 0) e[s] = bg_err_t'($urandom);
    end
    tbase_err <= e[0];
    sched_err <= e[1];
    corr_err  <= e[2];
    hm_errors(int'(e[0].lost_window) + int'(e[1].lost_window) + int'(e[2].lost_window),
              int'(e[0].adc_frame) + int'(e[1].adc_frame) + int'(e[2].adc_frame),
              int'(e[0].late_update) + int'(e[1].late_update) + int'(e[2].late_update),
              int'(e[0].queue_full || e[1].queue_full || e[2].queue_full));
    hm_pps_skip(int'(e[0].pps_skip) + int'(e[1].pps_skip) + int'(e[2].pps_skip));
    @(posedge clk);
  end
  tbase_err <= '0;
  sched_err <= '0;
  corr_err  <= '0;
  @(posedge clk);
endtask

initial begin
  logic [1:0] resp;
  logic [31:0] data;
  bg_err_t e;
  longint n;

  // Random hardware status, held still while registers are read
  tb_stat.now <= '{
      sec: {16'($urandom), 32'($urandom)},
      ns: 32'($urandom_range(0, 999_999_999)),
      frac: 16'($urandom)
  };
  tb_stat.slew_active <= 1'b1;
  for (int l = 0; l < 3; l++) begin
    for (int i = 0; i < 8; i++) begin
      notch_stat.freq[l][i]  <= 16'($urandom);
      notch_stat.limit[l][i] <= 1'($urandom);
      notch_stat.guard[l][i] <= 1'($urandom);
    end
  end
  notch_stat.dly  <= '{$urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  notch_stat.clip <= {16'($urandom), 16'($urandom), 16'($urandom)};
  @(posedge clk);
  hm_set_notch_clip(int'(notch_stat.clip[0]), int'(notch_stat.clip[1]));
  hm_set_notch_clip2(int'(notch_stat.clip[2]));
  hm_set_time(longint'(tb_stat.now.sec), int'(tb_stat.now.ns), int'(tb_stat.now.frac), 1);
  for (int l = 0; l < 3; l++) begin
    for (int i = 0; i < 8; i++) begin
      hm_set_notch(l, i, int'({notch_stat.guard[l][i], notch_stat.limit[l][i], notch_stat.freq[l][i]
                   }));
    end
  end
  hm_set_notch_dly(0, notch_stat.dly.phase_delay0);
  hm_set_notch_dly(1, notch_stat.dly.phase_delay1);
  hm_set_notch_dly(2, notch_stat.dly.group_delay0);
  hm_set_notch_dly(3, notch_stat.dly.group_delay1);
  hm_set_notch_dly(4, notch_stat.dly.phase_delay2);
  hm_set_notch_dly(5, notch_stat.dly.group_delay2);
  null_status_random();

  // Nothing is accepted during reset, and a transfer in the first cycle after it is
  s_axil_awvalid <= 1'b1;
  s_axil_awaddr  <= 16'h0010;
  s_axil_wvalid  <= 1'b1;
  s_axil_wdata   <= 32'h3;
  s_axil_wstrb   <= 4'hF;
  s_axil_arvalid <= 1'b1;
  s_axil_araddr  <= 16'h0000;
  repeat (10) begin
    @(posedge clk);
    if (s_axil_awready || s_axil_wready || s_axil_arready || m_axi_bready || rec_ready
          || grant_ready) begin
      fail("ready during reset");
    end
  end
  rst_n <= 1'b1;
  hm_reset();
  @(posedge clk);
  if (!(s_axil_awready && s_axil_wready && s_axil_arready)) begin
    fail("transfer not accepted in the first cycle after reset");
  end
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  s_axil_arvalid <= 1'b0;
  s_axil_bready  <= 1'b1;
  s_axil_rready  <= 1'b1;
  // The write goes first, so the read of ID is independent of it
  do @(posedge clk); while (!s_axil_bvalid);
  if (s_axil_bresp != 2'(hm_write(16'h0010, 32'h3, 4'hF))) fail("first-cycle write response");
  while (!s_axil_rvalid) @(posedge clk);
  if (s_axil_rdata != 32'h4247_4C4E || s_axil_rresp != 2'b00) fail("first-cycle read of ID");
  @(posedge clk);
  s_axil_bready <= 1'b0;
  s_axil_rready <= 1'b0;
  check_read(16'h0010);
  reg_write(16'h0010, 32'h0);

  // Reset values
  sweep_reads();
  check_glb();

  // Every mapped register and many unmapped addresses, random data
  for (int a = 0; a < 16'h0B00; a += 4) map_addrs.push_back(16'(a));
  for (int a = 16'h1800; a < 16'h1810; a += 4) map_addrs.push_back(16'(a));
  for (int a = 16'h2000; a < 16'h2040; a += 4) map_addrs.push_back(16'(a));
  for (int a = 16'h2400; a < 16'h2440; a += 4) map_addrs.push_back(16'(a));
  for (int a = 16'h3000; a < 16'h3090; a += 4) map_addrs.push_back(16'(a));
  for (int pass = 0; pass < 3; pass++) begin
    map_addrs.shuffle();
    foreach (map_addrs[i]) begin
      logic [31:0] d;
      int which;
      d = pick_data(map_addrs[i]);
      strobe_count = 0;
      check_write(map_addrs[i], d);
      which = hm_take_tb_cmd();
      repeat (2) @(posedge clk);
      if (map_addrs[i] == 16'h0100) begin
        if (which < 0 && strobe_count != 0) fail("strobe for a refused TB_CMD");
        if (which >= 0 && (strobe_count != 1 || strobe_which != which)) begin
          fail($sformatf(
               "TB_CMD 0x%08h: strobe %0d count %0d, expected %0d",
               d,
               strobe_which,
               strobe_count,
               which
               ));
        end
        if (which >= 0) check_tb_cmd_operands();
      end else if (strobe_count != 0) begin
        fail("time-base strobe without TB_CMD");
      end
      if ($urandom_range(0, 3) == 0) check_read(map_addrs[i]);
    end
    sweep_reads();
    check_glb();
    check_irq_line();
  end
  // Ring off, so that its base and size can be written again
  check_write(16'h030C, 32'h0);

  // Strobes and alignment
  repeat (200) begin
    logic [15:0] addr;
    logic [ 3:0] strb;
    addr = map_addrs[$urandom_range(0, map_addrs.size()-1)];
    if ($urandom_range(0, 1)) addr = addr | 16'($urandom_range(1, 3));
    strb = ($urandom_range(0, 2) == 0) ? 4'hF : 4'($urandom);
    check_write(addr, pick_data(addr & 16'hFFFC), strb);
    void'(hm_take_tb_cmd());
    if ($urandom_range(0, 1)) check_read(addr);
  end
  sweep_reads();

  // AW well ahead of W and W well ahead of AW
  aw_lag_max = 0;
  w_lag_max  = 12;
  repeat (20) check_write(16'h0034, $urandom);
  check_read(16'h0034);
  aw_lag_max = 12;
  w_lag_max  = 0;
  repeat (20) check_write(16'h0104, $urandom);
  check_read(16'h0104);
  aw_lag_max = 3;
  w_lag_max  = 3;

  // Read and write of one address accepted in one cycle: the read sees the new value
  repeat (20) begin
    logic [15:0] addr;
    logic [31:0] d;
    logic [31:0] rd;
    logic [ 1:0] wresp;
    logic [ 1:0] rresp;
    addr = ($urandom_range(0, 1)) ? 16'h0110 : 16'h0818;
    d = $urandom;
    s_axil_awaddr  <= addr;
    s_axil_awvalid <= 1'b1;
    s_axil_wdata   <= d;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    s_axil_araddr  <= addr;
    s_axil_arvalid <= 1'b1;
    @(posedge clk);
    if (!(s_axil_awready && s_axil_wready && s_axil_arready)) fail("race not accepted at once");
    s_axil_awvalid <= 1'b0;
    s_axil_wvalid  <= 1'b0;
    s_axil_arvalid <= 1'b0;
    fork
      wait_b(wresp);
      begin
        do @(posedge clk); while (!s_axil_rvalid);
        s_axil_rready <= 1'b1;
        @(posedge clk);
        rd = s_axil_rdata;
        rresp = s_axil_rresp;
        s_axil_rready <= 1'b0;
      end
    join
    void'(hm_write(int'(addr), int'(d), 4'hF));
    begin
      int exp_d;
      void'(hm_read(int'(addr), exp_d));
      if (wresp != 2'b00 || rresp != 2'b00 || rd != 32'(exp_d)) begin
        fail($sformatf("race at 0x%04h: read 0x%08h, expected 0x%08h", addr, rd, exp_d));
      end
    end
  end

  // A read accepted before the write's data returns the old value
  begin
    logic [31:0] old_value;
    logic [31:0] rd;
    logic [1:0] wresp;
    int exp_old;
    void'(hm_read(16'h0128, exp_old));
    old_value = 32'(exp_old);
    s_axil_awaddr  <= 16'h0128;
    s_axil_awvalid <= 1'b1;
    s_axil_araddr  <= 16'h0128;
    s_axil_arvalid <= 1'b1;
    @(posedge clk);
    s_axil_awvalid <= 1'b0;
    s_axil_arvalid <= 1'b0;
    s_axil_wdata   <= ~old_value;
    s_axil_wstrb   <= 4'hF;
    s_axil_wvalid  <= 1'b1;
    @(posedge clk);
    s_axil_wvalid <= 1'b0;
    s_axil_rready <= 1'b1;
    s_axil_bready <= 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    rd = s_axil_rdata;
    do @(posedge clk); while (!s_axil_bvalid);
    wresp = s_axil_bresp;
    @(posedge clk);
    s_axil_rready <= 1'b0;
    s_axil_bready <= 1'b0;
    void'(hm_write(16'h0128, int'(~old_value), 4'hF));
    if (rd != old_value || wresp != 2'b00) fail("read ahead of a write saw the new value");
    check_read(16'h0128);
  end

  // Error counters and sticky causes
  check_write(16'h0204, 32'h1FFF);
  random_errors(300);
  for (int a = 16'h028; a <= 16'h030; a += 4) check_read(16'(a));
  check_read(16'h0160);
  check_read(16'h0200);
  check_irq_line();

  // W1C against a hardware set in the same cycle: the set wins
  e = '0;
  e.adc_frame = 1'b1;
  write_against_event(16'h0200, 32'h0000_0040, e, '0, '0, 1'b0);
  check_read(16'h0200);
  check_write(16'h0200, 32'h7FF);
  check_read(16'h0200);
  check_irq_line();
  // Counter cleared while three sources count: the count is the increments
  e = '0;
  e.lost_window = 1'b1;
  write_against_event(16'h0028, 32'h0, e, e, e, 1'b0);
  check_read(16'h0028);
  e = '0;
  e.late_update = 1'b1;
  write_against_event(16'h0030, 32'h5, '0, e, '0, 1'b0);
  check_read(16'h0030);
  e = '0;
  e.pps_skip = 1'b1;
  write_against_event(16'h0160, 32'h0, e, '0, '0, 1'b0);
  check_read(16'h0160);
  write_against_event(16'h0200, 32'h0000_0800, e, '0, '0, 1'b0);
  check_read(16'h0200);
  check_write(16'h0200, 32'h0000_0800);
  check_read(16'h0200);
  check_irq_line();
  // TB_STATUS read in the cycle of a step keeps the step bit
  read_against_step(16'h0134);
  check_read(16'h0134);
  check_read(16'h0134);

  // Sample index and time snapshot
  repeat (10) begin
    n = {$urandom, $urandom};
    tick.n <= 64'(n);
    tick_valid <= 1'b1;
    @(posedge clk);
    tick_valid <= 1'b0;
    hm_set_sample(n);
    check_read(16'h0024);
    check_read(16'h0020);
    check_read(16'h0024);
    tb_stat.now <= '{sec: {16'($urandom), 32'($urandom)}, ns: $urandom, frac: 16'($urandom)};
    @(posedge clk);
    hm_set_time(longint'(tb_stat.now.sec), int'(tb_stat.now.ns), int'(tb_stat.now.frac), 1);
    check_read(16'h0140);
    tb_stat.now <= '{sec: {16'($urandom), 32'($urandom)}, ns: $urandom, frac: 16'($urandom)};
    @(posedge clk);
    hm_set_time(longint'(tb_stat.now.sec), int'(tb_stat.now.ns), int'(tb_stat.now.frac), 1);
    for (int a = 16'h144; a <= 16'h14C; a += 4) check_read(16'(a));
  end

  // Nulling: events and weight beats, the last publication, counters and the snapshot
  repeat (6) begin
    null_status_random();
    null_events_random(40);
    check_null_block();
    check_write(16'h0930, $urandom);
    null_status_random();
    check_null_block();
    if ($urandom_range(0, 1)) check_write(16'h0920 + 16'(4 * $urandom_range(0, 3)), $urandom);
  end
  // A counter cleared at the edge of an event counts the event, and the publication is kept
  null_status_random();
  write_against_null_event(16'h092C, 32'h0);
  check_read(16'h092C);
  check_read(16'h091C);
  check_read(16'h0918);

  // Reset in mid-access: a write with only AW accepted, and a read whose data waits
  s_axil_awaddr  <= 16'h0034;
  s_axil_awvalid <= 1'b1;
  do @(posedge clk); while (!s_axil_awready);
  s_axil_awvalid <= 1'b0;
  s_axil_araddr  <= 16'h0014;
  s_axil_arvalid <= 1'b1;
  @(posedge clk);
  s_axil_arvalid <= 1'b0;
  repeat (4) @(posedge clk);
  rst_n <= 1'b0;
  @(posedge clk);
  if (s_axil_rvalid || s_axil_bvalid) fail("response valid in reset");
  repeat (3) @(posedge clk);
  rst_n <= 1'b1;
  hm_reset();
  @(posedge clk);
  sweep_reads();
  check_glb();
  check_irq_line();

  // A read in the first cycle after a reset in mid-traffic
  fork
    begin
      repeat (5) check_write(16'h0034, $urandom);
    end
    begin
      repeat (7) @(posedge clk);
      rst_n <= 1'b0;
    end
  join_any
  disable fork;
  // The stopped access may have held the port
  bus_lock = new(1);
  s_axil_awvalid <= 1'b0;
  s_axil_wvalid  <= 1'b0;
  s_axil_bready  <= 1'b0;
  repeat (3) @(posedge clk);
  s_axil_araddr <= 16'h0034;
  s_axil_arvalid <= 1'b1;
  rst_n <= 1'b1;
  hm_reset();
  @(posedge clk);
  if (!s_axil_arready) fail("read not accepted in the first cycle after reset");
  s_axil_arvalid <= 1'b0;
  s_axil_rready  <= 1'b1;
  do @(posedge clk); while (!s_axil_rvalid);
  if (s_axil_rdata != 32'd2000) fail("START_LEAD not at its reset value after reset");
  @(posedge clk);
  s_axil_rready <= 1'b0;
  sweep_reads();

  finish_test();
end

