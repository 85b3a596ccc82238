// Top-level harness: clock, reset, drivers, monitors, reference model and scoreboard around bg_top
#pragma once

#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "bg_model.h"
#include "tb_adc.h"
#include "tb_axi_mem.h"
#include "tb_axil.h"
#include "tb_axil_slave.h"
#include "tb_ports.h"
#include "tb_scoreboard.h"

namespace bgtb {

struct EnvOptions {
  int build = 0;  // 0 default, 1 reduced, 2 layout (must match the compiled top)
  uint64_t seed = 1;
  uint64_t watchdog = 50000000;  // cycles; the test fails when it runs past them
  bool use_model = true;
  bool compare_pins = true;  // adc_sample_o, pps_o, pps_fine_o against the model every cycle
  // false: the model alone, without the verilated top. The register slave is emulated with the
  // host section's timing, and records come from the model's own stream.
  bool rtl = true;
  // beside the block: the emulated slave's response times are compared with the block's
  bool check_slave = false;
  AxiMemConfig mem;
};

class Env {
 public:
  Env(int argc, char** argv, const EnvOptions& opt);
  ~Env();

  // Clock
  void step();
  void run(uint64_t cycles);
  // Steps until pred() holds; fails the test (and returns false) after max_cycles
  bool run_until(const std::function<bool()>& pred, uint64_t max_cycles, const char* what);
  uint64_t cycle() const { return cycle_; }

  // Reset: rst_n low for `low_cycles`, then released; returns in the first cycle after the
  // internal release, when the slave must accept a transfer.
  void reset(unsigned low_cycles = 4);
  void assert_reset();   // rst_n low now, asynchronously
  void release_reset();  // rst_n high now; internal release two edges later
  bool port_reset() const { return port_reset_; }

  // Register access through the AXI4-Lite driver; blocking. The model's answer is checked.
  uint8_t write(uint16_t addr, uint32_t data, int expect_resp = -1);
  uint32_t read(uint16_t addr, uint8_t* resp = nullptr, int expect_resp = -1);
  // Queued access, returns at once
  unsigned post(const AxilTxn& t) { return axil_.push(t); }
  bool wait_idle(uint64_t max_cycles = 100000);

  // Components
  Checker& chk() { return chk_; }
  AxilMaster& axil() { return axil_; }
  AxiMemSlave& mem() { return *mem_; }
  AdcDriver& adc() { return adc_; }
  PpsMonitor& pps() { return pps_; }
  IrqMonitor& irq() { return irq_; }
  Scoreboard& sb() { return *sb_; }
  BgModel* model() { return model_.get(); }
  const BgConfig& config() const { return cfg_; }
  bool rtl() const { return opt_.rtl; }

  // Time of day of strobe n, as the model's time base gives it (strobes since reset)
  bool strobe_time(uint64_t n, BgTime* t) const;
  uint64_t strobes() const { return adc_.strobes(); }

  // irq_o against the model; call where the processing chain is idle
  void check_irq(const char* where);

  // Final verdict: prints PASS/FAIL and returns the exit code
  int finish(const std::string& name);

  bool trace_axil = false;  // print every finished register access

  // Per-cycle hook, called in the pre-edge phase after the monitors
  std::function<void(uint64_t cycle)> on_cycle;

  // Model only: a read of a status register whose change the block may show cycles apart from the
  // model fails the run, unless this names it. A test that sets it takes the model's own value and
  // says why its results do not depend on the choice, or checks them on the block.
  std::function<bool(uint16_t addr)> model_value_ok;

 private:
  struct Top;
  void sample_phase();
  void drive_phase();
  void on_response_valid(AxilTxn& t, uint8_t resp, uint32_t rdata);
  void on_done(AxilTxn& t);
  void on_burst(const AxiBurst& b);
  void model_phase();
  void model_records();
  uint8_t model_access(const AxilAccess& a, uint32_t* rdata);
  void model_only_refuse(const std::string& what);

  EnvOptions opt_;
  BgConfig cfg_;
  std::unique_ptr<Top> top_;
  Checker chk_;
  AxilMaster axil_;
  AxilSlave slave_;
  AxilOut slave_out_;
  uint64_t slave_mismatch_ = 0;
  uint64_t slot_block_busy_until_ = 0;
  std::unique_ptr<AxiMemSlave> mem_;
  AdcDriver adc_;
  PpsMonitor pps_;
  IrqMonitor irq_;
  std::unique_ptr<Scoreboard> sb_;
  std::unique_ptr<BgModel> model_;
  bool model_live_ = false;
  uint64_t cycle_ = 0;
  bool rst_n_ = false;
  int sync_left_ = 0;
  bool port_reset_ = true;
  bool ever_reset_ = false;
  bool first_reset_cycle_ = false;
  bool first_edge_errors_ = false;
  AxilIn axil_in_;
  AxiIn axi_in_;
  bool adc_valid_ = false;
  int16_t adc_a_ = 0, adc_b_ = 0, adc_e_ = 0;
  uint64_t pin_mismatch_ = 0;

  // strobe timestamps, indexed by n mod kTsDepth
  static constexpr uint64_t kTsDepth = 1u << 17;
  std::vector<BgTime> ts_;
  uint64_t ts_count_ = 0;
};

}  // namespace bgtb
