// =============================================================================
// tb_axil.cpp : AXI4-Lite master driver and response checks
// =============================================================================
#include "tb_axil.h"

namespace tb {

AxiLiteOpPtr AxiLiteMaster::queue_write(uint32_t address, uint32_t data, uint8_t strobe, int expect_resp,
                                        uint64_t not_before) {
  auto op         = std::make_shared<AxiLiteOp>();
  op->write       = true;
  op->address     = address;
  op->data        = data;
  op->strobe      = strobe;
  op->expect_resp = expect_resp;
  op->not_before  = not_before;
  writes_.push_back(op);
  return op;
}

AxiLiteOpPtr AxiLiteMaster::queue_read(uint32_t address, int expect_resp, uint64_t not_before) {
  auto op         = std::make_shared<AxiLiteOp>();
  op->address     = address;
  op->expect_resp = expect_resp;
  op->not_before  = not_before;
  reads_.push_back(op);
  return op;
}

bool AxiLiteMaster::idle() const { return !write_ && !read_ && writes_.empty() && reads_.empty(); }

// -----------------------------------------------------------------------------
// Cycle phases
// -----------------------------------------------------------------------------
void AxiLiteMaster::drive(TopPins& pins, const CycleInfo& info) {
  AxiLitePins& axil = pins.axil;
  if (passive) return;

  // Next write: AW and W each start after its own random delay
  if (!write_ && !writes_.empty() && writes_.front()->not_before <= info.cycle) {
    write_ = writes_.front();
    writes_.pop_front();
    aw_done_ = w_done_ = false;
    int skew = int(rng_.range(-channel_skew_max, channel_skew_max));
    aw_at_   = info.cycle + uint64_t(skew > 0 ? skew : 0);
    w_at_    = info.cycle + uint64_t(skew < 0 ? -skew : 0);
  }
  if (!read_ && !reads_.empty() && reads_.front()->not_before <= info.cycle) {
    read_ = reads_.front();
    reads_.pop_front();
    ar_done_ = false;
  }

  axil.awvalid = write_ && !aw_done_ && info.cycle >= aw_at_;
  axil.awaddr  = write_ ? write_->address : 0;
  axil.wvalid  = write_ && !w_done_ && info.cycle >= w_at_;
  axil.wdata   = write_ ? write_->data : 0;
  axil.wstrb   = write_ ? write_->strobe : 0;
  axil.bready  = rng_.chance(ready_chance);
  axil.arvalid = read_ && !ar_done_;
  axil.araddr  = read_ ? read_->address : 0;
  axil.rready  = rng_.chance(ready_chance);
}

void AxiLiteMaster::sample(const TopPins& pins, const CycleInfo& info) {
  const AxiLitePins& axil = pins.axil;
  if (passive) b_stalled_ = r_stalled_ = false;
  if (info.in_reset || passive) return;

  // Responses held while stalled
  if (b_stalled_ && (!axil.bvalid || axil.bresp != last_bresp_))
    TB_ERROR(info.cycle, "axil: B dropped or changed while BREADY low");
  if (r_stalled_ && (!axil.rvalid || axil.rdata != last_rdata_ || axil.rresp != last_rresp_))
    TB_ERROR(info.cycle, "axil: R dropped or changed while RREADY low");
  b_stalled_  = axil.bvalid && !axil.bready;
  r_stalled_  = axil.rvalid && !axil.rready;
  last_bresp_ = axil.bresp;
  last_rdata_ = axil.rdata;
  last_rresp_ = axil.rresp;

  // Write channel
  if (axil.awvalid && axil.awready) aw_done_ = true;
  if (axil.wvalid && axil.wready) w_done_ = true;
  if (write_ && aw_done_ && w_done_ && write_->accept_cycle == 0 &&
      ((axil.awvalid && axil.awready) || (axil.wvalid && axil.wready))) {
    write_->accept_cycle = info.cycle;
    if (on_write_accept) on_write_accept(*write_, info.cycle);
  }

  if (axil.bvalid) {
    if (!write_ || !aw_done_ || !w_done_ || (write_->accept_cycle == info.cycle))
      TB_ERROR(info.cycle, "axil: BVALID without a completed write");
    else if (axil.bready) {
      write_->resp           = axil.bresp;
      write_->complete_cycle = info.cycle;
      write_->done           = true;
      if (write_->expect_resp >= 0 && axil.bresp != write_->expect_resp)
        TB_ERROR(info.cycle, "axil: write 0x%03x BRESP %u, expected %d", write_->address, axil.bresp,
                 write_->expect_resp);
      write_.reset();
    }
  }

  // Read channel
  if (axil.arvalid && axil.arready) {
    ar_done_             = true;
    read_->accept_cycle  = info.cycle;
  }
  if (axil.rvalid) {
    if (!read_ || !ar_done_ || read_->accept_cycle == info.cycle)
      TB_ERROR(info.cycle, "axil: RVALID without an accepted read");
    else if (axil.rready) {
      read_->resp           = axil.rresp;
      read_->read_data      = axil.rdata;
      read_->complete_cycle = info.cycle;
      read_->done           = true;
      if (read_->expect_resp >= 0 && axil.rresp != read_->expect_resp)
        TB_ERROR(info.cycle, "axil: read 0x%03x RRESP %u, expected %d", read_->address, axil.rresp,
                 read_->expect_resp);
      read_.reset();
    }
  }
}

void AxiLiteMaster::reset() {
  write_.reset();
  read_.reset();
  writes_.clear();
  reads_.clear();
  b_stalled_ = r_stalled_ = false;
}

}  // namespace tb
