// =============================================================================
// tb_env.h : clocking, reset and components around the device
// =============================================================================
#pragma once

#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "tb_axi_mem.h"
#include "tb_axil.h"
#include "tb_pose.h"
#include "tb_ports.h"
#include "tb_stream.h"
#include "tb_util.h"

namespace tb {

class Env {
 public:
  Env(Device& device, uint64_t seed);

  // -------------------------------------------------------------------------
  // Clock and reset
  // -------------------------------------------------------------------------
  void step();
  void run(uint64_t cycles);
  // Steps until done() holds; a timeout is an error and returns false
  bool run_until(const std::function<bool()>& done, uint64_t limit, const char* what);

  // rst_n falls at once, between edges; release_reset() raises it for the next cycle
  void assert_reset();
  void release_reset();
  bool in_reset() const { return rst_n_ == false || rise_edges_ < 2; }
  // First cycle out of reset, before the registered ready outputs rise
  bool ready_hold() const { return rst_n_ && rise_edges_ == 2; }
  // First cycle in which the logic is out of reset after the last release
  uint64_t reset_end_cycle() const { return reset_end_cycle_; }

  uint64_t cycle() const { return cycle_; }
  bool     aborted() const { return aborted_; }
  void     set_watchdog(uint64_t cycle) { watchdog_ = cycle; }

  // Component driven after the standard ones, so that it can take over a port
  void attach(Component* component) { components_.push_back(component); }

  // Called after sample() in every cycle
  std::vector<std::function<void(const TopPins&, const CycleInfo&)>> monitors;

  // -------------------------------------------------------------------------
  // Register access, blocking
  // -------------------------------------------------------------------------
  uint8_t  write(uint32_t address, uint32_t data, int expect_resp = 0, AxiLiteOpPtr* op = nullptr);
  uint32_t read(uint32_t address, int expect_resp = 0);

  Rng          rng;
  SparseMemory memory;
  AxiMemory    axi;
  AxiLiteMaster axil;
  PoseDriver   pose;
  StreamSink   sink0, sink1;
  StreamSink&  sink(int eye) { return eye ? sink1 : sink0; }
  TopPins&     pins() { return pins_; }

  uint64_t reset_violations = 0;

 private:
  void check_reset_outputs(const TopPins& pins, const char* when);

  Device&                 device_;
  TopPins                 pins_;
  std::vector<Component*> components_;
  uint64_t                cycle_ = 0;
  bool                    rst_n_ = false;
  int                     rise_edges_ = 0;
  uint64_t                reset_end_cycle_ = 0;
  uint64_t                watchdog_ = ~0ull;
  bool                    aborted_ = false;
};

}  // namespace tb
