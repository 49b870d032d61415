// Slice boundary tests

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kFourSlices = 2;
constexpr int kOffsets = 13;
constexpr uint8_t kStashHint = 8;
constexpr uint32_t kWindowEnable = 1u << 31;
constexpr int kExitKeep = 0;
constexpr int kExitFlush = 1;
constexpr int kExitDiscard = 2;
constexpr int kCarPart = 5;
constexpr uint32_t kScCfgReset = 13u | (4u << 8);

std::string hex(uint64_t value) {
  char buf[24];
  snprintf(buf, sizeof(buf), "%010llx", static_cast<unsigned long long>(value));
  return buf;
}

// Cycle whose outputs the pin image shows after a step
uint64_t shown(const Env& env) { return env.cycle - 1; }

bool any_axi_ready(const Env& env) {
  for (const SubPins& s : env.pins.s) {
    if (s.awready || s.wready || s.arready) return true;
  }
  return false;
}

// Steps until o_irq_maint is high, calling `each` after every cycle; returns the cycle
// in which it was first high, 0 on a time-out
uint64_t wait_irq(Env& env, const char* what, const std::function<void()>& each = {},
                  uint64_t timeout = 400000) {
  const uint64_t begin = env.cycle;
  while (!env.hung && env.cycle - begin < timeout) {
    env.step();
    if (env.pins.irq_maint) return shown(env);
    if (each) each();
  }
  if (!env.hung) {
    env.fault(std::string(what) + ": o_irq_maint not raised within " + std::to_string(timeout) +
              " cycles");
    env.hung = true;
  }
  return 0;
}

void clear_maint_done(Env& env) {
  must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS.MAINT_DONE");
  env.step();
  if (env.pins.irq_maint) env.fault("o_irq_maint still high after MAINT_DONE was cleared");
}

// DDR handshakes of one line and kind ('R', 'W' or 'B') from a cycle on
int count_events(const Env& env, uint64_t line, char kind, uint64_t from) {
  int count = 0;
  for (const DdrModel::Event& e : env.ddr.events) {
    count += e.line == line && e.kind == kind && e.cycle >= from;
  }
  return count;
}

uint64_t last_event(const Env& env, uint64_t line, char kind) {
  uint64_t at = 0;
  for (const DdrModel::Event& e : env.ddr.events) {
    if (e.line == line && e.kind == kind) at = e.cycle;
  }
  return at;
}

// Stash window of one radio
struct StashWindow {
  int radio = 0;
  uint64_t base = 0;
  int size_code = 0;
  int hdr = 1;
  int bufs = 16;
  int part = 6;
  bool enabled = true;

  uint64_t first() const { return base / kLineBytes; }
  uint64_t buf_lines() const { return 32ULL << size_code; }
  uint64_t end() const { return first() + buf_lines() * static_cast<uint64_t>(bufs); }
  bool inside(uint64_t line) const { return line >= first() && line < end(); }
  bool header(uint64_t line) const {
    return inside(line) && (line - first()) % buf_lines() < static_cast<uint64_t>(hdr);
  }
  bool payload(uint64_t line) const { return inside(line) && !header(line); }
  uint32_t cfg(bool on) const {
    return static_cast<uint32_t>(size_code) | (static_cast<uint32_t>(hdr) << 4) |
           (static_cast<uint32_t>(bufs) << 16) | (static_cast<uint32_t>(part) << 28) |
           (on ? kWindowEnable : 0);
  }
  uint16_t offset() const { return static_cast<uint16_t>(reg::kStashStride * radio); }
};

void program_window(Env& env, const StashWindow& w) {
  must_write(env, reg::kStashCfg + w.offset(), (1u << 4) | (1u << 16), "STASHr_CFG off");
  write_addr(env, reg::kStashBaseLo + w.offset(), w.base, "STASHr_BASE");
  must_write(env, reg::kStashCfg + w.offset(), w.cfg(w.enabled), "STASHr_CFG");
}

// Payload lines of a window that hash to one slice, from the given buffer on
std::vector<uint64_t> payload_lines(const StashWindow& w, int slices_log2, int slice, int from_buf,
                                    int count) {
  std::vector<uint64_t> out;
  for (uint64_t line = w.first() + w.buf_lines() * static_cast<uint64_t>(from_buf);
       line < w.end() && static_cast<int>(out.size()) < count; line++) {
    if (w.payload(line) && slice_of(line, slices_log2) == slice) out.push_back(line);
  }
  return out;
}

// Keeps a write of one line waiting at the head of its slice's queue in the memory port: the
// next write is issued each time the memory takes the address of the previous one, so one
// write always waits for the B of the one before it
class WriteChain {
 public:
  WriteChain(Env& env, int port, uint64_t line, uint8_t user, int id, int limit)
      : env_(env), port_(port), line_(line), user_(user), id_(id), limit_(limit) {}

  void start() {
    from_ = env_.cycle;
    running_ = true;
    issue();
    issue();
  }
  void tick() {
    if (!running_ || issued_ >= limit_) return;
    if (count_events(env_, line_, 'W', from_) >= issued_) issue();
  }
  void stop() { running_ = false; }
  int issued() const { return issued_; }
  uint64_t line() const { return line_; }

 private:
  void issue() {
    env_.write(port_, line_ * kLineBytes, 3, 4, kBurstIncr, id_, user_, issued_ % 2 == 0);
    issued_++;
  }

  Env& env_;
  int port_;
  uint64_t line_;
  uint8_t user_;
  int id_;
  int limit_;
  int issued_ = 0;
  uint64_t from_ = 0;
  bool running_ = false;
};

// Writes of the memory port wait long for their B, so a second write of a line queues
void slow_write_acks(Env& env) {
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = 400;
  env.ddr.log_events = true;
}

// BR1: a read of line X issued at once after X's write-backs were queued behind two writes of
// line Y of the same slice in the memory port. With the cache disabled, both lines are plain
// writes to DRAM; with it enabled, Y's writes are stash payload and X's are dirty victims.
// The reference model checks that the read returns the new X, and the DDR model that no read
// of X is offered while a write of it awaits B.
void test_br1_read_behind_writeback(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  if (!bring_up(env, false, kFourSlices)) return;
  slow_write_acks(env);
  if (env.seed == 3) {
    env.ddr.knobs.aw_stall = 30;
    env.ddr.knobs.w_stall = 30;
  }
  env.note("lines of slice %d, memory B after 400 cycles", slice);

  // Cache disabled: Y twice, X twice, then a read of X in the cycle after X's last B
  int waited = 0;
  for (int d = 0; d < 8 && !env.hung; d++) {
    const uint64_t y = line_in(kFourSlices, slice, 16 + d, 0x2100 + env.seed);
    const uint64_t x = line_in(kFourSlices, slice, 80 + d, 0x2100 + env.seed);
    TxnPtr y1 = env.write(0, y * kLineBytes, 3, 4, kBurstIncr, 1, 0, true);
    TxnPtr y2 = env.write(0, y * kLineBytes, 3, 4, kBurstIncr, 1, 0, false);
    if (!env.wait_done(y2)) return;
    TxnPtr x1 = env.write(1, x * kLineBytes, 3, 4, kBurstIncr, 2, 0, true);
    TxnPtr x2 = env.write(1, x * kLineBytes + 16ULL * static_cast<uint64_t>(d % 4), 0, 4,
                          kBurstIncr, 2, 0, true);
    if (!env.wait_done(x2)) return;
    env.run(static_cast<uint64_t>(d));
    TxnPtr read_x = env.read(2, x * kLineBytes, 3, 4, kBurstIncr);
    TxnPtr read_y = env.read(3, y * kLineBytes, 3, 4, kBurstIncr);
    if (!env.wait_done(read_x) || !env.wait_done(read_y)) return;
    if (last_event(env, x, 'B') > read_x->t_issue) waited++;
    if (!env.drain()) return;
  }
  printf("MEASURE br1 cache disabled: %d of 8 reads of X issued while X's write awaited its B\n",
         waited);
  if (waited == 0) env.fault("cache disabled: no read of X was issued while X's write was open");

  // Cache enabled: X is evicted by a fill through a one-way mask while Y's payload writes
  // hold the queue; the read of X is swept over the cycles after the fill's answer
  if (!env.configure(true, kFourSlices)) return;
  const int part = 3;
  const int way = 5;
  set_mask(env, part, 1u << way);
  StashWindow win;
  win.base = 0x30000000ULL + (env.seed << 20);
  win.part = 6;
  program_window(env, win);
  const std::vector<uint64_t> ys = payload_lines(win, kFourSlices, slice, 0, kOffsets);
  int refetched = 0;
  waited = 0;
  for (int d = 0; d < kOffsets && !env.hung; d++) {
    const int set_a = 200 + 2 * d;
    const int set_b = set_a + 1;
    const uint64_t xa = line_in(kFourSlices, slice, set_a, 0x3100 + env.seed);
    const uint64_t xb = line_in(kFourSlices, slice, set_b, 0x3100 + env.seed);
    const uint64_t fill_a = line_in(kFourSlices, slice, set_a, xa / 512 + 1);
    const uint64_t fill_b = line_in(kFourSlices, slice, set_b, xb / 512 + 1);

    // Make X dirty in the one way of the partition
    env.write(2, xa * kLineBytes, 3, 4, kBurstIncr, -1, part, true);
    env.write(2, xb * kLineBytes, 3, 4, kBurstIncr, -1, part, false);
    if (!env.drain()) return;

    // Two payload writes of Y, then the fills that evict X
    const uint64_t y = ys[static_cast<size_t>(d) % ys.size()];
    env.write(1, y * kLineBytes, 3, 4, kBurstIncr, 4, kStashHint, true);
    TxnPtr y2 = env.write(1, y * kLineBytes, 3, 4, kBurstIncr, 4, kStashHint, false);
    if (!env.wait_done(y2)) return;
    const uint64_t reads_a = reads_of(env, xa);
    const uint64_t reads_b = reads_of(env, xb);
    TxnPtr fa = env.read(3, fill_a * kLineBytes, 3, 4, kBurstIncr, -1, part);
    TxnPtr fb = env.read(4, fill_b * kLineBytes, 3, 4, kBurstIncr, -1, part);
    if (!env.wait_done(fa) || !env.wait_done(fb)) return;
    env.run(static_cast<uint64_t>(d));
    TxnPtr read_a = env.read(0, xa * kLineBytes, 3, 4, kBurstIncr, -1, part);
    TxnPtr read_b = env.read(2, xb * kLineBytes, 3, 4, kBurstIncr, -1, part);
    if (!env.wait_done(read_a) || !env.wait_done(read_b)) return;
    const bool miss_a = reads_of(env, xa) > reads_a;
    const bool miss_b = reads_of(env, xb) > reads_b;
    refetched += miss_a + miss_b;
    waited += (miss_a && last_event(env, xa, 'B') > read_a->t_issue) +
              (miss_b && last_event(env, xb, 'B') > read_b->t_issue);
    if (!env.drain()) return;
  }
  printf("MEASURE br1 cache enabled: %d of %d reads of X fetched it from memory, %d of them "
         "issued while its write-back awaited B\n",
         refetched, 2 * kOffsets, waited);
  if (waited == 0) env.fault("cache enabled: no read of X met its write-back still open");
  set_mask(env, part, 0xFFFF);
  clean_invalidate_all(env);
}

// BR1: a clean whose last write-back queues in the memory port behind writes of another line
// of its slice. DRAM is checked in the cycle o_irq_maint is first seen, not at the end.
void test_br1_clean_behind_writeback(Env& env) {
  const int slice = static_cast<int>(env.seed % 4);
  const int op = env.seed == 3 ? kOpCleanInval : kOpClean;
  if (!bring_up(env, true, kFourSlices)) return;
  slow_write_acks(env);
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  // The range runs from set 480 over set 511 into sets 0 to 31, so that its last lines are
  // walked near the end of the walk whichever way the walker runs through the sets
  StashWindow win;
  win.base = 0x48000000ULL + (env.seed << 20) + 480 * kLineBytes;
  win.hdr = 2;
  win.part = 6;
  program_window(env, win);
  env.note("slice %d, %s, memory B after 400 cycles", slice,
           op == kOpClean ? "clean" : "clean-and-invalidate");

  // Range: the first two buffers of the window, every line dirty but the slice's payload lines
  std::vector<uint64_t> area;
  std::vector<uint64_t> in_range;
  for (uint64_t line = win.first(); line < win.first() + 64; line++) {
    area.push_back(line);
    if (win.payload(line) && slice_of(line, kFourSlices) == slice) {
      in_range.push_back(line);
      continue;
    }
    if (win.header(line)) {
      env.write(1, line * kLineBytes, 3, 4, kBurstIncr, -1, kStashHint, true);
    } else {
      env.write(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr, -1, 0,
                true);
    }
  }
  if (!env.drain()) return;

  // Hold the slice's queue with a chain of payload writes outside the range, then queue two
  // payload writes of lines inside it, acknowledged before the start
  const std::vector<uint64_t> outside = payload_lines(win, kFourSlices, slice, 8, 2);
  WriteChain chain(env, 1, outside[0], kStashHint, 9, 40);
  chain.start();
  while (!env.hung && count_events(env, outside[0], 'W', 0) < 1) env.step();
  std::vector<TxnPtr> queued;
  for (size_t i = 0; i < 2 && i < in_range.size(); i++) {
    queued.push_back(env.write(1, in_range[i] * kLineBytes, 3, 4, kBurstIncr, 10, kStashHint, true));
    queued.push_back(env.write(1, in_range[i] * kLineBytes, 3, 4, kBurstIncr, 10, kStashHint, false));
  }
  for (const TxnPtr& t : queued) {
    if (!env.wait_done(t)) return;
  }
  MaintOp range;
  range.op = op;
  range.scope = kScopeRange;
  range.first = area.front() * kLineBytes;
  range.last = area.back() * kLineBytes + 63;
  uint64_t start = maint_begin(env, range);
  uint64_t seen = wait_irq(env, "range clean", [&] { chain.tick(); });
  chain.stop();
  if (!seen) return;
  int bad = dram_check_between(env, area, start, seen, "range clean, DRAM when MAINT_DONE rose");
  uint64_t last_b = 0;
  for (uint64_t line : area) last_b = std::max(last_b, last_event(env, line, 'B'));
  printf("MEASURE br1 range %s: MAINT_DONE %llu cycles after the start, last B of a line of the "
         "range %llu cycles after it, %d chained writes, %d bad DRAM bytes\n",
         op == kOpClean ? "clean" : "clean-and-invalidate",
         static_cast<unsigned long long>(seen - start),
         static_cast<unsigned long long>(last_b > start ? last_b - start : 0), chain.issued(), bad);
  env.model.unpin(start);
  clear_maint_done(env);
  if (!env.drain()) return;

  // Whole cache: dirty lines of the slice over its whole set range and a few of each other
  // slice, with the chain running from the start to MAINT_DONE so that every write-back of the
  // slice, the last one included, waits behind a write of the chained line
  std::vector<uint64_t> dirty;
  static const int kSets[] = {0, 1, 63, 64, 130, 255, 256, 383, 447, 500, 510, 511};
  for (int set : kSets) {
    for (int s = 0; s < 4; s++) {
      if (s != slice && set % 3 != 0) continue;
      dirty.push_back(line_in(kFourSlices, s, set, 0x5200 + env.seed));
    }
  }
  for (size_t i = 0; i < dirty.size(); i++) {
    env.write(static_cast<int>(i % kNumPorts), dirty[i] * kLineBytes, 3, 4, kBurstIncr, -1,
              static_cast<uint8_t>(i % 4), i % 2 == 0);
  }
  if (!env.drain()) return;
  WriteChain all_chain(env, 1, outside[1], kStashHint, 11, 80);
  MaintOp all;
  all.op = op;
  all.scope = kScopeAll;
  start = maint_begin(env, all);
  all_chain.start();
  seen = wait_irq(env, "whole-cache clean", [&] { all_chain.tick(); });
  all_chain.stop();
  if (!seen) return;
  bad = dram_check_between(env, dirty, start, seen, "whole-cache clean, DRAM when MAINT_DONE rose");
  uint64_t last_dirty_b = 0;
  for (uint64_t line : dirty) last_dirty_b = std::max(last_dirty_b, last_event(env, line, 'B'));
  printf("MEASURE br1 whole-cache %s: MAINT_DONE %llu cycles after the start, last B of a dirty "
         "line %llu cycles after it, %d chained writes, %d bad DRAM bytes\n",
         op == kOpClean ? "clean" : "clean-and-invalidate",
         static_cast<unsigned long long>(seen - start),
         static_cast<unsigned long long>(last_dirty_b > start ? last_dirty_b - start : 0),
         all_chain.issued(), bad);
  env.model.unpin(start);
  clear_maint_done(env);
  clean_invalidate_all(env);
}

// Open transfers of the manager port, counted from a mark taken while it was idle
struct OpenMark {
  uint64_t reads = 0;
  uint64_t writes = 0;
};

OpenMark open_mark(const Env& env) {
  OpenMark m;
  m.reads = 2 * env.ddr.reads - env.ddr.r_busy;
  m.writes = env.ddr.writes - env.ddr.write_log.size();
  return m;
}

// First cycle in which each ready of each port was high
struct FirstReady {
  std::array<uint64_t, kNumPorts> ar{};
  std::array<uint64_t, kNumPorts> aw{};
  std::array<uint64_t, kNumPorts> w{};
  uint64_t any = 0;

  void watch(const Env& env) {
    const uint64_t c = shown(env);
    for (int p = 0; p < kNumPorts; p++) {
      const SubPins& s = env.pins.s[p];
      if (s.arready && !ar[p]) ar[p] = c;
      if (s.awready && !aw[p]) aw[p] = c;
      if (s.wready && !w[p]) w[p] = c;
    }
    if (any_axi_ready(env) && !any) any = c;
  }
};

// One APB read, stepping cycle by cycle with `each` after every cycle
uint32_t apb_read_watched(Env& env, uint16_t addr, const std::function<void()>& each,
                          uint64_t* at) {
  ApbOp op;
  op.addr = addr;
  env.apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) {
    env.step();
    each();
  }
  if (!op.done) {
    env.fault("APB read did not complete");
    env.apb.reset();
  }
  *at = op.t_done;
  return op.rdata;
}

// Holds reset for `hold` cycles, checking each one. Reset is synchronous, so the first cycle
// still shows the outputs of the cycle before it; from the first edge in reset on, no AXI ready
// (and, when asked, no PREADY) may be high. Returns the cycles that broke the rule, and counts
// the first cycles that showed a ready.
int hold_reset(Env& env, int hold, bool check_pready, int* first_ready, int* first_pready) {
  int loud = 0;
  for (int i = 0; i < hold; i++) {
    env.reset(1);
    const bool axi = any_axi_ready(env);
    const bool pready = env.pins.apb.pready;
    if (i == 0) {
      *first_ready += axi;
      *first_pready += pready;
      continue;
    }
    const bool bad = axi || (check_pready && pready);
    if (bad && loud++ < 4) {
      env.fault("cycle " + std::to_string(shown(env)) + ", reset cycle " + std::to_string(i + 1) +
                ": " + (axi ? "AXI ready" : "") + (axi && pready ? " and " : "") +
                (pready ? "PREADY" : "") + " high while i_rst_n is low");
    }
  }
  return loud;
}

// BR2: one-cycle and long resets with write-backs, read halves and write acks in flight on
// every channel; then an access on every port in the first cycle its ready is high, and no
// write after a reset of a line that no port wrote since that reset
void test_br2_reset_traffic(Env& env) {
  constexpr int kRounds = 4;
  constexpr int kTopUps = 50;

  // Cycles at which each line was written by a port, and the reset releases
  auto issues = std::make_shared<std::map<uint64_t, std::vector<uint64_t>>>();
  for (auto& bfm : env.port) {
    auto inner = bfm->on_issue;
    bfm->on_issue = [inner, issues](const TxnPtr& t) {
      inner(t);
      if (!t->write) return;
      for (const BeatLanes& b : burst_beats(t->addr, t->len, t->size, t->burst)) {
        auto& list = (*issues)[line_of(b.addr)];
        if (list.empty() || list.back() != t->t_issue) list.push_back(t->t_issue);
      }
    };
  }
  std::vector<uint64_t> releases;
  env.ddr.log_events = true;
  if (!bring_up(env, true, kFourSlices)) return;
  releases.push_back(env.reset_release);
  int first_cycle_ready = 0;
  int first_cycle_pready = 0;

  for (int round = 0; round < kRounds && !env.hung; round++) {
    const bool one_cycle = (round + static_cast<int>(env.seed)) % 2 == 1;
    const int hold = one_cycle ? 1 : 20 + static_cast<int>(env.rng() % 180);
    const bool parallel = (round + static_cast<int>(env.seed)) % 3 == 0;
    const bool plru = env.seed == 2 && round == 1;
    must_write(env, reg::kCtrl, ctrl_word(kFourSlices, plru, true, parallel), "CTRL");
    must_write(env, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
    for (auto& bfm : env.port) {
      bfm->knobs.ar_gap = 10;
      bfm->knobs.aw_gap = 10;
      bfm->knobs.w_gap = 10;
      bfm->knobs.r_stall = 30;
      bfm->knobs.b_stall = 30;
    }
    env.ddr.knobs.lat_min = 300;
    env.ddr.knobs.lat_max = 400;
    env.ddr.knobs.b_lat_min = 200;
    env.ddr.knobs.b_lat_max = 400;
    env.ddr.knobs.ar_stall = 20;
    env.ddr.knobs.aw_stall = 20;
    env.ddr.knobs.w_stall = 20;
    env.ddr.knobs.interleave = true;
    TrafficShape shape;
    shape.base = 0x6000000ULL * static_cast<uint64_t>(1 + round % 2);
    shape.lines = 480;
    shape.conflict_sets = 6;
    shape.max_len = 7;
    shape.random_part = true;
    const OpenMark mark = open_mark(env);
    push_random(env, 150, shape);
    env.run(800);
    if (round == 2) {
      MaintOp clean;
      clean.op = kOpClean;
      maint_begin(env, clean);
    }

    // Wait for a cycle with a fill half, a write-back, a read half and a write ack in flight
    bool busy = false;
    std::array<int, 4> seen{};
    int top_ups = 0;
    for (int i = 0; i < 30000 && !env.hung && !busy; i++) {
      // Give an idle port more requests, so the channels keep overlapping until the cycle comes
      for (int p = 0; p < kNumPorts && top_ups < kTopUps; p++) {
        if (!env.port[static_cast<size_t>(p)]->idle()) continue;
        for (int n = 0; n < 20; n++) env.random_txn(p, shape);
        top_ups++;
      }
      env.step();
      const OpenMark now = open_mark(env);
      bool r_out = false;
      bool b_out = false;
      for (const SubPins& s : env.pins.s) {
        r_out = r_out || s.rvalid;
        b_out = b_out || s.bvalid;
      }
      const bool fill = env.pins.m.rvalid && now.reads > mark.reads;
      const bool write_back = now.writes > mark.writes;
      seen[0] += fill;
      seen[1] += write_back;
      seen[2] += r_out;
      seen[3] += b_out;
      busy = fill && write_back && r_out && b_out;
    }
    if (env.hung) return;
    if (!busy) {
      env.fault("round " + std::to_string(round) + ": no cycle with every channel busy (cycles with a fill half " +
                std::to_string(seen[0]) + ", a write open " + std::to_string(seen[1]) + ", R " +
                std::to_string(seen[2]) + ", B " + std::to_string(seen[3]) + ", " + std::to_string(top_ups) +
                " top-ups)");
      return;
    }
    const OpenMark now = open_mark(env);
    env.note("round %d: reset for %d cycles with %llu memory read halves and %llu writes open, after %d top-ups",
             round, hold, static_cast<unsigned long long>(now.reads - mark.reads),
             static_cast<unsigned long long>(now.writes - mark.writes), top_ups);

    // Hold reset, checking every cycle. PREADY is checked by br2_reset_apb.
    const int loud = hold_reset(env, hold, false, &first_cycle_ready, &first_cycle_pready);
    if (loud) env.fault("round " + std::to_string(round) + ": AXI ready high in " + std::to_string(loud) + " cycles of reset");
    const uint64_t release = env.cycle;
    releases.push_back(release);

    // An access on every port from the first cycle, taken in the first cycle its ready is high
    for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
    std::vector<TxnPtr> reads;
    std::vector<TxnPtr> writes;
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t addr = 0x9000000ULL + static_cast<uint64_t>(round) * 0x10000 +
                            static_cast<uint64_t>(p) * 0x1000;
      reads.push_back(env.read(p, addr, 3, 4, kBurstIncr));
      writes.push_back(env.write(p, addr + 0x800, 0, 4, kBurstIncr, -1, 0, false));
    }
    FirstReady first;
    auto watch = [&first, &env] { first.watch(env); };
    uint64_t last_not_done = 0;
    bool init = false;
    while (!init && !env.hung && env.cycle - release < 2000) {
      uint64_t at = 0;
      const uint32_t status = apb_read_watched(env, reg::kStatus, watch, &at);
      if (status & reg::kStatusInitDone) {
        init = true;
      } else {
        last_not_done = at;
      }
    }
    if (!init) {
      env.fault("STATUS.INIT_DONE not set within 2,000 cycles of reset");
      return;
    }
    for (int i = 0; i < 400 && !env.hung; i++) {
      bool all = true;
      for (const TxnPtr& t : reads) all = all && t->accepted;
      for (const TxnPtr& t : writes) all = all && t->accepted;
      if (all) break;
      env.step();
      watch();
    }
    if (first.any && first.any <= last_not_done) {
      env.fault("round " + std::to_string(round) + ": AXI ready high in cycle " +
                std::to_string(first.any) + ", STATUS.INIT_DONE read 0 in cycle " +
                std::to_string(last_not_done));
    }
    for (int p = 0; p < kNumPorts; p++) {
      const TxnPtr& rd = reads[static_cast<size_t>(p)];
      const TxnPtr& wr = writes[static_cast<size_t>(p)];
      if (!rd->accepted || !wr->accepted) {
        env.fault("port " + std::to_string(p) + ": first accesses after reset not accepted");
        continue;
      }
      if (rd->t_accept != first.ar[static_cast<size_t>(p)] ||
          wr->t_accept != first.aw[static_cast<size_t>(p)]) {
        env.fault("port " + std::to_string(p) + ": AR taken in cycle " + std::to_string(rd->t_accept) +
                  " and AW in " + std::to_string(wr->t_accept) + ", first ready in " +
                  std::to_string(first.ar[static_cast<size_t>(p)]) + " and " +
                  std::to_string(first.aw[static_cast<size_t>(p)]));
      }
      if (rd->t_accept <= last_not_done || wr->t_accept <= last_not_done) {
        env.fault("port " + std::to_string(p) + ": access accepted before STATUS.INIT_DONE");
      }
    }
    if (!first.any) {
      env.fault("no AXI ready after reset");
      return;
    }
    printf("MEASURE br2 round %d: reset of %d cycles, first AXI ready %llu cycles after release, "
           "last STATUS without INIT_DONE at %llu\n",
           round, hold, static_cast<unsigned long long>(first.any - release),
           static_cast<unsigned long long>(last_not_done - release));
    if (first.any - release > 600) env.fault("ports not ready within 600 cycles of reset");
    for (const TxnPtr& t : reads) {
      if (!env.wait_done(t)) return;
    }
    for (const TxnPtr& t : writes) {
      if (!env.wait_done(t)) return;
    }
    if (!env.drain()) return;
    expect_reg(env, reg::kCtrl, 0xFFFFFFFF, 2u << 1, "CTRL after reset");
    expect_reg(env, reg::kStatus, reg::kStatusEmpty | reg::kStatusCarLive | reg::kStatusMaintBusy,
               reg::kStatusEmpty, "STATUS after reset");

    // The block works again on the same lines
    must_write(env, reg::kCtrl, ctrl_word(kFourSlices, false, true, !parallel), "CTRL");
    push_random(env, 30, shape);
    if (!env.drain()) return;
  }
  if (env.hung) return;
  printf("MEASURE br2: the first cycle of reset showed an AXI ready in %d and PREADY in %d of %d "
         "resets\n",
         first_cycle_ready, first_cycle_pready, kRounds);

  // No memory write after a reset of a line no port wrote since that reset
  int stale = 0;
  for (const DdrModel::Event& e : env.ddr.events) {
    if (e.kind != 'W') continue;
    auto since = std::upper_bound(releases.begin(), releases.end(), e.cycle);
    if (since == releases.begin()) continue;
    const uint64_t release = *(since - 1);
    bool given = false;
    auto found = issues->find(e.line);
    if (found != issues->end()) {
      for (uint64_t at : found->second) given = given || (at >= release && at <= e.cycle);
    }
    if (!given && stale++ < 4) {
      env.fault("memory write of line " + hex(e.line) + " in cycle " + std::to_string(e.cycle) +
                ", which no port wrote since the reset released in cycle " +
                std::to_string(release));
    }
  }
  env.note("%zu memory handshakes checked for stale writes, %d stale", env.ddr.events.size(), stale);
  env.readback();
  clean_invalidate_all(env);
}

// BR2, register port: PREADY stays low in every cycle of a reset after the first, under
// traffic, and every register answers from the first cycle after the release
void test_br2_reset_apb(Env& env) {
  static const int kHolds[] = {1, 2, 3, 5, 40};
  int first_ready = 0;
  int first_pready = 0;
  for (int round = 0; round < 5 && !env.hung; round++) {
    if (!bring_up(env, true, static_cast<int>(env.seed + round) % 3)) return;
    TrafficShape shape;
    shape.base = 0x7000000ULL;
    shape.lines = 256;
    shape.conflict_sets = 4;
    push_random(env, 40, shape);
    env.run(300 + env.rng() % 400);

    // Reset in the middle of a register access when the round asks for it
    if (round % 2 == 1) {
      ApbOp op;
      op.addr = reg::kStatus;
      env.apb.push(&op);
      env.step();
    }
    const int hold = kHolds[(round + static_cast<int>(env.seed)) % 5];
    const int loud = hold_reset(env, hold, true, &first_ready, &first_pready);
    env.note("round %d: reset of %d cycles, %d cycles with a ready or PREADY high", round, hold, loud);
    const uint64_t release = env.cycle;
    bool err = false;
    const uint32_t id = env.apb_read(reg::kId, &err);
    if (id != 0x50544C43 || err) env.fault("ID read in the first cycle after reset: " + hex(id));
    expect_reg(env, reg::kCtrl, 0xFFFFFFFF, 2u << 1, "CTRL right after reset");
    if (env.cycle - release > 8) env.fault("the first register reads after reset took too long");
    if (!env.wait_init()) return;
  }
  printf("MEASURE br2 registers: the first cycle of reset showed an AXI ready in %d and PREADY in %d "
         "of 5 resets\n",
         first_ready, first_pready);
}

// CAR window of N ways over the enabled slices
struct CarWindow {
  uint64_t base = 0;
  uint64_t size = 0;
  uint64_t first() const { return base / kLineBytes; }
  uint64_t end() const { return (base + size) / kLineBytes; }
  bool inside(uint64_t line) const { return line >= first() && line < end(); }
};

CarWindow car_window(int slices_log2, int ways, uint64_t near) {
  CarWindow w;
  w.size = static_cast<uint64_t>(ways) * (1ULL << slices_log2) * kWay;
  uint64_t align = 1;
  while (align < w.size) align <<= 1;
  w.base = (near + align - 1) / align * align;
  return w;
}

// Programs the window and enters CAR with the ports quiet; returns the cycle in which
// o_irq_maint rose, after which the model holds the window as zeros
uint64_t car_enter(Env& env, const CarWindow& w, int ways, int exit_mode) {
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  must_write(env, reg::kCarCtrl,
             static_cast<uint32_t>(ways) | (static_cast<uint32_t>(exit_mode) << 8) |
                 (static_cast<uint32_t>(kCarPart) << 12),
             "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  if (!env.drain()) return 0;
  const uint64_t enter = env.cycle;
  env.model.pin(enter);
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return 0;
  const uint64_t live = wait_irq(env, "CAR entry");
  env.model.unpin(enter);
  if (!live) return 0;
  const LineData zero{};
  for (uint64_t line = w.first(); line < w.end(); line++) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, live);
  env.note("window %s of %llu KiB live %llu cycles after CAR_CMD.ENTER", hex(w.base).c_str(),
           static_cast<unsigned long long>(w.size / 1024),
           static_cast<unsigned long long>(live - enter));
  return live;
}

// BR3: CAR entry with 1, 2 or 4 slices, every window line read as zero before memory-ready,
// then a flush exit that writes exactly the window's lines, or a discard exit that writes none
void test_br3_car_slices(Env& env) {
  struct Shape {
    int slices_log2;
    int ways;
    int exit_mode;
  };
  static const Shape kShapes[] = {{2, 2, kExitFlush},   {1, 3, kExitFlush},   {0, 4, kExitFlush},
                                  {2, 1, kExitDiscard}, {1, 2, kExitDiscard}, {0, 5, kExitDiscard}};
  const Shape& shape = kShapes[(env.seed - 1) % 6];
  const int slices = 1 << shape.slices_log2;
  if (!bring_up(env, true, shape.slices_log2, false)) return;
  const CarWindow w = car_window(shape.slices_log2, shape.ways, 0x20000000ULL + (env.seed << 22));
  env.note("%d slices, %d ways, %s exit", slices, shape.ways,
           shape.exit_mode == kExitFlush ? "flush" : "discard");
  if (!car_enter(env, w, shape.ways, shape.exit_mode)) return;
  clear_maint_done(env);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after CAR entry");
  const uint64_t window_lines = w.end() - w.first();
  expect_reg(env, reg::kCntOccupancy0 + reg::kCntStride * kCarPart, 0xFFFFFFFF,
             static_cast<uint32_t>(window_lines), "CNT_OCCUPANCY of the CAR partition");

  // Read every line of the window before memory-ready
  std::vector<TxnPtr> boot;
  for (uint64_t line = w.first(); line < w.end(); line++) {
    TxnPtr t = env.read(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
    t->expect_resp = kRespOkay;
    boot.push_back(t);
  }
  if (!env.drain()) return;
  std::vector<int> refused(4, 0);
  std::vector<int> stale(4, 0);
  for (const TxnPtr& t : boot) {
    const int s = slice_of(line_of(t->addr), shape.slices_log2);
    bool slverr = false;
    bool nonzero = false;
    for (size_t n = 0; n < t->rdata.size(); n++) {
      slverr = slverr || t->rresp[n] != kRespOkay;
      for (uint8_t byte : t->rdata[n]) nonzero = nonzero || byte != 0;
    }
    refused[static_cast<size_t>(s)] += slverr;
    stale[static_cast<size_t>(s)] += !slverr && nonzero;
  }
  for (int s = 0; s < slices; s++) {
    if (refused[static_cast<size_t>(s)] == 0 && stale[static_cast<size_t>(s)] == 0) continue;
    env.fault("slice " + std::to_string(s) + ": " + std::to_string(refused[static_cast<size_t>(s)]) +
              " window lines answered SLVERR and " + std::to_string(stale[static_cast<size_t>(s)]) +
              " returned data other than zero, of " + std::to_string(window_lines / slices));
  }
  env.note("%llu window lines read before memory-ready", static_cast<unsigned long long>(window_lines));

  // Boot code writes part of the window, and lines outside it are refused
  std::set<uint64_t> booted;
  for (int i = 0; i < 64; i++) {
    const uint64_t line = w.first() + env.rng() % window_lines;
    booted.insert(line);
    env.write(static_cast<int>(env.rng() % kNumPorts), line * kLineBytes + 16 * (env.rng() % 4),
              static_cast<int>(env.rng() % 2), 4, kBurstIncr, -1, 0, false);
  }
  std::vector<uint64_t> outside = {w.first() - 1, w.end()};
  for (int s = 0; s < slices; s++) outside.push_back(line_in(shape.slices_log2, s, 9, (w.end() >> 9) + 16));
  for (uint64_t line : outside) {
    TxnPtr t = env.read(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
    t->expect_resp = kRespSlverr;
  }
  if (!env.drain()) return;
  for (uint64_t line : booted) env.read(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  if (env.ddr.reads || env.ddr.writes) {
    env.fault("memory traffic before memory-ready: " + std::to_string(env.ddr.reads) + " reads, " +
              std::to_string(env.ddr.writes) + " writes");
  }

  // Memory ready: the window still hits
  env.set_mem_ready(true);
  env.run(10);
  for (int i = 0; i < 128; i++) {
    env.read(static_cast<int>(i % kNumPorts), (w.first() + env.rng() % window_lines) * kLineBytes);
  }
  if (!env.drain()) return;
  if (env.ddr.reads) env.fault("reads of the live window reached memory");

  // Exit
  std::vector<uint64_t> window;
  for (uint64_t line = w.first(); line < w.end(); line++) window.push_back(line);
  std::map<uint64_t, LineData> dram;
  if (shape.exit_mode == kExitDiscard) {
    for (uint64_t line : window) {
      dram[line] = env.ddr.read_line(line);
      env.model.allow_alternative(line, env.cycle, kLater, dram[line]);
    }
  }
  const size_t log_mark = env.ddr.write_log.size();
  const uint64_t start = env.cycle;
  env.model.pin(start);
  if (!must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT")) return;
  env.model.car_end(env.cycle);
  const uint64_t done = wait_irq(env, "CAR exit");
  if (!done) return;
  if (shape.exit_mode == kExitFlush) {
    dram_check_between(env, window, start, done, "flush exit, DRAM when MAINT_DONE rose");
  }
  env.model.unpin(start);
  clear_maint_done(env);
  if (!env.drain()) return;

  // Written lines: exactly the window's, each once, for a flush; none for a discard
  std::map<uint64_t, int> written;
  for (size_t i = log_mark; i < env.ddr.write_log.size(); i++) written[env.ddr.write_log[i].first]++;
  int foreign = 0;
  int twice = 0;
  for (const auto& [line, count] : written) {
    foreign += !w.inside(line);
    twice += count > 1;
  }
  const int missing = static_cast<int>(window.size()) - static_cast<int>(written.size()) + foreign;
  printf("MEASURE br3 %s exit: %zu lines written, %d outside the window, %d twice, exit took %llu "
         "cycles\n",
         shape.exit_mode == kExitFlush ? "flush" : "discard", written.size(), foreign, twice,
         static_cast<unsigned long long>(done - start));
  if (shape.exit_mode == kExitFlush && (foreign || twice || missing)) {
    env.fault("flush exit wrote " + std::to_string(foreign) + " lines outside the window and " +
              std::to_string(twice) + " lines twice, and left " + std::to_string(missing) +
              " window lines unwritten");
  }
  if (shape.exit_mode == kExitDiscard && !written.empty()) {
    env.fault("discard exit wrote " + std::to_string(written.size()) + " lines to DRAM");
  }
  if (shape.exit_mode == kExitDiscard) {
    for (uint64_t line : window) env.model.set_line(line, dram[line]);
  }
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0, "STATUS after CAR exit");
  expect_reg(env, reg::kCntOccupancy0 + reg::kCntStride * kCarPart, 0xFFFFFFFF, 0,
             "CNT_OCCUPANCY of the CAR partition after the exit");

  // Window lines now come from DRAM, once each
  std::set<uint64_t> sample;
  while (sample.size() < 128) sample.insert(w.first() + env.rng() % window_lines);
  std::map<uint64_t, uint64_t> before;
  for (uint64_t line : sample) before[line] = reads_of(env, line);
  int i = 0;
  for (uint64_t line : sample) env.read(i++ % kNumPorts, line * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  int refetched = 0;
  for (uint64_t line : sample) refetched += reads_of(env, line) == before[line] + 1;
  if (refetched != static_cast<int>(sample.size())) {
    env.fault(std::to_string(sample.size() - static_cast<size_t>(refetched)) + " of " +
              std::to_string(sample.size()) + " window lines read after the exit were not fetched once");
  }
}

// A register write, then a request issued `offset` cycles after the write's access cycle
// (offset 0 is the first cycle after it); returns the request
TxnPtr after_write(Env& env, uint16_t addr, uint32_t value, int offset,
                   const std::function<TxnPtr()>& request, const char* what) {
  if (!must_write(env, addr, value, what)) return nullptr;
  const uint64_t due = env.cycle + static_cast<uint64_t>(offset);
  env.run(static_cast<uint64_t>(offset));
  TxnPtr t = request();
  env.step();
  if (t->t_issue != due) {
    env.fault(std::string(what) + ": request offered in cycle " + std::to_string(t->t_issue) +
              ", not " + std::to_string(due));
  }
  return t;
}

// A mask shrunk to one way, then a full-line write, a partial write or a read of an absent
// line of an empty set issued 0 to 12 cycles after the write. The install follows the
// register write, so it must use the new way, where the old mask would take way 0.
void test_br_cfg_mask(Env& env) {
  const int slices_log2 = env.seed == 1 ? 2 : env.seed == 2 ? 1 : 0;
  if (!bring_up(env, true, slices_log2)) return;
  end_check_options().masks_stable = false;
  const int part = 2;
  static const char* const kKinds[] = {"full-line write", "partial write", "read"};
  int wrong = 0;
  for (int kind = 0; kind < 3 && !env.hung; kind++) {
    for (int k = 0; k < kOffsets && !env.hung; k++) {
      const int set = 1 + kind * kOffsets + k;
      const uint64_t line = line_in(slices_log2, 0, set, 0x4400 + env.seed);
      const int way = 1 + (k + 5 * kind) % 15;
      const int port = (k + kind) % kNumPorts;
      set_mask(env, part, 0xFFFF);
      if (!env.drain()) return;
      TxnPtr t = after_write(
          env, static_cast<uint16_t>(reg::kPartMask0 + 4 * part), 1u << way, k,
          [&]() -> TxnPtr {
            if (kind == 0) return env.write(port, line * kLineBytes, 3, 4, kBurstIncr, -1, part, true);
            if (kind == 1) {
              return env.write(port, line * kLineBytes + 16ULL * static_cast<uint64_t>(k % 4), 0, 4,
                               kBurstIncr, -1, part, true);
            }
            return env.read(port, line * kLineBytes, 3, 4, kBurstIncr, -1, part);
          },
          "PART_MASK write");
      if (!t || !env.wait_done(t) || !env.drain()) return;
      const int got = home_way(0, line);
      if (got != way && wrong++ < 8) {
        env.fault(std::string(kKinds[kind]) + " issued " + std::to_string(k) +
                  " cycles after the mask shrank to way " + std::to_string(way) + ": line " +
                  hex(line) + " installed in way " + std::to_string(got));
      }
    }
  }
  env.note("%d of %d installs outside the new mask", wrong, 3 * kOffsets);
  set_mask(env, part, 0xFFFF);
  env.readback();
}

// CAR entry and keep exit before memory-ready, with requests at every offset after each
// handshake: after o_irq_maint rises the window is live, so reads inside it answer zeros and
// writes outside it SLVERR; after the EXIT write the window is no longer live, so reads of its
// lines answer SLVERR
void test_br_cfg_car(Env& env) {
  const int slices_log2 = env.seed == 1 ? 2 : env.seed == 2 ? 1 : 0;
  const int ways = env.seed == 2 ? 1 : env.seed == 3 ? 3 : 2;
  if (!bring_up(env, true, slices_log2, false)) return;
  const CarWindow w = car_window(slices_log2, ways, 0x38000000ULL + (env.seed << 21));
  const uint64_t lines = w.end() - w.first();
  const uint64_t live = car_enter(env, w, ways, kExitKeep);
  if (!live) return;

  // Requests at offsets 0 to 12 after the interrupt
  std::vector<TxnPtr> inside;
  std::vector<TxnPtr> refused;
  for (int k = 0; k < kOffsets; k++) {
    const uint64_t in_line = w.first() + env.rng() % lines;
    const uint64_t out_line = w.end() + static_cast<uint64_t>(k) * 7;
    TxnPtr r = env.read(k % kNumPorts, in_line * kLineBytes, 3, 4, kBurstIncr);
    r->expect_resp = kRespOkay;
    inside.push_back(r);
    TxnPtr x = env.write((k + 2) % kNumPorts, out_line * kLineBytes, 0, 4, kBurstIncr);
    x->expect_resp = kRespSlverr;
    refused.push_back(x);
    env.step();
  }
  if (!env.drain()) return;
  for (int k = 0; k < kOffsets; k++) {
    if (inside[static_cast<size_t>(k)]->t_issue != live + 1 + static_cast<uint64_t>(k)) {
      env.fault("window read of offset " + std::to_string(k) + " offered in cycle " +
                std::to_string(inside[static_cast<size_t>(k)]->t_issue));
    }
  }
  clear_maint_done(env);
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");

  // Keep exit: reads of window lines at offsets 0 to 12 after the EXIT write
  std::vector<TxnPtr> after_exit;
  if (!must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT")) return;
  const uint64_t exited = env.cycle;
  env.model.car_end(exited);
  for (int k = 0; k < kOffsets; k++) {
    TxnPtr r = env.read(k % kNumPorts, (w.first() + env.rng() % lines) * kLineBytes, 3, 4,
                        kBurstIncr);
    r->expect_resp = kRespSlverr;
    after_exit.push_back(r);
    env.step();
  }
  if (!env.drain()) return;
  int okay = 0;
  for (const TxnPtr& t : after_exit) {
    bool zero = true;
    for (const SubBeat& beat : t->rdata) {
      for (uint8_t byte : beat) zero = zero && byte == 0;
    }
    okay += t->rresp.empty() || t->rresp[0] == kRespOkay;
    if (!zero) env.fault("a refused read of the old window at " + hex(t->addr) + " returned data");
  }
  env.note("%d of %d window reads after the keep exit answered OKAY", okay, kOffsets);
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");

  // Memory ready: the kept lines are ordinary dirty lines
  env.set_mem_ready(true);
  env.run(10);
  for (int i = 0; i < 64; i++) env.read(i % kNumPorts, (w.first() + env.rng() % lines) * kLineBytes);
  if (!env.drain()) return;
  if (env.ddr.reads) env.fault("reads of lines kept by the exit reached memory");
  clean_invalidate_all(env);
}

// Occupancy of two partitions and the memory writes of a line, around one stash step
struct StashCount {
  int64_t window_part = 0;
  int64_t user_part = 0;
  int writes = 0;
};

StashCount stash_count(Env& env, int window_part, int user_part, uint64_t line) {
  StashCount c;
  c.window_part = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * window_part);
  c.user_part = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * user_part);
  c.writes = writes_of(env, line);
  return c;
}

// A stash window moved or switched, then a hinted write 0 to 12 cycles after the register
// write; the write must be classified by the new window
void test_br_cfg_stash(Env& env) {
  const int slices_log2 = env.seed == 1 ? 2 : env.seed == 2 ? 1 : 0;
  if (!bring_up(env, true, slices_log2)) return;
  const int user_part = 1;
  StashWindow a;
  a.radio = static_cast<int>((env.seed - 1) % 3);
  a.base = 0x60000000ULL;
  a.hdr = 2;
  a.bufs = 16;
  a.part = 5;
  StashWindow b = a;
  b.base = a.base + 0x100000;
  program_window(env, a);
  const int port = a.radio + 1;
  const uint8_t user = kStashHint | user_part;
  const uint16_t base_lo = reg::kStashBaseLo + a.offset();
  const uint16_t cfg = reg::kStashCfg + a.offset();
  int wrong = 0;
  auto report = [&](const std::string& text) {
    if (wrong++ < 8) env.fault(text);
  };

  // Move the window: a payload line of the new place bypasses, one of the old place allocates
  uint64_t next_payload = 0;
  auto fresh_payload = [&](const StashWindow& w) {
    uint64_t line = w.first() + next_payload;
    while (!w.payload(line)) line++;
    next_payload = line - w.first() + 1;
    return line;
  };
  for (int k = 0; k < kOffsets && !env.hung; k++) {
    for (int to_b = 1; to_b >= 0 && !env.hung; to_b--) {
      const uint64_t line = fresh_payload(b);
      if (!env.drain()) return;
      const StashCount before = stash_count(env, a.part, user_part, line);
      TxnPtr t = after_write(
          env, base_lo, static_cast<uint32_t>(to_b ? b.base : a.base), k,
          [&] { return env.write(port, line * kLineBytes, 3, 4, kBurstIncr, -1, user, true); },
          "STASHr_BASE_LO");
      if (!t || !env.wait_done(t) || !env.drain()) return;
      const StashCount after = stash_count(env, a.part, user_part, line);
      const bool bypassed = after.writes == before.writes + 1 && after.user_part == before.user_part;
      const bool allocated = after.writes == before.writes && after.user_part == before.user_part + 1;
      if (to_b && !bypassed) {
        report("payload write " + std::to_string(k) + " cycles after the window moved onto it was not bypassed");
      }
      if (!to_b && !allocated) {
        report("write " + std::to_string(k) + " cycles after the window moved off its line was not ordinary");
      }
    }
  }

  // Switch the window on and off: a partial header line allocates in the window's partition
  // only while it is on
  uint64_t next_header = 0;
  for (int k = 0; k < kOffsets && !env.hung; k++) {
    for (int on = 1; on >= 0 && !env.hung; on--) {
      uint64_t line = a.first() + next_header;
      while (!a.header(line)) line++;
      next_header = line - a.first() + 1;
      if (!env.drain()) return;
      const StashCount before = stash_count(env, a.part, user_part, line);
      TxnPtr t = after_write(
          env, cfg, a.cfg(on != 0), k,
          [&] {
            return env.write(port, line * kLineBytes + 16, 0, 4, kBurstIncr, -1, user, true);
          },
          "STASHr_CFG");
      if (!t || !env.wait_done(t) || !env.drain()) return;
      const StashCount after = stash_count(env, a.part, user_part, line);
      const bool window = after.window_part == before.window_part + 1 && after.user_part == before.user_part;
      const bool ordinary = after.user_part == before.user_part + 1 && after.window_part == before.window_part;
      if (on && !window) {
        report("header write " + std::to_string(k) + " cycles after the window was enabled did not allocate in its partition");
      }
      if (!on && !ordinary) {
        report("header write " + std::to_string(k) + " cycles after the window was disabled was not ordinary");
      }
    }
  }
  env.note("%d of %d hinted writes classified by the old window", wrong, 4 * kOffsets);
  env.readback();
}

// Retention settings changed, then a request 0 to 12 cycles after the write. One slice, a
// source set s at pressure 15 and every other set at 0, so that set 0 is the destination:
// a full-line write miss in s retains its dirty victim exactly when retention is on, the
// pointer limit is above zero and ALPHA is above zero, and a read of a retained line reads
// memory exactly when probes run in parallel.
void test_br_cfg_retention(Env& env) {
  const bool plru = env.seed == 2;
  if (!bring_up(env, true, 0)) return;
  const int source = 100 + 37 * static_cast<int>(env.seed);
  uint64_t tag = 0x6600 + env.seed * 64;
  auto next_line = [&] { return ((tag++) << 9) | static_cast<uint64_t>(source); };
  auto ctrl = [&](bool retain, bool parallel) { return ctrl_word(0, plru, retain, parallel); };
  must_write(env, reg::kCtrl, ctrl(true, false), "CTRL");
  must_write(env, reg::kScCfg, kScCfgReset, "SC_CFG");

  // Fill the source set
  for (int i = 0; i < 16; i++) {
    if (!env.wait_done(env.write(i % kNumPorts, next_line() * kLineBytes, 3, 4, kBurstIncr, -1, 0, true))) return;
  }
  if (!env.drain()) return;
  env.run(200);

  int wrong = 0;
  auto step = [&](uint16_t addr, uint32_t value, int k, int expect, const std::string& what) {
    if (!env.drain()) return;
    const uint32_t inserts = env.apb_read(reg::kCntRetInserts);
    const uint64_t line = next_line();
    TxnPtr t = after_write(
        env, addr, value, k,
        [&] { return env.write(k % kNumPorts, line * kLineBytes, 3, 4, kBurstIncr, -1, 0, true); },
        what.c_str());
    if (!t || !env.wait_done(t) || !env.drain()) return;
    const int got = static_cast<int>(env.apb_read(reg::kCntRetInserts) - inserts);
    if (expect >= 0 && got != expect && wrong++ < 8) {
      env.fault(what + ", miss " + std::to_string(k) + " cycles later: " + std::to_string(got) +
                " lines retained, expected " + std::to_string(expect));
    }
  };

  // Retention switched
  for (int k = 0; k < kOffsets; k++) {
    step(reg::kCtrl, ctrl(false, false), k, 0, "CTRL.RET_EN cleared");
    step(reg::kCtrl, ctrl(true, false), k, 1, "CTRL.RET_EN set");
  }

  // Pointer limit
  for (int k = 0; k < kOffsets; k++) {
    step(reg::kScCfg, 13u, k, 0, "SC_CFG.SCT_LIMIT 0");
    step(reg::kScCfg, kScCfgReset, k, 1, "SC_CFG.SCT_LIMIT 4");
  }

  // ALPHA reaches the thresholds only at the end of the next sweep, up to 69 cycles after
  // the write, so a miss 0 to 12 cycles later may decide with either value; 150 cycles
  // later it must use the new one
  for (int k = 0; k < kOffsets; k++) {
    step(reg::kScCfg, 4u << 8, k, -1, "SC_CFG.ALPHA 0");
    step(reg::kScCfg, 4u << 8, 150, 0, "SC_CFG.ALPHA 0");
    step(reg::kScCfg, kScCfgReset, k, -1, "SC_CFG.ALPHA 13");
    step(reg::kScCfg, kScCfgReset, 150, 1, "SC_CFG.ALPHA 13");
  }
  if (env.hung) return;

  // A retained line of the source, through the backdoor
  uint64_t retained = 0;
  bool found = false;
  for (const AuditSlot& slot : audit_sct(0, source)) {
    if (!slot.valid) continue;
    for (int way = 0; way < kScWays && !found; way++) {
      const AuditTag t = audit_tag(0, static_cast<int>(slot.dest), way);
      if (t.valid && t.retained && static_cast<int>(t.src_set) == source) {
        retained = entry_line(t.tag, source);
        found = true;
      }
    }
  }
  if (!found) {
    env.fault("no retained line of the source set found");
    return;
  }

  // Probe mode switched, then a read of the retained line
  for (int k = 0; k < kOffsets && !env.hung; k++) {
    for (int parallel = 1; parallel >= 0; parallel--) {
      if (!env.drain()) return;
      const uint32_t hits = env.apb_read(reg::kCntRetHits);
      const uint64_t reads = reads_of(env, retained);
      TxnPtr t = after_write(
          env, reg::kCtrl, ctrl(true, parallel != 0), k,
          [&] { return env.read(k % kNumPorts, retained * kLineBytes, 3, 4, kBurstIncr); },
          "CTRL.PROBE_PAR");
      if (!t || !env.wait_done(t) || !env.drain()) return;
      const uint64_t got = reads_of(env, retained) - reads;
      const uint32_t hit = env.apb_read(reg::kCntRetHits) - hits;
      if ((got != static_cast<uint64_t>(parallel) || hit != 1) && wrong++ < 8) {
        env.fault(std::string("read of a retained line ") + std::to_string(k) + " cycles after " +
                  (parallel ? "parallel" : "serial") + " probes were set: " + std::to_string(got) +
                  " memory reads and " + std::to_string(hit) + " retained hits");
      }
    }
  }
  env.note("%d retention decisions against the register write", wrong);
}

TestRegistrar reg_br1_read("br1_read_behind_writeback", test_br1_read_behind_writeback);
TestRegistrar reg_br1_clean("br1_clean_behind_writeback", test_br1_clean_behind_writeback);
TestRegistrar reg_br2_reset("br2_reset_traffic", test_br2_reset_traffic);
TestRegistrar reg_br2_apb("br2_reset_apb", test_br2_reset_apb);
TestRegistrar reg_br3_car("br3_car_slices", test_br3_car_slices);
TestRegistrar reg_cfg_mask("br_cfg_mask", test_br_cfg_mask);
TestRegistrar reg_cfg_car("br_cfg_car", test_br_cfg_car);
TestRegistrar reg_cfg_stash("br_cfg_stash", test_br_cfg_stash);
TestRegistrar reg_cfg_retention("br_cfg_retention", test_br_cfg_retention);

}  // namespace
