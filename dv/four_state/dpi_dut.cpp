// Testbench top behind the pin image, through DPI-C

#include "dpi_dut.h"

#include <cstdio>

#include "run_args.h"

// Tasks and functions of pt_llc_tb
extern "C" {
int tb_apply(const svBitVecVal* inputs, svLogicVecVal* outputs);
int tb_tick();
int tb_plusarg(const char* name, const char** value);
}

namespace {

constexpr int kMaxReports = 16;

// Scope of pt_llc_tb, so that exports resolve after an audit has moved the scope
svScope g_tb_scope = nullptr;

}  // namespace

DpiDut::Field DpiDut::Image::add(const char* name, int width, int lanes) {
  Field field{name, width, lanes, cursor_};
  cursor_ += width * lanes;
  return field;
}

int DpiDut::Image::lsb(const Field& field, int lane) const {
  return cursor_ - field.from_top - field.width * field.lanes + field.width * lane;
}

DpiDut::DpiDut() : scope_(svGetScope()) {
  g_tb_scope = scope_;

  // Lay out the inputs as pt_llc_tb concatenates them
  i_rst_n_ = in_.add("i_rst_n", 1);
  i_s_awvalid_ = in_.add("i_s_awvalid", 1, kNumPorts);
  i_s_awid_ = in_.add("i_s_awid", 6, kNumPorts);
  i_s_awaddr_ = in_.add("i_s_awaddr", 40, kNumPorts);
  i_s_awlen_ = in_.add("i_s_awlen", 8, kNumPorts);
  i_s_awsize_ = in_.add("i_s_awsize", 3, kNumPorts);
  i_s_awburst_ = in_.add("i_s_awburst", 2, kNumPorts);
  i_s_awuser_ = in_.add("i_s_awuser", 4, kNumPorts);
  i_s_wvalid_ = in_.add("i_s_wvalid", 1, kNumPorts);
  i_s_wdata_ = in_.add("i_s_wdata", 8 * kSubBytes, kNumPorts);
  i_s_wstrb_ = in_.add("i_s_wstrb", kSubBytes, kNumPorts);
  i_s_wlast_ = in_.add("i_s_wlast", 1, kNumPorts);
  i_s_bready_ = in_.add("i_s_bready", 1, kNumPorts);
  i_s_arvalid_ = in_.add("i_s_arvalid", 1, kNumPorts);
  i_s_arid_ = in_.add("i_s_arid", 6, kNumPorts);
  i_s_araddr_ = in_.add("i_s_araddr", 40, kNumPorts);
  i_s_arlen_ = in_.add("i_s_arlen", 8, kNumPorts);
  i_s_arsize_ = in_.add("i_s_arsize", 3, kNumPorts);
  i_s_arburst_ = in_.add("i_s_arburst", 2, kNumPorts);
  i_s_aruser_ = in_.add("i_s_aruser", 3, kNumPorts);
  i_s_rready_ = in_.add("i_s_rready", 1, kNumPorts);
  i_m_awready_ = in_.add("i_m_awready", 1);
  i_m_wready_ = in_.add("i_m_wready", 1);
  i_m_bvalid_ = in_.add("i_m_bvalid", 1);
  i_m_bid_ = in_.add("i_m_bid", 7);
  i_m_bresp_ = in_.add("i_m_bresp", 2);
  i_m_arready_ = in_.add("i_m_arready", 1);
  i_m_rvalid_ = in_.add("i_m_rvalid", 1);
  i_m_rid_ = in_.add("i_m_rid", 7);
  i_m_rdata_ = in_.add("i_m_rdata", 8 * kMgrBytes);
  i_m_rresp_ = in_.add("i_m_rresp", 2);
  i_m_rlast_ = in_.add("i_m_rlast", 1);
  i_psel_ = in_.add("i_psel", 1);
  i_penable_ = in_.add("i_penable", 1);
  i_pwrite_ = in_.add("i_pwrite", 1);
  i_paddr_ = in_.add("i_paddr", 12);
  i_pwdata_ = in_.add("i_pwdata", 32);
  i_pstrb_ = in_.add("i_pstrb", 4);
  i_pprot_ = in_.add("i_pprot", 3);
  i_mem_ready_ = in_.add("i_mem_ready", 1);

  // Lay out the outputs the same way
  o_s_awready_ = out_.add("o_s_awready", 1, kNumPorts);
  o_s_wready_ = out_.add("o_s_wready", 1, kNumPorts);
  o_s_bvalid_ = out_.add("o_s_bvalid", 1, kNumPorts);
  o_s_bid_ = out_.add("o_s_bid", 6, kNumPorts);
  o_s_bresp_ = out_.add("o_s_bresp", 2, kNumPorts);
  o_s_arready_ = out_.add("o_s_arready", 1, kNumPorts);
  o_s_rvalid_ = out_.add("o_s_rvalid", 1, kNumPorts);
  o_s_rid_ = out_.add("o_s_rid", 6, kNumPorts);
  o_s_rdata_ = out_.add("o_s_rdata", 8 * kSubBytes, kNumPorts);
  o_s_rresp_ = out_.add("o_s_rresp", 2, kNumPorts);
  o_s_rlast_ = out_.add("o_s_rlast", 1, kNumPorts);
  o_m_awvalid_ = out_.add("o_m_awvalid", 1);
  o_m_awid_ = out_.add("o_m_awid", 7);
  o_m_awaddr_ = out_.add("o_m_awaddr", 40);
  o_m_awlen_ = out_.add("o_m_awlen", 8);
  o_m_awsize_ = out_.add("o_m_awsize", 3);
  o_m_awburst_ = out_.add("o_m_awburst", 2);
  o_m_awuser_ = out_.add("o_m_awuser", 1);
  o_m_wvalid_ = out_.add("o_m_wvalid", 1);
  o_m_wdata_ = out_.add("o_m_wdata", 8 * kMgrBytes);
  o_m_wstrb_ = out_.add("o_m_wstrb", kMgrBytes);
  o_m_wlast_ = out_.add("o_m_wlast", 1);
  o_m_bready_ = out_.add("o_m_bready", 1);
  o_m_arvalid_ = out_.add("o_m_arvalid", 1);
  o_m_arid_ = out_.add("o_m_arid", 7);
  o_m_araddr_ = out_.add("o_m_araddr", 40);
  o_m_arlen_ = out_.add("o_m_arlen", 8);
  o_m_arsize_ = out_.add("o_m_arsize", 3);
  o_m_arburst_ = out_.add("o_m_arburst", 2);
  o_m_rready_ = out_.add("o_m_rready", 1);
  o_pready_ = out_.add("o_pready", 1);
  o_prdata_ = out_.add("o_prdata", 32);
  o_pslverr_ = out_.add("o_pslverr", 1);
  o_irq_err_ = out_.add("o_irq_err", 1);
  o_irq_maint_ = out_.add("o_irq_maint", 1);

  in_bits_.assign((in_.width() + 31) / 32, 0);
  out_bits_.assign((out_.width() + 31) / 32, svLogicVecVal{0, 0});
}

bool DpiDut::layout_matches(int in_width, int out_width) const {
  return in_width == in_.width() && out_width == out_.width();
}

void DpiDut::put(const Field& field, int lane, uint64_t value) {
  const int lsb = in_.lsb(field, lane);
  for (int i = 0; i < field.width; i++) {
    const int bit = lsb + i;
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1) {
      in_bits_[bit / 32] |= mask;
    } else {
      in_bits_[bit / 32] &= ~mask;
    }
  }
}

void DpiDut::put_bytes(const Field& field, int lane, const uint8_t* bytes, int count) {
  const int lsb = in_.lsb(field, lane);
  for (int i = 0; i < count; i++) {
    for (int b = 0; b < 8; b++) {
      const int bit = lsb + 8 * i + b;
      const uint32_t mask = 1u << (bit % 32);
      if ((bytes[i] >> b) & 1) {
        in_bits_[bit / 32] |= mask;
      } else {
        in_bits_[bit / 32] &= ~mask;
      }
    }
  }
}

// An unknown bit reads as 0 and fails the test while checking is on
uint64_t DpiDut::get(const Field& field, int lane) {
  const int lsb = out_.lsb(field, lane);
  uint64_t value = 0;
  bool unknown = false;
  for (int i = 0; i < field.width; i++) {
    const int bit = lsb + i;
    const svLogicVecVal& word = out_bits_[bit / 32];
    const uint32_t mask = 1u << (bit % 32);
    if (word.bval & mask) {
      unknown = true;
    } else if (word.aval & mask) {
      value |= 1ULL << i;
    }
  }
  if (unknown && check_) report_unknown(field, lane);
  return value;
}

void DpiDut::get_bytes(const Field& field, int lane, uint8_t* bytes, int count) {
  const int lsb = out_.lsb(field, lane);
  bool unknown = false;
  for (int i = 0; i < count; i++) {
    uint8_t byte = 0;
    for (int b = 0; b < 8; b++) {
      const int bit = lsb + 8 * i + b;
      const svLogicVecVal& word = out_bits_[bit / 32];
      const uint32_t mask = 1u << (bit % 32);
      if (word.bval & mask) {
        unknown = true;
      } else if (word.aval & mask) {
        byte |= static_cast<uint8_t>(1u << b);
      }
    }
    bytes[i] = byte;
  }
  if (unknown && check_) report_unknown(field, lane);
}

void DpiDut::report_unknown(const Field& field, int lane) {
  unknown_outputs_++;
  if (unknown_outputs_ > kMaxReports) return;
  if (field.lanes > 1) {
    printf("X or Z on %s of port %d in cycle %llu\n", field.name, lane,
           static_cast<unsigned long long>(cycle_));
  } else {
    printf("X or Z on %s in cycle %llu\n", field.name, static_cast<unsigned long long>(cycle_));
  }
  fflush(stdout);
}

void DpiDut::apply(Pins& pins) {
  rst_n_ = pins.rst_n;
  put(i_rst_n_, 0, pins.rst_n);

  // Subordinate port inputs
  for (int p = 0; p < kNumPorts; p++) {
    const SubPins& s = pins.s[p];
    put(i_s_awvalid_, p, s.awvalid);
    put(i_s_awid_, p, s.awid);
    put(i_s_awaddr_, p, s.awaddr);
    put(i_s_awlen_, p, s.awlen);
    put(i_s_awsize_, p, s.awsize);
    put(i_s_awburst_, p, s.awburst);
    put(i_s_awuser_, p, s.awuser);
    put(i_s_wvalid_, p, s.wvalid);
    put_bytes(i_s_wdata_, p, s.wdata.data(), kSubBytes);
    put(i_s_wstrb_, p, s.wstrb);
    put(i_s_wlast_, p, s.wlast);
    put(i_s_bready_, p, s.bready);
    put(i_s_arvalid_, p, s.arvalid);
    put(i_s_arid_, p, s.arid);
    put(i_s_araddr_, p, s.araddr);
    put(i_s_arlen_, p, s.arlen);
    put(i_s_arsize_, p, s.arsize);
    put(i_s_arburst_, p, s.arburst);
    put(i_s_aruser_, p, s.aruser);
    put(i_s_rready_, p, s.rready);
  }

  // Manager port inputs
  const MgrPins& m = pins.m;
  put(i_m_awready_, 0, m.awready);
  put(i_m_wready_, 0, m.wready);
  put(i_m_bvalid_, 0, m.bvalid);
  put(i_m_bid_, 0, m.bid);
  put(i_m_bresp_, 0, m.bresp);
  put(i_m_arready_, 0, m.arready);
  put(i_m_rvalid_, 0, m.rvalid);
  put(i_m_rid_, 0, m.rid);
  put_bytes(i_m_rdata_, 0, m.rdata.data(), kMgrBytes);
  put(i_m_rresp_, 0, m.rresp);
  put(i_m_rlast_, 0, m.rlast);

  // APB and memory-ready
  put(i_psel_, 0, pins.apb.psel);
  put(i_penable_, 0, pins.apb.penable);
  put(i_pwrite_, 0, pins.apb.pwrite);
  put(i_paddr_, 0, pins.apb.paddr);
  put(i_pwdata_, 0, pins.apb.pwdata);
  put(i_pstrb_, 0, pins.apb.pstrb);
  put(i_pprot_, 0, pins.apb.pprot);
  put(i_mem_ready_, 0, pins.mem_ready);

  svSetScope(scope_);
  tb_apply(in_bits_.data(), out_bits_.data());

  // Check control outputs in every cycle once three clock edges have seen reset, because the
  // block reset reaches the units through two register stages, and the payload of a channel
  // while it is valid
  const bool armed = reset_edges_ >= kResetEdges;
  for (int p = 0; p < kNumPorts; p++) {
    SubPins& s = pins.s[p];
    check_ = armed;
    s.awready = get(o_s_awready_, p);
    s.wready = get(o_s_wready_, p);
    s.bvalid = get(o_s_bvalid_, p);
    s.arready = get(o_s_arready_, p);
    s.rvalid = get(o_s_rvalid_, p);
    check_ = armed && s.bvalid;
    s.bid = static_cast<uint8_t>(get(o_s_bid_, p));
    s.bresp = static_cast<uint8_t>(get(o_s_bresp_, p));
    check_ = armed && s.rvalid;
    s.rid = static_cast<uint8_t>(get(o_s_rid_, p));
    get_bytes(o_s_rdata_, p, s.rdata.data(), kSubBytes);
    s.rresp = static_cast<uint8_t>(get(o_s_rresp_, p));
    s.rlast = get(o_s_rlast_, p);
  }

  // Manager port outputs
  MgrPins& mo = pins.m;
  check_ = armed;
  mo.awvalid = get(o_m_awvalid_, 0);
  mo.wvalid = get(o_m_wvalid_, 0);
  mo.bready = get(o_m_bready_, 0);
  mo.arvalid = get(o_m_arvalid_, 0);
  mo.rready = get(o_m_rready_, 0);
  check_ = armed && mo.awvalid;
  mo.awid = static_cast<uint8_t>(get(o_m_awid_, 0));
  mo.awaddr = get(o_m_awaddr_, 0);
  mo.awlen = static_cast<uint8_t>(get(o_m_awlen_, 0));
  mo.awsize = static_cast<uint8_t>(get(o_m_awsize_, 0));
  mo.awburst = static_cast<uint8_t>(get(o_m_awburst_, 0));
  mo.awuser = get(o_m_awuser_, 0);
  check_ = armed && mo.wvalid;
  get_bytes(o_m_wdata_, 0, mo.wdata.data(), kMgrBytes);
  mo.wstrb = static_cast<uint32_t>(get(o_m_wstrb_, 0));
  mo.wlast = get(o_m_wlast_, 0);
  check_ = armed && mo.arvalid;
  mo.arid = static_cast<uint8_t>(get(o_m_arid_, 0));
  mo.araddr = get(o_m_araddr_, 0);
  mo.arlen = static_cast<uint8_t>(get(o_m_arlen_, 0));
  mo.arsize = static_cast<uint8_t>(get(o_m_arsize_, 0));
  mo.arburst = static_cast<uint8_t>(get(o_m_arburst_, 0));

  // APB and interrupts; read data only on a completing read
  check_ = armed;
  pins.apb.pready = get(o_pready_, 0);
  pins.irq_err = get(o_irq_err_, 0);
  pins.irq_maint = get(o_irq_maint_, 0);
  const bool access = pins.apb.psel && pins.apb.penable && pins.apb.pready;
  check_ = armed && access;
  pins.apb.pslverr = get(o_pslverr_, 0);
  check_ = armed && access && !pins.apb.pwrite;
  pins.apb.prdata = static_cast<uint32_t>(get(o_prdata_, 0));
  check_ = false;
}

void DpiDut::tick() {
  svSetScope(scope_);
  tb_tick();
  if (reset_edges_ < kResetEdges) reset_edges_ = rst_n_ ? 0 : reset_edges_ + 1;
  cycle_++;
}

std::string run_plusarg(const char* name) {
  if (!g_tb_scope) return "";
  const svScope previous = svSetScope(g_tb_scope);
  const char* value = nullptr;
  const int found = tb_plusarg(name, &value);
  svSetScope(previous);
  return found && value ? value : "";
}
