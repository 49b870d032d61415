// Top-level test environment

#include "env.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>

#include "axi_util.h"

namespace {
// Cycles the block may take to clear its memories after reset
constexpr uint64_t kInitQuiet = 512;
}  // namespace

Env::Env(Dut* dut, uint64_t seed_value)
    : seed(seed_value), rng(seed_value), ddr(seed_value * 7 + 1), dut_(dut) {
  for (int p = 0; p < kNumPorts; p++) {
    port.emplace_back(new PortBfm(p, seed_value * 31 + p));
    PortBfm& bfm = *port.back();
    bfm.on_issue = [this](const TxnPtr& t) {
      if (t->write) {
        model.write_start(*t);
      } else {
        model.read_start(*t);
      }
    };
    bfm.on_done = [this](const TxnPtr& t) {
      const auto found = t->write ? model.write_end(*t) : model.read_end(*t);
      for (const auto& text : found) fault(text);
      if (t->write) {
        writes_done++;
      } else {
        reads_done++;
      }
    };
  }
  model.mem_ready_at = [this](uint64_t c) { return ready_at(c); };
  model.line_error_in = [this](uint64_t line, uint64_t from, uint64_t to) {
    return ddr.error_in(line, from, to);
  };
  ready_log_.emplace_back(0, false);
}

void Env::note(const char* format, ...) {
  char buf[512];
  va_list args;
  va_start(args, format);
  vsnprintf(buf, sizeof(buf), format, args);
  va_end(args);
  printf("[%8llu] %s\n", static_cast<unsigned long long>(cycle), buf);
  fflush(stdout);
}

void Env::fault(const std::string& text) {
  if (faults.size() < 40) {
    printf("[%8llu] FAULT %s\n", static_cast<unsigned long long>(cycle), text.c_str());
    fflush(stdout);
  }
  faults.push_back(text);
}

int Env::collect_faults() {
  for (auto& bfm : port) {
    for (const auto& text : bfm->faults) fault(text);
    bfm->faults.clear();
  }
  for (const auto& text : ddr.faults) fault(text);
  ddr.faults.clear();
  for (const auto& text : apb.faults) fault(text);
  apb.faults.clear();
  if (dut_->failed() && !assert_seen_) fault("assertion failed in the design");
  return static_cast<int>(faults.size());
}

// Memory-ready as the block sees it through its synchronizer
int Env::ready_at(uint64_t c) const {
  const uint64_t from = c > 4 ? c - 4 : 0;
  bool value = false;
  bool seen_high = false;
  bool seen_low = false;
  for (const auto& [when, on] : ready_log_) {
    if (when > c) break;
    if (when <= from) {
      value = on;
      continue;
    }
    (on ? seen_high : seen_low) = true;
  }
  (value ? seen_high : seen_low) = true;
  if (seen_high && seen_low) return 2;
  return seen_high ? 1 : 0;
}

void Env::set_mem_ready(bool on) {
  pins.mem_ready = on;
  ready_log_.emplace_back(cycle, on);
}

void Env::check_quiet() {
  bool loud = pins.m.arvalid || pins.m.awvalid || pins.m.wvalid;
  for (const SubPins& s : pins.s) {
    loud = loud || s.awready || s.wready || s.arready || s.bvalid || s.rvalid;
  }
  if (loud) {
    char buf[128];
    snprintf(buf, sizeof(buf), "cycle %llu: AXI ready, response or manager valid during %s",
             static_cast<unsigned long long>(cycle), in_reset_ ? "reset" : "initialization");
    fault(buf);
  }
}

void Env::step() {
  // Drive inputs
  if (in_reset_) {
    for (SubPins& s : pins.s) {
      s.awvalid = s.wvalid = s.arvalid = false;
      s.rready = s.bready = false;
    }
    pins.m.arready = pins.m.awready = pins.m.wready = false;
    pins.m.rvalid = pins.m.bvalid = false;
    pins.apb.psel = pins.apb.penable = false;
  } else {
    for (int p = 0; p < kNumPorts; p++) port[p]->drive(pins.s[p], cycle);
    ddr.drive(pins.m, pins.mem_ready, cycle);
    apb.drive(pins.apb);
  }
  dut_->apply(pins);

  // Sample handshakes before the edge
  if (in_reset_) {
    reset_cycles_++;
    if (check_reset_quiet && reset_cycles_ > 1) check_quiet();
  } else {
    if (check_reset_quiet && cycle < reset_release + kInitQuiet) check_quiet();
    for (int p = 0; p < kNumPorts; p++) port[p]->sample(pins.s[p], cycle);
    ddr.sample(pins.m, cycle);
    apb.sample(pins.apb, cycle);
  }
  dut_->tick();
  cycle++;

  // Stop waiting once the design has flagged an assertion
  if (!assert_seen_ && dut_->failed()) {
    assert_seen_ = true;
    fault("assertion failed in the design");
    hung = true;
  }

  // Watch for hangs
  if ((cycle & 1023) == 0 && !in_reset_ && !hung) {
    uint64_t oldest = ddr.oldest_open(cycle);
    for (auto& bfm : port) oldest = std::min(oldest, bfm->oldest_open(cycle));
    if (cycle - oldest > hang_limit) {
      char buf[128];
      snprintf(buf, sizeof(buf), "transaction open for %llu cycles: hang",
               static_cast<unsigned long long>(cycle - oldest));
      fault(buf);
      hung = true;
      int shown = 0;
      for (auto& bfm : port) {
        for (const auto& text : bfm->describe_open()) {
          if (shown++ < 12) note("open: %s", text.c_str());
        }
      }
      note("memory: %llu reads, %llu writes issued so far",
           static_cast<unsigned long long>(ddr.reads), static_cast<unsigned long long>(ddr.writes));
      note("manager port now: AR valid %d ready %d, AW valid %d ready %d, W valid %d ready %d",
           pins.m.arvalid, pins.m.arready, pins.m.awvalid, pins.m.awready, pins.m.wvalid,
           pins.m.wready);
    }
  }
}

void Env::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !hung; i++) step();
}

void Env::reset(int cycles) {
  in_reset_ = true;
  reset_cycles_ = 0;
  pins.rst_n = false;
  for (auto& bfm : port) bfm->reset();
  ddr.reset();
  apb.reset();
  for (int i = 0; i < cycles; i++) step();
  pins.rst_n = true;
  in_reset_ = false;
  reset_release = cycle;
  model.resync(ddr.image());
}

bool Env::wait_init(uint64_t timeout) {
  const uint64_t start = cycle;
  while (cycle - start < timeout && !hung) {
    bool err = false;
    const uint32_t status = apb_read(reg::kStatus, &err);
    if (!err && (status & reg::kStatusInitDone)) return true;
    run(16);
  }
  fault("STATUS.INIT_DONE not set after reset");
  return false;
}

uint32_t Env::apb_read(uint16_t addr, bool* slverr) {
  ApbOp op;
  op.addr = addr;
  apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) step();
  if (!op.done) {
    fault("APB read did not complete");
    apb.reset();
  }
  if (slverr) *slverr = op.slverr;
  return op.rdata;
}

bool Env::apb_write(uint16_t addr, uint32_t data, uint8_t strb) {
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.wdata = data;
  op.strb = strb;
  apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) step();
  if (!op.done) {
    fault("APB write did not complete");
    apb.reset();
  }
  return op.done && !op.slverr;
}

bool Env::apb_write_at(uint64_t access, uint16_t addr, uint32_t data) {
  char buf[160];
  while (cycle + 1 < access && !hung) step();
  if (cycle + 1 != access || !apb.idle()) {
    snprintf(buf, sizeof(buf), "APB write of %03x due in cycle %llu could not start in time", addr,
             static_cast<unsigned long long>(access));
    fault(buf);
    return false;
  }

  // Setup now, access in the next cycle
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.wdata = data;
  apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) step();
  if (!op.done) {
    fault("APB write did not complete");
    apb.reset();
    return false;
  }
  if (op.t_done != access) {
    snprintf(buf, sizeof(buf), "APB write of %03x completed in cycle %llu, not %llu", addr,
             static_cast<unsigned long long>(op.t_done), static_cast<unsigned long long>(access));
    fault(buf);
  }
  return !op.slverr && op.t_done == access;
}

bool Env::configure(bool enable, int slices_log2, bool plru) {
  uint32_t ctrl = static_cast<uint32_t>(slices_log2) << reg::kCtrlSlicesShift;
  if (plru) ctrl |= reg::kCtrlPolicy;
  bool ok = apb_write(reg::kCtrl, ctrl);
  if (enable) ok = apb_write(reg::kCtrl, ctrl | reg::kCtrlEnable) && ok;
  const uint32_t back = apb_read(reg::kCtrl);
  if ((back & 0x3F) != (ctrl | (enable ? reg::kCtrlEnable : 0))) {
    char buf[96];
    snprintf(buf, sizeof(buf), "CTRL reads %08x after writing %08x", back,
             ctrl | (enable ? reg::kCtrlEnable : 0));
    fault(buf);
    ok = false;
  }
  return ok;
}

TxnPtr Env::read(int p, uint64_t addr, int len, int size, int burst, int id, uint8_t user) {
  auto t = std::make_shared<AxiTxn>();
  t->write = false;
  t->id = static_cast<uint8_t>(id < 0 ? rng() % 64 : id);
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->user = user;
  port[p]->push(t);
  return t;
}

TxnPtr Env::write(int p, uint64_t addr, int len, int size, int burst, int id, uint8_t user,
                  bool full_strobes) {
  auto t = std::make_shared<AxiTxn>();
  t->write = true;
  t->id = static_cast<uint8_t>(id < 0 ? rng() % 64 : id);
  t->addr = addr;
  t->len = len;
  t->size = size;
  t->burst = burst;
  t->user = user;
  const auto beats = burst_beats(addr, len, size, burst);
  for (const BeatLanes& b : beats) {
    SubBeat data;
    for (auto& byte : data) byte = static_cast<uint8_t>(rng());
    uint16_t strobes = 0;
    for (int lane = b.lower; lane <= b.upper; lane++) {
      if (full_strobes || (rng() % 4) != 0) strobes |= 1u << lane;
    }
    t->wdata.push_back(data);
    t->wstrb.push_back(strobes);
  }
  port[p]->push(t);
  return t;
}

TxnPtr Env::random_txn(int p, const TrafficShape& shape) {
  const uint64_t line = rng() % shape.lines;
  uint64_t addr = shape.base + line * kLineBytes;
  if (shape.conflict_sets > 0) {
    const uint64_t set = line % shape.conflict_sets;
    const uint64_t way = line / shape.conflict_sets;
    addr = shape.base + set * kLineBytes + way * 32768;
  }
  if (!shape.pool.empty()) addr = shape.pool[rng() % shape.pool.size()] * kLineBytes;
  int size = shape.narrow ? static_cast<int>(rng() % 5) : 4;
  int burst = kBurstIncr;
  const int pick = static_cast<int>(rng() % 10);
  if (pick == 0 && shape.fixed) burst = kBurstFixed;
  if (pick == 1 && shape.wrap) burst = kBurstWrap;
  int len = 0;
  if (burst == kBurstWrap) {
    static const int kWrapLens[] = {1, 3, 7, 15};
    len = kWrapLens[rng() % 4];
    if (len > shape.max_len) len = 1;
    addr += (rng() % kLineBytes) & ~((1ULL << size) - 1);
  } else {
    if (shape.unaligned) {
      addr += rng() % kLineBytes;
    } else {
      addr += (rng() % kLineBytes) & ~((1ULL << size) - 1);
    }
    len = static_cast<int>(rng() % (shape.max_len + 1));
    if (burst == kBurstFixed) len = std::min(len, 15);
    if (burst == kBurstIncr) {
      // Stay inside the 4 KiB page
      const uint64_t aligned = addr & ~((1ULL << size) - 1);
      const uint64_t room = (4096 - (aligned & 4095)) >> size;
      if (static_cast<uint64_t>(len) + 1 > room) len = static_cast<int>(room) - 1;
    }
  }
  const uint8_t part = shape.random_part ? static_cast<uint8_t>(rng() % 8) : shape.part;
  const bool is_write = static_cast<int>(rng() % 100) < shape.write_pct;
  if (is_write) {
    const bool full = !shape.sparse_strobes || (rng() % 2) == 0;
    // Set the stash hint now and then: with every window disabled the write is ordinary
    const uint8_t hint = (rng() % 4) == 0 ? 8 : 0;
    return write(p, addr, len, size, burst, -1, part | hint, full);
  }
  return read(p, addr, len, size, burst, -1, part);
}

bool Env::drain(uint64_t timeout) {
  if (hung) return false;
  const uint64_t start = cycle;
  while (cycle - start < timeout && !hung) {
    bool quiet = apb.idle() && ddr.idle();
    for (auto& bfm : port) quiet = quiet && bfm->idle();
    if (quiet && !wait_idle_) return true;

    // Acknowledged writes may still sit in the block: wait for STATUS.IDLE too
    if (quiet) {
      bool err = false;
      const uint32_t status = apb_read(reg::kStatus, &err);
      if (!err && (status & reg::kStatusIdle) && ddr.idle()) return true;
      run(8);
      continue;
    }
    step();
  }
  if (!hung) fault("traffic did not drain");
  hung = true;
  return false;
}

bool Env::wait_done(const TxnPtr& txn, uint64_t timeout) {
  const uint64_t start = cycle;
  while (!txn->done && cycle - start < timeout && !hung) step();
  if (!txn->done && !hung) {
    fault("transaction did not complete");
    hung = true;
    for (auto& bfm : port) {
      for (const auto& text : bfm->describe_open()) note("open: %s", text.c_str());
    }
  }
  return txn->done;
}

bool Env::readback(int p) {
  const auto lines = model.touched_lines();
  note("reading back %zu lines", lines.size());
  for (uint64_t line : lines) read(p, line * kLineBytes, 3, 4, kBurstIncr);
  return drain();
}
