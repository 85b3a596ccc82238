// Shared testbench body for the bg_host unit tests: clock, DUT, register port tasks and the model

import bg_pkg::*;

localparam bg_cfg_t CFG = TbCfg;
localparam int unsigned AddrW = int'(CFG.axi_addr_w);

// Model
import "DPI-C" function void hm_config(
  int notch_en,
  int cancel_en,
  int ppm_en,
  int e_en,
  int num_slots,
  int fold_log2
);
import "DPI-C" function void hm_reset();
import "DPI-C" function int hm_write(
  int addr,
  int data,
  int strb
);
import "DPI-C" function int hm_read(
  int addr,
  output int data
);
import "DPI-C" function int hm_take_tb_cmd();
import "DPI-C" function void hm_set_sample(longint n);
import "DPI-C" function void hm_set_time(
  longint sec,
  int ns,
  int frac,
  int slew_active
);
import "DPI-C" function void hm_stepped();
import "DPI-C" function void hm_set_notch(
  int loop,
  int index,
  int freq
);
import "DPI-C" function void hm_set_notch_clip(
  int loop0,
  int loop1
);
import "DPI-C" function void hm_set_notch_dly(
  int which,
  int value
);
import "DPI-C" function void hm_errors(
  int lost,
  int adc,
  int late,
  int queue_full
);
import "DPI-C" function void hm_set_counter(
  int addr,
  int value
);
import "DPI-C" function void hm_irq_set(int bits);
import "DPI-C" function int hm_commit(
  int slot,
  longint n
);
import "DPI-C" function int hm_shadow(
  int slot,
  int word
);
import "DPI-C" function int hm_pending();
import "DPI-C" function int hm_enabled();
import "DPI-C" function void hm_group_record(
  int slot,
  int lock,
  int slip,
  int seq,
  int cycle,
  int snr,
  int ecd,
  int ctoa,
  int etoa,
  int time_ns
);
import "DPI-C" function int hm_irq_status();
import "DPI-C" function int hm_irq_enable();
import "DPI-C" function void hm_ring_stopped(int stopped);
import "DPI-C" function void hm_pps_skip(int count);
import "DPI-C" function void hm_acq_status(
  int busy,
  int done,
  int err_depth,
  int pass
);
import "DPI-C" function void hm_acq_peak(
  int index,
  int valid,
  int code_set,
  int offset,
  longint energy
);
import "DPI-C" function void hm_acq_table(
  int pass,
  int gri,
  int gri_frac,
  longint origin
);
import "DPI-C" function void hm_acq_event(
  int done,
  int refused
);
import "DPI-C" function int hm_handoff_busy();
import "DPI-C" function int hm_handoff_request();
import "DPI-C" function void hm_handoff_answer(
  int ok,
  longint start,
  int frac,
  int code
);
import "DPI-C" function int hm_configured();
import "DPI-C" function void hm_set_notch_clip2(int clip);
import "DPI-C" function void hm_null_r(
  int index,
  int value
);
import "DPI-C" function void hm_null_m(
  int index,
  int value
);
import "DPI-C" function void hm_null_exp(
  int sm,
  int sr
);
import "DPI-C" function void hm_null_events(
  int pub,
  int sat,
  int skip,
  int fallback
);
import "DPI-C" function void hm_nullu(
  int slot,
  int adaptive,
  int fallback,
  int re0,
  int im0,
  int re1,
  int im1,
  int re2,
  int im2
);
import "DPI-C" function int hm_weight2(int slot);

// Clock, reset and watchdog
logic clk = 1'b0;
// Reset asserts at time zero with an edge, as a power-on reset does
logic rst_n = 1'b1;
initial #0.1 rst_n = 1'b0;
longint unsigned cycle = 0;
int errors = 0;

always #1.5 clk = ~clk;
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle > WatchdogCycles) begin
    $display("FAIL %s: watchdog at cycle %0d", TestName, cycle);
    $fatal(1);
  end
end

task automatic fail(string msg);
  errors++;
  $display("ERROR %s @%0d: %s", TestName, cycle, msg);
  if (errors > 20) begin
    $display("FAIL %s: too many errors", TestName);
    $fatal(1);
  end
endtask

// DUT ports
logic [15:0] s_axil_awaddr = '0;
logic [2:0] s_axil_awprot = '0;
logic s_axil_awvalid = 1'b0;
logic s_axil_awready;
logic [31:0] s_axil_wdata = '0;
logic [3:0] s_axil_wstrb = '0;
logic s_axil_wvalid = 1'b0;
logic s_axil_wready;
logic [1:0] s_axil_bresp;
logic s_axil_bvalid;
logic s_axil_bready = 1'b0;
logic [15:0] s_axil_araddr = '0;
logic [2:0] s_axil_arprot = '0;
logic s_axil_arvalid = 1'b0;
logic s_axil_arready;
logic [31:0] s_axil_rdata;
logic [1:0] s_axil_rresp;
logic s_axil_rvalid;
logic s_axil_rready = 1'b0;
logic [3:0] m_axi_awid;
logic [AddrW-1:0] m_axi_awaddr;
logic [7:0] m_axi_awlen;
logic [2:0] m_axi_awsize;
logic [1:0] m_axi_awburst;
logic [3:0] m_axi_awcache;
logic [2:0] m_axi_awprot;
logic m_axi_awvalid;
logic m_axi_awready = 1'b1;
logic [63:0] m_axi_wdata;
logic [7:0] m_axi_wstrb;
logic m_axi_wlast;
logic m_axi_wvalid;
logic m_axi_wready = 1'b1;
logic [3:0] m_axi_bid = '0;
logic [1:0] m_axi_bresp = '0;
logic m_axi_bvalid = 1'b0;
logic m_axi_bready;
logic irq_o;
bg_glb_t glb;
bg_tb_cmd_t tb_cmd;
bg_tb_stat_t tb_stat = '0;
logic tick_valid = 1'b0;
bg_tick_t tick = '0;
bg_err_t tbase_err = '0;
bg_err_t sched_err = '0;
bg_err_t corr_err = '0;
logic grant_valid = 1'b0;
logic grant_ready;
bg_grant_t grant = '0;
logic commit_valid;
logic commit_ready = 1'b1;
bg_commit_t commit;
logic [31:0] commit_pending;
logic cfgbc_valid;
logic cfgbc_ready = 1'b1;
bg_cfgbc_t cfgbc;
logic tpl_req_valid;
logic tpl_req_ready = 1'b1;
bg_tpl_req_t tpl_req;
logic tpl_rsp_valid = 1'b0;
bg_tpl_rsp_t tpl_rsp = '0;
logic rec_valid = 1'b0;
logic rec_ready;
bg_rec_t rec = '0;
logic pulse_rec_valid = 1'b0;
logic pulse_rec_ready;
bg_rec_t pulse_rec = '0;
bg_notch_stat_t notch_stat = '0;
bg_acq_cfg_t acq_cfg;
bg_acq_stat_t acq_stat = '0;
logic hreq_valid;
logic hreq_ready = 1'b0;
bg_handoff_req_t hreq;
logic hrsp_valid = 1'b0;
logic hrsp_ready;
bg_handoff_t hrsp = '0;
bg_null_stat_t null_stat = '0;
logic nullu_valid = 1'b0;
bg_null_u_t nullu = '0;

bg_host #(
    .CFG(CFG)
) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .s_axil_awaddr    (s_axil_awaddr),
    .s_axil_awprot    (s_axil_awprot),
    .s_axil_awvalid   (s_axil_awvalid),
    .s_axil_awready   (s_axil_awready),
    .s_axil_wdata     (s_axil_wdata),
    .s_axil_wstrb     (s_axil_wstrb),
    .s_axil_wvalid    (s_axil_wvalid),
    .s_axil_wready    (s_axil_wready),
    .s_axil_bresp     (s_axil_bresp),
    .s_axil_bvalid    (s_axil_bvalid),
    .s_axil_bready    (s_axil_bready),
    .s_axil_araddr    (s_axil_araddr),
    .s_axil_arprot    (s_axil_arprot),
    .s_axil_arvalid   (s_axil_arvalid),
    .s_axil_arready   (s_axil_arready),
    .s_axil_rdata     (s_axil_rdata),
    .s_axil_rresp     (s_axil_rresp),
    .s_axil_rvalid    (s_axil_rvalid),
    .s_axil_rready    (s_axil_rready),
    .m_axi_awid       (m_axi_awid),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_bid        (m_axi_bid),
    .m_axi_bresp      (m_axi_bresp),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .irq_o            (irq_o),
    .glb_o            (glb),
    .tb_cmd_o         (tb_cmd),
    .tb_stat_i        (tb_stat),
    .tick_valid_i     (tick_valid),
    .tick_i           (tick),
    .tbase_err_i      (tbase_err),
    .sched_err_i      (sched_err),
    .corr_err_i       (corr_err),
    .grant_valid_i    (grant_valid),
    .grant_ready_o    (grant_ready),
    .grant_i          (grant),
    .commit_valid_o   (commit_valid),
    .commit_ready_i   (commit_ready),
    .commit_o         (commit),
    .commit_pending_o (commit_pending),
    .cfgbc_valid_o    (cfgbc_valid),
    .cfgbc_ready_i    (cfgbc_ready),
    .cfgbc_o          (cfgbc),
    .tpl_req_valid_o  (tpl_req_valid),
    .tpl_req_ready_i  (tpl_req_ready),
    .tpl_req_o        (tpl_req),
    .tpl_rsp_valid_i  (tpl_rsp_valid),
    .tpl_rsp_i        (tpl_rsp),
    .rec_valid_i      (rec_valid),
    .rec_ready_o      (rec_ready),
    .rec_i            (rec),
    .pulse_rec_valid_i(pulse_rec_valid),
    .pulse_rec_ready_o(pulse_rec_ready),
    .pulse_rec_i      (pulse_rec),
    .notch_stat_i     (notch_stat),
    .acq_cfg_o        (acq_cfg),
    .acq_stat_i       (acq_stat),
    .hreq_valid_o     (hreq_valid),
    .hreq_ready_i     (hreq_ready),
    .hreq_o           (hreq),
    .hrsp_valid_i     (hrsp_valid),
    .hrsp_ready_o     (hrsp_ready),
    .hrsp_i           (hrsp),
    .null_stat_i      (null_stat),
    .nullu_valid_i    (nullu_valid),
    .nullu_i          (nullu)
);

// SLOT_ENABLED bits inside the block, for checks at the cycle they change
logic [31:0] slot_enabled;
assign slot_enabled = dut.enabled;

// Register port: random handshake delays, AW and W independent, one access at a time
semaphore bus_lock = new(1);
int aw_lag_max = 3;
int w_lag_max = 3;
int resp_lag_max = 2;

task automatic drive_aw(input logic [15:0] addr, input int lag);
  repeat (lag) @(posedge clk);
  s_axil_awaddr  <= addr;
  s_axil_awprot  <= 3'($urandom);
  s_axil_awvalid <= 1'b1;
  do @(posedge clk); while (!(s_axil_awvalid && s_axil_awready));
  s_axil_awvalid <= 1'b0;
  s_axil_awaddr  <= 16'($urandom);
endtask

task automatic drive_w(input logic [31:0] data, input logic [3:0] strb, input int lag);
  repeat (lag) @(posedge clk);
  s_axil_wdata  <= data;
  s_axil_wstrb  <= strb;
  s_axil_wvalid <= 1'b1;
  do @(posedge clk); while (!(s_axil_wvalid && s_axil_wready));
  s_axil_wvalid <= 1'b0;
  s_axil_wdata  <= $urandom;
endtask

task automatic wait_b(output logic [1:0] resp);
  int lag;
  lag = $urandom_range(0, resp_lag_max);
  s_axil_bready <= 1'b0;
  do @(posedge clk); while (!s_axil_bvalid);
  repeat (lag) @(posedge clk);
  s_axil_bready <= 1'b1;
  do @(posedge clk); while (!(s_axil_bvalid && s_axil_bready));
  resp = s_axil_bresp;
  s_axil_bready <= 1'b0;
endtask

task automatic axil_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                          output logic [1:0] resp);
  int aw_lag;
  int w_lag;
  aw_lag = $urandom_range(0, aw_lag_max);
  w_lag  = $urandom_range(0, w_lag_max);
  bus_lock.get(1);
  fork
    drive_aw(addr, aw_lag);
    drive_w(data, strb, w_lag);
    wait_b(resp);
  join
  bus_lock.put(1);
endtask

task automatic axil_read(input logic [15:0] addr, output logic [31:0] data,
                         output logic [1:0] resp);
  int lag;
  bus_lock.get(1);
  s_axil_araddr  <= addr;
  s_axil_arprot  <= 3'($urandom);
  s_axil_arvalid <= 1'b1;
  do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
  s_axil_arvalid <= 1'b0;
  lag = $urandom_range(0, resp_lag_max);
  do @(posedge clk); while (!s_axil_rvalid);
  repeat (lag) @(posedge clk);
  s_axil_rready <= 1'b1;
  do @(posedge clk); while (!(s_axil_rvalid && s_axil_rready));
  data = s_axil_rdata;
  resp = s_axil_rresp;
  s_axil_rready <= 1'b0;
  bus_lock.put(1);
endtask

// Access and compare with the model
task automatic check_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
  logic [1:0] resp;
  int exp_resp;
  axil_write(addr, data, strb, resp);
  exp_resp = hm_write(int'(addr), int'(data), int'(strb));
  if (resp != 2'(exp_resp)) begin
    fail(
        $sformatf(
        "write 0x%04h data 0x%08h strb %h: resp %0d, expected %0d", addr, data, strb, resp, exp_resp
        ));
  end
endtask

task automatic check_read(input logic [15:0] addr);
  logic [31:0] data;
  logic [1:0] resp;
  int exp_data;
  int exp_resp;
  axil_read(addr, data, resp);
  exp_resp = hm_read(int'(addr), exp_data);
  if (resp != 2'(exp_resp) || data != 32'(exp_data)) begin
    fail($sformatf(
         "read 0x%04h: 0x%08h resp %0d, expected 0x%08h resp %0d",
         addr,
         data,
         resp,
         exp_data,
         exp_resp
         ));
  end
endtask

task automatic reg_write(input logic [15:0] addr, input logic [31:0] data);
  check_write(addr, data, 4'hF);
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  logic [1:0] resp;
  axil_read(addr, data, resp);
  if (resp != 2'b00) fail($sformatf("read 0x%04h returned SLVERR", addr));
endtask

task automatic do_reset(input int cycles);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  hm_reset();
endtask

task automatic finish_test();
  repeat (5) @(posedge clk);
  if (errors == 0) begin
    $display("PASS %s", TestName);
    $finish;
  end else begin
    $display("FAIL %s: %0d errors", TestName, errors);
    $fatal(1);
  end
endtask

initial begin
  hm_config(int'(CFG.notch_en), int'(CFG.cancel_en), int'(CFG.ppm_en), int'(CFG.e_en),
            int'(CFG.num_slots), $clog2(CFG.fold_depth));
end
