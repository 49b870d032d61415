// Behavioural memory behind the pins, for the harness self-test

#include "loopback_dut.h"

#include "axi_util.h"

void LoopbackDut::apply(Pins& pins) {
  const bool live = pins.rst_n && since_reset_ >= 520;
  for (int p = 0; p < kNumPorts; p++) {
    SubPins& s = pins.s[p];
    s.arready = live && ready_bits_[p][0];
    s.awready = live && ready_bits_[p][1];
    s.wready = live && ready_bits_[p][2] && !w_wait_[p].empty();
    s.rvalid = false;
    s.rlast = false;
    s.bvalid = false;
    if (!live) continue;

    // Return data of the oldest burst
    if (!reads_[p].empty() && reads_[p].front().ready_at <= cycle_) {
      Burst& b = reads_[p].front();
      const auto beats = burst_beats(b.addr, b.len, b.size, b.burst);
      const uint64_t bus_base = beats[b.beat].addr & ~static_cast<uint64_t>(kSubBytes - 1);
      s.rvalid = true;
      s.rid = b.id;
      s.rresp = b.refused ? kRespSlverr : kRespOkay;
      s.rlast = b.beat == b.len;
      if (fault_kind_ == 3 && b.len > 0 && b.addr % 61 == 0) s.rlast = b.beat == 0;
      // Hold a stalled beat's data even if memory changes under it
      if (!b.shown) {
        for (int lane = 0; lane < kSubBytes; lane++) {
          const uint64_t byte_addr = bus_base + lane;
          b.data[lane] = b.refused ? 0 : memory_->read_line(line_of(byte_addr))[byte_addr & 63];
        }
        b.shown = true;
        if (fault_kind_ == 1 && !b.refused && ++beats_ % 997 == 0) b.data[b.beat % 16] ^= 0x10;
      }
      s.rdata = b.data;
    }

    // Answer the oldest complete write
    if (!writes_[p].empty() && writes_[p].front().ready_at <= cycle_) {
      s.bvalid = true;
      s.bid = writes_[p].front().id;
      s.bresp = writes_[p].front().refused ? kRespSlverr : kRespOkay;
    }
  }

  // Serve the registers
  pins.apb.pready = pins.apb.psel && pins.apb.penable;
  pins.apb.pslverr = false;
  pins.apb.prdata = 0;
  if (pins.apb.pready) {
    switch (pins.apb.paddr) {
      case 0x000:
        pins.apb.prdata = 0x50544C43;
        break;
      case 0x008:
        pins.apb.prdata = ctrl_;
        break;
      case 0x00C:
        pins.apb.prdata = (live ? 1u : 0u) | (sync_[1] ? 2u : 0u) | 4u | 8u;
        break;
      default:
        pins.apb.pslverr = true;
    }
  }
  pins.m.awvalid = pins.m.wvalid = pins.m.arvalid = false;
  pins.m.bready = pins.m.rready = true;
  last_ = pins;
}

void LoopbackDut::tick() {
  cycle_++;
  if (!last_.rst_n) {
    since_reset_ = 0;
    ctrl_ = 2u << 1;
    for (int p = 0; p < kNumPorts; p++) {
      reads_[p].clear();
      writes_[p].clear();
      w_wait_[p].clear();
    }
    return;
  }
  since_reset_++;
  sync_[1] = sync_[0];
  sync_[0] = last_.mem_ready;
  if (last_.apb.pready && last_.apb.pwrite && last_.apb.paddr == 0x008) ctrl_ = last_.apb.pwdata;

  for (int p = 0; p < kNumPorts; p++) {
    const SubPins& s = last_.s[p];
    const uint64_t latency = 4 + rng_() % 20;
    if (s.arvalid && s.arready) {
      reads_[p].push_back(Burst{false, s.arid, s.araddr, s.arlen, s.arsize, s.arburst,
                                sync_[1] == 0, cycle_ + latency, 0, false, {}});
    }
    if (s.awvalid && s.awready) {
      w_wait_[p].push_back(Burst{true, s.awid, s.awaddr, s.awlen, s.awsize, s.awburst,
                                 sync_[1] == 0, 0, 0, false, {}});
    }
    if (s.wvalid && s.wready) {
      Burst& b = w_wait_[p].front();
      const auto beats = burst_beats(b.addr, b.len, b.size, b.burst);
      const uint64_t bus_base = beats[b.beat].addr & ~static_cast<uint64_t>(kSubBytes - 1);
      for (int lane = beats[b.beat].lower; lane <= beats[b.beat].upper && !b.refused; lane++) {
        if (!((s.wstrb >> lane) & 1)) continue;
        const uint64_t byte_addr = bus_base + lane;
        if (fault_kind_ == 2 && line_of(byte_addr) % 16 == 7) continue;
        LineData data = memory_->read_line(line_of(byte_addr));
        data[byte_addr & 63] = s.wdata[lane];
        memory_->write_line(line_of(byte_addr), data);
      }
      if (++b.beat > b.len) {
        b.ready_at = cycle_ + latency;
        writes_[p].push_back(b);
        w_wait_[p].pop_front();
      }
    }
    if (s.rvalid && s.rready) {
      Burst& b = reads_[p].front();
      b.shown = false;
      if (++b.beat > b.len) reads_[p].pop_front();
    }
    if (s.bvalid && s.bready) writes_[p].pop_front();
    for (bool& bit : ready_bits_[p]) bit = (rng_() % 4) != 0;
  }
}
