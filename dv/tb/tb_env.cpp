// =============================================================================
// tb_env.cpp : clocking, reset and components around the device
// =============================================================================
#include "tb_env.h"

namespace tb {

Env::Env(Device& device, uint64_t seed)
    : rng(seed), axi(memory, rng), axil(rng), pose(rng), sink0(0, rng), sink1(1, rng), device_(device) {
  components_ = {&axi, &axil, &pose, &sink0, &sink1};
}

// -----------------------------------------------------------------------------
// Reset
// -----------------------------------------------------------------------------
void Env::check_reset_outputs(const TopPins& pins, const char* when) {
  struct Output {
    const char* name;
    bool        value;
  };
  const Output outputs[] = {
      {"s_axil_awready", pins.axil.awready},   {"s_axil_wready", pins.axil.wready},
      {"s_axil_bvalid", pins.axil.bvalid},     {"s_axil_arready", pins.axil.arready},
      {"s_axil_rvalid", pins.axil.rvalid},     {"irq", pins.axil.irq},
      {"m_axi_arvalid", pins.axi.arvalid},     {"m_axi_rready", pins.axi.rready},
      {"pose_ready", pins.pose.ready},         {"m_axis_eye0_tvalid", pins.stream[0].tvalid},
      {"m_axis_eye1_tvalid", pins.stream[1].tvalid},
  };
  for (const Output& output : outputs)
    if (output.value) {
      ++reset_violations;
      TB_ERROR(cycle_, "reset: %s high %s", output.name, when);
    }
}

void Env::assert_reset() {
  rst_n_      = false;
  rise_edges_ = 0;
  pins_.rst_n = false;
  for (Component* component : components_) component->reset();

  // Asynchronous: outputs must fall before the next edge
  device_.apply(pins_);
  device_.capture(pins_);
  check_reset_outputs(pins_, "right after rst_n fell");
}

void Env::release_reset() { rst_n_ = true; }

// -----------------------------------------------------------------------------
// One clock cycle
// -----------------------------------------------------------------------------
void Env::step() {
  CycleInfo info{cycle_, in_reset(), ready_hold()};
  pins_.rst_n = rst_n_;

  for (Component* component : components_) component->drive(pins_, info);
  device_.apply(pins_);
  device_.capture(pins_);

  if (info.in_reset) check_reset_outputs(pins_, "during reset");
  for (Component* component : components_) component->sample(pins_, info);
  for (auto& monitor : monitors) monitor(pins_, info);

  device_.clock_edge();
  device_.capture(pins_);
  if (rst_n_ && rise_edges_ < 3) {
    ++rise_edges_;
    if (rise_edges_ == 2) reset_end_cycle_ = cycle_ + 1;
  }
  ++cycle_;

  if (device_.failed() && !aborted_) {
    TB_ERROR(cycle_, "device stopped on an assertion or $stop");
    aborted_ = true;
  }
  if (cycle_ >= watchdog_ && !aborted_) {
    TB_ERROR(cycle_, "watchdog: cycle limit %llu reached", (unsigned long long)watchdog_);
    aborted_ = true;
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !aborted_; ++i) step();
}

bool Env::run_until(const std::function<bool()>& done, uint64_t limit, const char* what) {
  for (uint64_t i = 0; i < limit; ++i) {
    if (done()) return true;
    if (aborted_) return false;
    step();
  }
  if (done()) return true;
  TB_ERROR(cycle_, "timeout after %llu cycles waiting for %s", (unsigned long long)limit, what);
  aborted_ = true;
  return false;
}

// -----------------------------------------------------------------------------
// Register access
// -----------------------------------------------------------------------------
uint8_t Env::write(uint32_t address, uint32_t data, int expect_resp, AxiLiteOpPtr* op) {
  if (aborted_) return 0xFF;
  AxiLiteOpPtr pending = axil.queue_write(address, data, 0xF, expect_resp);
  run_until([&] { return pending->done; }, 2000, "AXI4-Lite write response");
  if (op) *op = pending;
  return pending->resp;
}

uint32_t Env::read(uint32_t address, int expect_resp) {
  if (aborted_) return 0;
  AxiLiteOpPtr pending = axil.queue_read(address, expect_resp);
  run_until([&] { return pending->done; }, 2000, "AXI4-Lite read response");
  return pending->read_data;
}

}  // namespace tb
