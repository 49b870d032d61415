// Verilated top behind the pin image

#include "verilated_dut.h"

#include <cstring>
#include <string>
#include <type_traits>

#include "Vpt_llc.h"
#include "run_args.h"
#include "verilated.h"

namespace {

// Field access on Verilator signals of any width
template <typename T>
void put_bits(T& sig, int lsb, int width, uint64_t value) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
    uint64_t word = static_cast<uint64_t>(sig);
    word &= ~(mask << lsb);
    word |= (value & mask) << lsb;
    sig = static_cast<T>(word);
  } else {
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      const uint32_t m = 1u << (bit % 32);
      if ((value >> i) & 1) {
        sig[bit / 32] |= m;
      } else {
        sig[bit / 32] &= ~m;
      }
    }
  }
}

template <typename T>
uint64_t get_bits(const T& sig, int lsb, int width) {
  if constexpr (std::is_integral_v<T>) {
    const uint64_t mask = width >= 64 ? ~0ULL : ((1ULL << width) - 1);
    return (static_cast<uint64_t>(sig) >> lsb) & mask;
  } else {
    uint64_t value = 0;
    for (int i = 0; i < width; i++) {
      const int bit = lsb + i;
      if ((sig[bit / 32] >> (bit % 32)) & 1) value |= 1ULL << i;
    }
    return value;
  }
}

// Byte-aligned copies for data buses
template <typename T>
void put_bytes(T& sig, int lsb, const uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) put_bits(sig, lsb + 8 * i, 8, bytes[i]);
}

template <typename T>
void get_bytes(const T& sig, int lsb, uint8_t* bytes, int count) {
  for (int i = 0; i < count; i++) bytes[i] = static_cast<uint8_t>(get_bits(sig, lsb + 8 * i, 8));
}

}  // namespace

VerilatedDut::VerilatedDut(VerilatedContext* context) : context_(context) {
  // The block reset reaches the units through two register stages, which start unknown, so the
  // assertions wait until three edges in reset have passed
  context_->assertOn(false);
  top_ = new Vpt_llc{context_};
  top_->i_clk = 0;
  top_->eval();
}

VerilatedDut::~VerilatedDut() { delete top_; }

void VerilatedDut::apply(Pins& pins) {
  Vpt_llc& t = *top_;
  t.i_clk = 0;
  t.i_rst_n = pins.rst_n;

  // Subordinate port inputs
  for (int p = 0; p < kNumPorts; p++) {
    const SubPins& s = pins.s[p];
    put_bits(t.i_s_awvalid, p, 1, s.awvalid);
    put_bits(t.i_s_awid, 6 * p, 6, s.awid);
    put_bits(t.i_s_awaddr, 40 * p, 40, s.awaddr);
    put_bits(t.i_s_awlen, 8 * p, 8, s.awlen);
    put_bits(t.i_s_awsize, 3 * p, 3, s.awsize);
    put_bits(t.i_s_awburst, 2 * p, 2, s.awburst);
    put_bits(t.i_s_awuser, 4 * p, 4, s.awuser);
    put_bits(t.i_s_wvalid, p, 1, s.wvalid);
    put_bytes(t.i_s_wdata, 128 * p, s.wdata.data(), kSubBytes);
    put_bits(t.i_s_wstrb, 16 * p, 16, s.wstrb);
    put_bits(t.i_s_wlast, p, 1, s.wlast);
    put_bits(t.i_s_bready, p, 1, s.bready);
    put_bits(t.i_s_arvalid, p, 1, s.arvalid);
    put_bits(t.i_s_arid, 6 * p, 6, s.arid);
    put_bits(t.i_s_araddr, 40 * p, 40, s.araddr);
    put_bits(t.i_s_arlen, 8 * p, 8, s.arlen);
    put_bits(t.i_s_arsize, 3 * p, 3, s.arsize);
    put_bits(t.i_s_arburst, 2 * p, 2, s.arburst);
    put_bits(t.i_s_aruser, 3 * p, 3, s.aruser);
    put_bits(t.i_s_rready, p, 1, s.rready);
  }

  // Manager port inputs
  const MgrPins& m = pins.m;
  t.i_m_awready = m.awready;
  t.i_m_wready = m.wready;
  t.i_m_bvalid = m.bvalid;
  t.i_m_bid = m.bid;
  t.i_m_bresp = m.bresp;
  t.i_m_arready = m.arready;
  t.i_m_rvalid = m.rvalid;
  t.i_m_rid = m.rid;
  put_bytes(t.i_m_rdata, 0, m.rdata.data(), kMgrBytes);
  t.i_m_rresp = m.rresp;
  t.i_m_rlast = m.rlast;

  // APB and memory-ready
  t.i_psel = pins.apb.psel;
  t.i_penable = pins.apb.penable;
  t.i_pwrite = pins.apb.pwrite;
  t.i_paddr = pins.apb.paddr;
  t.i_pwdata = pins.apb.pwdata;
  t.i_pstrb = pins.apb.pstrb;
  t.i_pprot = pins.apb.pprot;
  t.i_mem_ready = pins.mem_ready;

  t.eval();

  // Subordinate port outputs
  for (int p = 0; p < kNumPorts; p++) {
    SubPins& s = pins.s[p];
    s.awready = get_bits(t.o_s_awready, p, 1);
    s.wready = get_bits(t.o_s_wready, p, 1);
    s.bvalid = get_bits(t.o_s_bvalid, p, 1);
    s.bid = static_cast<uint8_t>(get_bits(t.o_s_bid, 6 * p, 6));
    s.bresp = static_cast<uint8_t>(get_bits(t.o_s_bresp, 2 * p, 2));
    s.arready = get_bits(t.o_s_arready, p, 1);
    s.rvalid = get_bits(t.o_s_rvalid, p, 1);
    s.rid = static_cast<uint8_t>(get_bits(t.o_s_rid, 6 * p, 6));
    get_bytes(t.o_s_rdata, 128 * p, s.rdata.data(), kSubBytes);
    s.rresp = static_cast<uint8_t>(get_bits(t.o_s_rresp, 2 * p, 2));
    s.rlast = get_bits(t.o_s_rlast, p, 1);
  }

  // Manager port outputs
  MgrPins& mo = pins.m;
  mo.awvalid = t.o_m_awvalid;
  mo.awid = t.o_m_awid;
  mo.awaddr = t.o_m_awaddr;
  mo.awlen = t.o_m_awlen;
  mo.awsize = t.o_m_awsize;
  mo.awburst = t.o_m_awburst;
  mo.awuser = t.o_m_awuser;
  mo.wvalid = t.o_m_wvalid;
  get_bytes(t.o_m_wdata, 0, mo.wdata.data(), kMgrBytes);
  mo.wstrb = t.o_m_wstrb;
  mo.wlast = t.o_m_wlast;
  mo.bready = t.o_m_bready;
  mo.arvalid = t.o_m_arvalid;
  mo.arid = t.o_m_arid;
  mo.araddr = t.o_m_araddr;
  mo.arlen = t.o_m_arlen;
  mo.arsize = t.o_m_arsize;
  mo.arburst = t.o_m_arburst;
  mo.rready = t.o_m_rready;

  // APB and interrupts
  pins.apb.pready = t.o_pready;
  pins.apb.prdata = t.o_prdata;
  pins.apb.pslverr = t.o_pslverr;
  pins.irq_err = t.o_irq_err;
  pins.irq_maint = t.o_irq_maint;
}

// The falling edge is evaluated together with the next cycle's inputs in apply()
void VerilatedDut::tick() {
  if (reset_edges_ < kResetEdges) {
    reset_edges_ = top_->i_rst_n ? 0 : reset_edges_ + 1;
    if (reset_edges_ == kResetEdges) context_->assertOn(true);
  }
  context_->timeInc(1);
  top_->i_clk = 1;
  top_->eval();
  context_->timeInc(1);
}

void VerilatedDut::finish() { top_->final(); }

bool VerilatedDut::failed() const { return context_->gotError(); }

std::string run_plusarg(const char* name) {
  const std::string prefix = std::string("+") + name + "=";
  const char* arg = Verilated::threadContextp()->commandArgsPlusMatch(prefix.c_str() + 1);
  if (!arg || strncmp(arg, prefix.c_str(), prefix.size()) != 0) return "";
  return arg + prefix.size();
}
