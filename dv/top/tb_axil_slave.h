// AXI4-Lite register slave of the host section without the block, for runs of the model alone
#pragma once

#include <functional>
#include <string>

#include "tb_ports.h"

namespace bgtb {

struct AxilAccess {
  bool write = false;
  uint16_t addr = 0;
  uint32_t data = 0;
  uint8_t strb = 0xF;
  uint64_t accept = 0;  // cycle whose edge accepted it (the later half of a write)
};

// Readies, response times and held responses as the host section gives them with the access
// engine idle. The response is asked for through `perform` in the first cycle it is valid, which
// is where the lockstep harness hands an access to the model. Beside the block the same timing
// is compared with the block's, access by access.
class AxilSlave {
 public:
  // The host section fixes the engine's time (accepted at edge k, valid after edge k+3) and puts
  // the slot blocks one or two cycles later. Which of the two a shadow word and a template take,
  // that the slots' weight words take the later one, and that a refusal without a bus access
  // (alignment, strobes, an address outside every block) answers one cycle early, the section
  // leaves open; these were read off the block with
  // +check_slave, which keeps comparing them in every lockstep run that carries it.
  static unsigned latency(const AxilAccess& a) {
    const unsigned engine = 4;
    bool aligned = (a.addr & 3) == 0 && (!a.write || a.strb == 0xF);
    if (!aligned || !in_block(a.addr)) return engine - 1;
    if (!slot_block(a.addr)) return engine;
    return template_block(a.addr) || weight_block(a.addr) ? engine + 2 : engine + 1;
  }
  // Blocks of the register map: global to data pulses, ECD weights and nulling, then the slots'
  // shadow words and commit, status, weights, WEIGHT2 and templates
  static bool in_block(uint16_t addr) { return addr < 0x0988 || slot_block(addr); }
  static bool slot_block(uint16_t addr) {
    return (addr >= 0x1000 && addr < 0x2800) || (addr >= 0x3000 && addr < 0x3080) || template_block(addr);
  }
  static bool template_block(uint16_t addr) { return addr >= 0x4000 && addr < 0x6000; }
  static bool weight_block(uint16_t addr) { return addr >= 0x2400 && addr < 0x2800; }

  // Response (0 OKAY, 2 SLVERR) and read data of an access
  std::function<uint8_t(const AxilAccess&, uint32_t* rdata)> perform;
  // An access whose timing the host section leaves open here
  std::function<void(uint64_t cycle, const std::string&)> refuse;

  AxilOut outputs(uint64_t cycle, bool in_reset) {
    AxilOut o;
    if (in_reset) return o;
    if (wr_due_ && cycle == wr_.accept + latency(wr_)) {
      wr_due_ = false;
      bvalid_ = true;
      bresp_ = perform ? perform(wr_, nullptr) : 0;
    }
    if (rd_due_ && cycle == rd_.accept + latency(rd_)) {
      rd_due_ = false;
      rvalid_ = true;
      rdata_ = 0;
      rresp_ = perform ? perform(rd_, &rdata_) : 0;
      if (rresp_) rdata_ = 0;
    }
    o.awready = !aw_held_;
    o.wready = !w_held_;
    o.arready = !ar_held_;
    o.bvalid = bvalid_;
    o.bresp = bresp_;
    o.rvalid = rvalid_;
    o.rresp = rresp_;
    o.rdata = rdata_;
    return o;
  }

  // Handshakes of the edge that ends `cycle`, with the values held before it
  void edge(uint64_t cycle, const AxilIn& in, const AxilOut& out, bool in_reset) {
    if (in_reset) return;
    if (out.bvalid && in.bready) {
      bvalid_ = false;
      aw_held_ = w_held_ = wr_taken_ = false;
    }
    if (out.rvalid && in.rready) {
      rvalid_ = false;
      ar_held_ = false;
    }
    if (in.awvalid && out.awready) {
      aw_held_ = true;
      wr_.addr = in.awaddr;
    }
    if (in.wvalid && out.wready) {
      w_held_ = true;
      wr_.data = in.wdata;
      wr_.strb = in.wstrb;
    }
    bool wr_new = aw_held_ && w_held_ && !wr_taken_;
    bool rd_new = in.arvalid && out.arready;
    if (wr_new) {
      wr_taken_ = wr_due_ = true;
      wr_.write = true;
      wr_.accept = cycle;
    }
    if (rd_new) {
      ar_held_ = rd_due_ = true;
      rd_.write = false;
      rd_.addr = in.araddr;
      rd_.accept = cycle;
    }
    // The engine takes one access at a time, so a second access in flight waits for a time that
    // depends on the first one's block. That is not served here.
    bool wr_open = wr_due_ || bvalid_, rd_open = rd_due_ || rvalid_;
    if ((wr_new || rd_new) && wr_open && rd_open && refuse)
      refuse(cycle, "a write and a read in the access engine together");
  }

  void reset() {
    aw_held_ = w_held_ = ar_held_ = wr_taken_ = false;
    wr_due_ = rd_due_ = false;
    bvalid_ = rvalid_ = false;
    bresp_ = rresp_ = 0;
    rdata_ = 0;
  }

 private:
  AxilAccess wr_, rd_;
  bool aw_held_ = false, w_held_ = false, ar_held_ = false, wr_taken_ = false;
  bool wr_due_ = false, rd_due_ = false;
  bool bvalid_ = false, rvalid_ = false;
  uint8_t bresp_ = 0, rresp_ = 0;
  uint32_t rdata_ = 0;
};

}  // namespace bgtb
