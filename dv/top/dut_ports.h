// Port drive and sample of a Verilated top

#pragma once

#include <memory>

#include "ports.h"

namespace krk {

// Full is false for the drive-only top, which has no converter inputs and no
// link transmitter
template <typename Top, bool Full>
class TopPorts : public DutPorts {
 public:
  TopPorts(VerilatedContext* context, const char* name) : top_(new Top(context, name)) {}

  bool full() const override { return Full; }
  void set_clock(bool level) override { top_->clk_i = level; }
  void set_reset(bool asserted) override { top_->rst_ni = asserted ? 0 : 1; }
  void eval() override { top_->eval(); }
  void final() override { top_->final(); }

  void drive(const PinInputs& pins) override {
    Top& dut = *top_;
    dut.rst_ni = pins.reset ? 0 : 1;

    // AXI4-Lite master
    dut.s_axil_awvalid_i = pins.axil.awvalid;
    dut.s_axil_awaddr_i = pins.axil.awaddr & 0xFFFFFF;
    dut.s_axil_wvalid_i = pins.axil.wvalid;
    dut.s_axil_wdata_i = pins.axil.wdata;
    dut.s_axil_wstrb_i = pins.axil.wstrb;
    dut.s_axil_bready_i = pins.axil.bready;
    dut.s_axil_arvalid_i = pins.axil.arvalid;
    dut.s_axil_araddr_i = pins.axil.araddr & 0xFFFFFF;
    dut.s_axil_rready_i = pins.axil.rready;

    // AXI4 slave memory
    dut.m_axi_awready_i = pins.axi.awready;
    dut.m_axi_wready_i = pins.axi.wready;
    dut.m_axi_bvalid_i = pins.axi.bvalid;
    dut.m_axi_bresp_i = pins.axi.bresp;

    // Link receive port and sync
    dut.link_rx_valid_i = pins.link.rx_valid;
    dut.link_rx_sop_i = pins.link.rx_sop;
    dut.link_rx_data_i = pins.link.rx_data;
    dut.sync_i = pins.sync;

    // Converters
    if constexpr (Full) {
      for (unsigned f = 0; f < kFeedlines; ++f) {
        const AdcCycle& adc = pins.adc[f];
        set_bits(dut.adc_valid_i, f, 1, adc.valid);
        set_bits(dut.adc_overrange_i, f * kLanes, kLanes, adc.overrange);
        for (unsigned k = 0; k < kLanes; ++k) {
          set_bits(dut.adc_sample_i, (f * kLanes + k) * 12, 12, static_cast<uint16_t>(adc.sample[k]) & 0xFFF);
        }
      }
    }
  }

  void sample(PinOutputs& pins) override {
    Top& dut = *top_;

    // AXI4-Lite slave outputs
    pins.axil.awready = dut.s_axil_awready_o;
    pins.axil.wready = dut.s_axil_wready_o;
    pins.axil.bvalid = dut.s_axil_bvalid_o;
    pins.axil.bresp = dut.s_axil_bresp_o;
    pins.axil.arready = dut.s_axil_arready_o;
    pins.axil.rvalid = dut.s_axil_rvalid_o;
    pins.axil.rdata = dut.s_axil_rdata_o;
    pins.axil.rresp = dut.s_axil_rresp_o;

    // AXI4 master of the result DMA
    pins.axi.awvalid = dut.m_axi_awvalid_o;
    pins.axi.awaddr = dut.m_axi_awaddr_o;
    pins.axi.awlen = dut.m_axi_awlen_o;
    pins.axi.awsize = dut.m_axi_awsize_o;
    pins.axi.awburst = dut.m_axi_awburst_o;
    pins.axi.wvalid = dut.m_axi_wvalid_o;
    for (unsigned w = 0; w < 4; ++w) pins.axi.wdata[w] = static_cast<uint32_t>(get_bits(dut.m_axi_wdata_o, 32 * w, 32));
    pins.axi.wstrb = dut.m_axi_wstrb_o;
    pins.axi.wlast = dut.m_axi_wlast_o;
    pins.axi.bready = dut.m_axi_bready_o;

    // Link transmit port
    pins.link.tx_valid = false;
    pins.link.tx_sop = false;
    pins.link.tx_data = 0;
    if constexpr (Full) {
      pins.link.tx_valid = dut.link_tx_valid_o;
      pins.link.tx_sop = dut.link_tx_sop_o;
      pins.link.tx_data = dut.link_tx_data_o;
    }

    // Pulse triggers
    pins.triggers.clear();
    for (unsigned port = 0; port < kTriggerPorts; ++port) {
      if (!get_bits(dut.trig_valid_o, port, 1)) continue;
      Trigger trigger;
      trigger.port = port;
      trigger.wave = static_cast<unsigned>(get_bits(dut.trig_wave_o, port * 10, 10));
      trigger.amplitude = static_cast<unsigned>(get_bits(dut.trig_amplitude_o, port * 16, 16));
      trigger.frame_phase = static_cast<unsigned>(get_bits(dut.trig_frame_phase_o, port * 16, 16));
      trigger.fine_delay = static_cast<unsigned>(get_bits(dut.trig_fine_delay_o, port * 3, 3));
      trigger.late = get_bits(dut.trig_late_o, port, 1);
      pins.triggers.push_back(trigger);
    }
    pins.irq = dut.irq_o;
  }

 private:
  std::unique_ptr<Top> top_;
};

}  // namespace krk
