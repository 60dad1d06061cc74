// =============================================================================
// tb_device.h : Verilator model of vgm_lsr_top behind the pin image
// =============================================================================
#pragma once

#include <memory>
#include <type_traits>
#include <utility>

#include "Vvgm_lsr_top.h"
#include "tb_ports.h"
#include "verilated.h"

namespace tb {

// -----------------------------------------------------------------------------
// Statistics outputs that a build may lack
// -----------------------------------------------------------------------------
template <typename Top, typename = void>
struct HasProbeStats : std::false_type {};
template <typename Top>
struct HasProbeStats<Top, std::void_t<decltype(std::declval<Top&>().stat_eye0_probe_tiles),
                                      decltype(std::declval<Top&>().stat_eye1_probe_tiles)>> : std::true_type {};

template <typename Top, typename = void>
struct HasRidStats : std::false_type {};
template <typename Top>
struct HasRidStats<Top, std::void_t<decltype(std::declval<Top&>().stat_eye0_rid_busy),
                                    decltype(std::declval<Top&>().stat_eye1_rid_busy)>> : std::true_type {};

template <typename Top, typename = void>
struct HasSlotStats : std::false_type {};
template <typename Top>
struct HasSlotStats<Top, std::void_t<decltype(std::declval<Top&>().stat_eye0_slot_busy),
                                     decltype(std::declval<Top&>().stat_eye1_slot_busy),
                                     decltype(std::declval<Top&>().stat_eye0_slot_wait),
                                     decltype(std::declval<Top&>().stat_eye1_slot_wait)>> : std::true_type {};

template <typename Top, typename = void>
struct HasDataStats : std::false_type {};
template <typename Top>
struct HasDataStats<Top, std::void_t<decltype(std::declval<Top&>().stat_eye0_data_cycle),
                                     decltype(std::declval<Top&>().stat_eye1_data_cycle)>> : std::true_type {};

template <typename Top, typename = void>
struct HasFlipStats : std::false_type {};
template <typename Top>
struct HasFlipStats<Top, std::void_t<decltype(std::declval<Top&>().stat_eye0_flip),
                                     decltype(std::declval<Top&>().stat_eye1_flip)>> : std::true_type {};

template <typename Top>
void capture_optional_stats(Top& t, StatsPins& stats) {
  if constexpr (HasProbeStats<Top>::value) {
    stats.probes_available = true;
    stats.probe_tiles[0]   = t.stat_eye0_probe_tiles;
    stats.probe_tiles[1]   = t.stat_eye1_probe_tiles;
  }
  if constexpr (HasRidStats<Top>::value) {
    stats.read_ids_available = true;
    stats.rid_busy[0]        = t.stat_eye0_rid_busy;
    stats.rid_busy[1]        = t.stat_eye1_rid_busy;
  }
  if constexpr (HasSlotStats<Top>::value) {
    stats.slots_available = true;
    stats.slot_busy[0]    = t.stat_eye0_slot_busy;
    stats.slot_busy[1]    = t.stat_eye1_slot_busy;
    stats.slot_wait[0]    = t.stat_eye0_slot_wait;
    stats.slot_wait[1]    = t.stat_eye1_slot_wait;
  }
  if constexpr (HasDataStats<Top>::value) {
    stats.data_available = true;
    stats.data_cycle[0]  = t.stat_eye0_data_cycle;
    stats.data_cycle[1]  = t.stat_eye1_data_cycle;
  }
  if constexpr (HasFlipStats<Top>::value) {
    stats.flip_available = true;
    stats.flip[0]        = t.stat_eye0_flip;
    stats.flip[1]        = t.stat_eye1_flip;
  }
}

class VerilatedDevice : public Device {
 public:
  explicit VerilatedDevice(VerilatedContext* context)
      : context_(context), top_(new Vvgm_lsr_top(context, "top")) {
    // rst_n starts high so that the first assertion is a falling edge; a
    // random initial low would otherwise leave the flops unreset
    top_->clk   = 0;
    top_->rst_n = 1;
    top_->eval();
  }
  ~VerilatedDevice() override { top_->final(); }

  void apply(const TopPins& pins) override {
    // The falling clock edge is folded into the input update
    Vvgm_lsr_top& t = *top_;
    t.clk            = 0;
    t.rst_n          = pins.rst_n;
    t.s_axil_awvalid = pins.axil.awvalid;
    t.s_axil_awaddr  = pins.axil.awaddr & 0xFFF;
    t.s_axil_awprot  = 0;
    t.s_axil_wvalid  = pins.axil.wvalid;
    t.s_axil_wdata   = pins.axil.wdata;
    t.s_axil_wstrb   = pins.axil.wstrb;
    t.s_axil_bready  = pins.axil.bready;
    t.s_axil_arvalid = pins.axil.arvalid;
    t.s_axil_araddr  = pins.axil.araddr & 0xFFF;
    t.s_axil_arprot  = 0;
    t.s_axil_rready  = pins.axil.rready;

    t.m_axi_arready = pins.axi.arready;
    t.m_axi_rvalid  = pins.axi.rvalid;
    t.m_axi_rid     = pins.axi.rid;
    for (int word = 0; word < 8; ++word) t.m_axi_rdata[word] = pins.axi.rdata[word];
    t.m_axi_rresp = pins.axi.rresp;
    t.m_axi_rlast = pins.axi.rlast;

    t.pose_valid = pins.pose.valid;
    t.pose_eye   = pins.pose.eye;
    t.pose_band  = pins.pose.band;
    t.pose_seq   = pins.pose.seq;
    for (int word = 0; word < 9; ++word) t.pose_coeff[word] = pins.pose.coeff[word];

    t.m_axis_eye0_tready = pins.stream[0].tready;
    t.m_axis_eye1_tready = pins.stream[1].tready;
    t.eval();
  }

  void capture(TopPins& pins) override {
    Vvgm_lsr_top& t = *top_;
    pins.axil.awready = t.s_axil_awready;
    pins.axil.wready  = t.s_axil_wready;
    pins.axil.bvalid  = t.s_axil_bvalid;
    pins.axil.bresp   = t.s_axil_bresp;
    pins.axil.arready = t.s_axil_arready;
    pins.axil.rvalid  = t.s_axil_rvalid;
    pins.axil.rdata   = t.s_axil_rdata;
    pins.axil.rresp   = t.s_axil_rresp;
    pins.axil.irq     = t.irq;

    pins.axi.arvalid = t.m_axi_arvalid;
    pins.axi.arid    = t.m_axi_arid;
    pins.axi.araddr  = t.m_axi_araddr;
    pins.axi.arlen   = t.m_axi_arlen;
    pins.axi.arsize  = t.m_axi_arsize;
    pins.axi.arburst = t.m_axi_arburst;
    pins.axi.arcache = t.m_axi_arcache;
    pins.axi.arprot  = t.m_axi_arprot;
    pins.axi.rready  = t.m_axi_rready;

    pins.pose.ready = t.pose_ready;

    pins.stream[0].tvalid = t.m_axis_eye0_tvalid;
    pins.stream[0].tdata  = t.m_axis_eye0_tdata;
    pins.stream[0].tkeep  = t.m_axis_eye0_tkeep;
    pins.stream[0].tlast  = t.m_axis_eye0_tlast;
    pins.stream[0].tuser  = t.m_axis_eye0_tuser;
    pins.stream[1].tvalid = t.m_axis_eye1_tvalid;
    pins.stream[1].tdata  = t.m_axis_eye1_tdata;
    pins.stream[1].tkeep  = t.m_axis_eye1_tkeep;
    pins.stream[1].tlast  = t.m_axis_eye1_tlast;
    pins.stream[1].tuser  = t.m_axis_eye1_tuser;

#ifdef VGM_TOP_STATS
    pins.stats.available       = true;
    pins.stats.pair_offered[0] = t.stat_eye0_pair_offered;
    pins.stats.pair_taken[0]   = t.stat_eye0_pair_taken;
    pins.stats.lb_blocked[0]   = t.stat_eye0_lb_blocked;
    pins.stats.pair_offered[1] = t.stat_eye1_pair_offered;
    pins.stats.pair_taken[1]   = t.stat_eye1_pair_taken;
    pins.stats.lb_blocked[1]   = t.stat_eye1_lb_blocked;
    capture_optional_stats(t, pins.stats);
#endif
  }

  void clock_edge() override {
    context_->timeInc(1);
    top_->clk = 1;
    top_->eval();
    context_->timeInc(1);
  }

  bool failed() const override { return context_->gotError() || context_->gotFinish(); }

 private:
  VerilatedContext*             context_;
  std::unique_ptr<Vvgm_lsr_top> top_;
};

}  // namespace tb
