// Testbench top behind the pin image, through DPI-C

#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "pins.h"
#include "svdpi.h"

class DpiDut : public Dut {
 public:
  DpiDut();
  void apply(Pins& pins) override;
  void tick() override;
  bool failed() const override { return unknown_outputs_ > 0; }

  // Widths of the packed images on both sides must agree
  bool layout_matches(int in_width, int out_width) const;

 private:
  struct Field {
    const char* name;
    int width;
    int lanes;
    int from_top;
  };

  class Image {
   public:
    Field add(const char* name, int width, int lanes = 1);
    int lsb(const Field& field, int lane) const;
    int width() const { return cursor_; }

   private:
    int cursor_ = 0;
  };

  void put(const Field& field, int lane, uint64_t value);
  void put_bytes(const Field& field, int lane, const uint8_t* bytes, int count);
  uint64_t get(const Field& field, int lane);
  void get_bytes(const Field& field, int lane, uint8_t* bytes, int count);
  void report_unknown(const Field& field, int lane);

  svScope scope_;
  uint64_t cycle_ = 0;
  // Clock edges in reset before the outputs are checked: the reset stages and one more
  static constexpr int kResetEdges = 3;
  int reset_edges_ = 0;
  bool rst_n_ = false;
  int unknown_outputs_ = 0;
  bool check_ = false;
  Image in_;
  Image out_;
  std::vector<svBitVecVal> in_bits_;
  std::vector<svLogicVecVal> out_bits_;

  // Inputs, most significant first
  Field i_rst_n_, i_s_awvalid_, i_s_awid_, i_s_awaddr_, i_s_awlen_, i_s_awsize_, i_s_awburst_,
      i_s_awuser_, i_s_wvalid_, i_s_wdata_, i_s_wstrb_, i_s_wlast_, i_s_bready_, i_s_arvalid_,
      i_s_arid_, i_s_araddr_, i_s_arlen_, i_s_arsize_, i_s_arburst_, i_s_aruser_, i_s_rready_,
      i_m_awready_, i_m_wready_, i_m_bvalid_, i_m_bid_, i_m_bresp_, i_m_arready_, i_m_rvalid_,
      i_m_rid_, i_m_rdata_, i_m_rresp_, i_m_rlast_, i_psel_, i_penable_, i_pwrite_, i_paddr_,
      i_pwdata_, i_pstrb_, i_pprot_, i_mem_ready_;

  // Outputs, most significant first
  Field o_s_awready_, o_s_wready_, o_s_bvalid_, o_s_bid_, o_s_bresp_, o_s_arready_, o_s_rvalid_,
      o_s_rid_, o_s_rdata_, o_s_rresp_, o_s_rlast_, o_m_awvalid_, o_m_awid_, o_m_awaddr_,
      o_m_awlen_, o_m_awsize_, o_m_awburst_, o_m_awuser_, o_m_wvalid_, o_m_wdata_, o_m_wstrb_,
      o_m_wlast_, o_m_bready_, o_m_arvalid_, o_m_arid_, o_m_araddr_, o_m_arlen_, o_m_arsize_,
      o_m_arburst_, o_m_rready_, o_pready_, o_prdata_, o_pslverr_, o_irq_err_, o_irq_maint_;
};
