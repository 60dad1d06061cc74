// =============================================================================
// tb_pose.h : pose port driver
// =============================================================================
#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <functional>
#include <memory>

#include "tb_ports.h"
#include "tb_util.h"

namespace tb {

struct PoseXfer {
  int                     eye  = 0;
  int                     band = 0;
  uint16_t                seq  = 0;
  std::array<int32_t, 9>  coeff{};
  uint64_t                not_before = 0;

  // Results
  bool     done          = false;
  uint64_t present_cycle = 0;  // first cycle with pose_valid
  uint64_t accept_cycle  = 0;
};

using PoseXferPtr = std::shared_ptr<PoseXfer>;

class PoseDriver : public Component {
 public:
  explicit PoseDriver(Rng& rng) : rng_(rng) {}

  void drive(TopPins& pins, const CycleInfo& info) override;
  void sample(const TopPins& pins, const CycleInfo& info) override;
  void reset() override;

  PoseXferPtr queue(const PoseXfer& xfer);
  bool        idle() const { return !current_ && pending_.empty(); }

  // Called for every transfer taken, in the cycle of its edge
  std::function<void(const PoseXfer&, uint64_t cycle)> on_accept;
  // Expected pose_ready for the eye named on the port, checked when set
  std::function<bool(int eye, int band, uint64_t cycle)> expect_ready;

 private:
  Rng&                    rng_;
  std::deque<PoseXferPtr> pending_;
  PoseXferPtr             current_;
};

}  // namespace tb
