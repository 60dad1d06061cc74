// =============================================================================
// tb_pose.cpp : pose port driver
// =============================================================================
#include "tb_pose.h"

namespace tb {

PoseXferPtr PoseDriver::queue(const PoseXfer& xfer) {
  auto pointer = std::make_shared<PoseXfer>(xfer);
  pending_.push_back(pointer);
  return pointer;
}

void PoseDriver::drive(TopPins& pins, const CycleInfo& info) {
  PosePins& pose = pins.pose;
  if (!current_ && !pending_.empty() && pending_.front()->not_before <= info.cycle) {
    current_ = pending_.front();
    pending_.pop_front();
    current_->present_cycle = info.cycle;
  }

  // Idle cycles carry random payload so that nothing relies on it
  pose.valid = bool(current_);
  if (current_) {
    pose.eye  = current_->eye;
    pose.band = uint8_t(current_->band);
    pose.seq  = current_->seq;
    for (int i = 0; i < 9; ++i) pose.coeff[i] = uint32_t(current_->coeff[i]);
  } else {
    pose.eye  = rng_.chance(0.5);
    pose.band = uint8_t(rng_.next());
    pose.seq  = uint16_t(rng_.next());
    for (int i = 0; i < 9; ++i) pose.coeff[i] = uint32_t(rng_.next());
  }
}

void PoseDriver::sample(const TopPins& pins, const CycleInfo& info) {
  const PosePins& pose = pins.pose;
  if (info.in_reset) return;

  if (pose.valid && expect_ready && !info.ready_hold) {
    bool expected = expect_ready(pose.eye, pose.band, info.cycle);
    if (expected != pose.ready)
      TB_ERROR(info.cycle, "pose: pose_ready %d for eye %d, expected %d", pose.ready, pose.eye, expected);
  }

  if (pose.valid && pose.ready && current_) {
    current_->done         = true;
    current_->accept_cycle = info.cycle;
    if (on_accept) on_accept(*current_, info.cycle);
    current_.reset();
  }
}

void PoseDriver::reset() {
  pending_.clear();
  current_.reset();
}

}  // namespace tb
