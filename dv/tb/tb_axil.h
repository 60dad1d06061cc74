// =============================================================================
// tb_axil.h : AXI4-Lite master driver and response checks
// =============================================================================
#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "tb_ports.h"
#include "tb_util.h"

namespace tb {

struct AxiLiteOp {
  bool     write       = false;
  uint32_t address     = 0;
  uint32_t data        = 0;
  uint8_t  strobe      = 0xF;
  int      expect_resp = 0;  // -1 accepts any response
  uint64_t not_before  = 0;  // earliest cycle to present

  // Results
  bool     done           = false;
  uint8_t  resp           = 0;
  uint32_t read_data      = 0;
  uint64_t accept_cycle   = 0;  // edge that took the last of AW and W, or AR
  uint64_t complete_cycle = 0;
};

using AxiLiteOpPtr = std::shared_ptr<AxiLiteOp>;

class AxiLiteMaster : public Component {
 public:
  explicit AxiLiteMaster(Rng& rng) : rng_(rng) {}

  void drive(TopPins& pins, const CycleInfo& info) override;
  void sample(const TopPins& pins, const CycleInfo& info) override;
  void reset() override;

  AxiLiteOpPtr queue_write(uint32_t address, uint32_t data, uint8_t strobe = 0xF, int expect_resp = 0,
                           uint64_t not_before = 0);
  AxiLiteOpPtr queue_read(uint32_t address, int expect_resp = 0, uint64_t not_before = 0);
  bool         idle() const;

  // Called in the cycle whose edge takes the last of AW and W
  std::function<void(const AxiLiteOp&, uint64_t cycle)> on_write_accept;

  // Random spacing between AW and W, and gaps on BREADY and RREADY
  int    channel_skew_max = 3;
  double ready_chance     = 0.8;
  // Port left to another driver, which then makes the checks
  bool   passive          = false;

 private:
  Rng&                     rng_;
  std::deque<AxiLiteOpPtr> writes_, reads_;
  AxiLiteOpPtr             write_, read_;
  bool                     aw_done_ = false, w_done_ = false, ar_done_ = false;
  uint64_t                 aw_at_ = 0, w_at_ = 0;
  uint64_t                 last_response_cycle_ = 0;
  bool                     b_stalled_ = false, r_stalled_ = false;
  uint8_t                  last_bresp_ = 0;
  uint32_t                 last_rdata_ = 0;
  uint8_t                  last_rresp_ = 0;
};

}  // namespace tb
