// CAR read-hit latency

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr uint64_t kHitLimit = 16;
constexpr int kIdleCycles = 40;
constexpr uint64_t kReadTimeout = 2000;
constexpr uint64_t kAddrTop = 1ULL << 40;
constexpr uint64_t kPageLines = 4096 / kLineBytes;
constexpr int kExitKeep = 0;

// Locked ways by seed; the last one gives a window smaller than its alignment
constexpr int kWaysBySeed[] = {1, 4, 16, 3};

struct Window {
  int ways = 1;
  int part = 0;
  uint64_t base = 0;
  uint64_t size = 0;
  uint64_t align = 0;
  uint64_t first() const { return base / kLineBytes; }
  uint64_t end() const { return (base + size) / kLineBytes; }
};

// Lines a burst touches, from the first line at `line`
std::vector<uint64_t> burst_lines(const BurstKind& kind, uint64_t line) {
  std::set<uint64_t> lines;
  for (const BeatLanes& beat : burst_beats(line * kLineBytes + kind.offset, kind.len, kind.size, kind.burst)) {
    lines.insert(line_of(beat.addr));
  }
  return {lines.begin(), lines.end()};
}

// Flags the first cycle that offers a transfer on the manager port
class QuietMemory {
 public:
  explicit QuietMemory(Env& env) : env_(env) {}

  void step() {
    env_.step();
    const MgrPins& m = env_.pins.m;
    if (!seen_ && (m.arvalid || m.awvalid || m.wvalid)) {
      seen_ = true;
      char buf[160];
      snprintf(buf, sizeof(buf), "manager port offers AR %d, AW %d, W %d with memory-ready low",
               m.arvalid, m.awvalid, m.wvalid);
      env_.fault(buf);
    }
  }

  void run(int cycles) {
    for (int i = 0; i < cycles && !env_.hung; i++) step();
  }

  bool wait_done(const TxnPtr& t) {
    const uint64_t start = env_.cycle;
    while (!t->done && !env_.hung && env_.cycle - start < kReadTimeout) step();
    if (t->done) return true;
    if (!env_.hung) {
      env_.fault("read in the live window did not complete within " + std::to_string(kReadTimeout) +
                 " cycles");
      env_.hung = true;
    }
    return false;
  }

  // Memory traffic counted by the DDR model must still be none
  bool check_counts(const char* when) {
    if (env_.ddr.reads == 0 && env_.ddr.writes == 0) return true;
    if (counted_) return false;
    counted_ = true;
    char buf[200];
    snprintf(buf, sizeof(buf), "%s: %llu memory reads and %llu writes with memory-ready low", when,
             static_cast<unsigned long long>(env_.ddr.reads),
             static_cast<unsigned long long>(env_.ddr.writes));
    env_.fault(buf);
    return false;
  }

 private:
  Env& env_;
  bool seen_ = false;
  bool counted_ = false;
};

Window draw_window(Env& env, int slices_log2) {
  Window w;
  w.ways = kWaysBySeed[(env.seed - 1) % (sizeof(kWaysBySeed) / sizeof(kWaysBySeed[0]))];
  w.part = static_cast<int>(env.rng() % kParts);
  w.size = static_cast<uint64_t>(w.ways) * (1ULL << slices_log2) * kWay;
  w.align = 1;
  while (w.align < w.size) w.align <<= 1;
  w.base = w.align * (1 + env.rng() % (kAddrTop / w.align - 1));
  return w;
}

// Enters CAR in keep mode with the ports quiet; the model then holds the window as zeros, live
bool enter_car(Env& env, QuietMemory& memory, const Window& w) {
  must_write(env, reg::kCarCtrl,
             static_cast<uint32_t>(w.ways) | (static_cast<uint32_t>(kExitKeep) << 8) |
                 (static_cast<uint32_t>(w.part) << 12),
             "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  if (!env.drain()) return false;
  env.note("CAR entry: %d ways, partition %d, window %010llx of %llu KiB aligned to %llu KiB", w.ways,
           w.part, static_cast<unsigned long long>(w.base),
           static_cast<unsigned long long>(w.size / 1024),
           static_cast<unsigned long long>(w.align / 1024));

  const uint64_t start = env.cycle;
  env.model.pin(start);
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return false;
  const uint64_t done = maint_wait(env, "CAR entry", [&memory] { memory.check_counts("CAR entry"); });
  env.model.unpin(start);
  if (!done) return false;
  env.note("window live %llu cycles after CAR_CMD.ENTER", static_cast<unsigned long long>(done - start));
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy | reg::kStatusMemReady,
             reg::kStatusCarLive, "STATUS after CAR entry");

  const LineData zero{};
  for (uint64_t line = w.first(); line < w.end(); line++) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, env.cycle);
  return env.drain() && memory.check_counts("after CAR entry");
}

// First line of each port's burst of each kind, every line it touches inside the window and
// its 4 KiB page, and no line shared with another burst
std::vector<std::vector<uint64_t>> place_bursts(Env& env, const Window& w) {
  std::set<uint64_t> used;
  std::vector<std::vector<uint64_t>> starts(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    for (const BurstKind& kind : hit_kinds()) {
      uint64_t line = 0;
      std::vector<uint64_t> touched;
      bool clear = false;
      while (!clear) {
        line = w.first() + env.rng() % (w.end() - w.first());
        touched = burst_lines(kind, line);
        clear = touched.back() < w.end() && touched.front() / kPageLines == touched.back() / kPageLines;
        for (uint64_t t : touched) clear = clear && !used.count(t);
      }
      used.insert(touched.begin(), touched.end());
      starts[p].push_back(line);
    }
  }
  return starts;
}

// Per-kind range of the latencies measured
struct Spread {
  uint64_t low = ~0ULL;
  uint64_t high = 0;
  void add(uint64_t value) {
    low = std::min(low, value);
    high = std::max(high, value);
  }
};

// One read of each kind on each port, each alone on an idle block
bool read_pass(Env& env, QuietMemory& memory, const Window& w,
               const std::vector<std::vector<uint64_t>>& starts, const char* pass,
               std::map<std::string, Spread>& spread, uint64_t* worst) {
  env.note("%s: one read of each kind on each port", pass);
  const std::vector<BurstKind>& kinds = hit_kinds();
  for (int p = 0; p < kNumPorts; p++) {
    for (size_t k = 0; k < kinds.size(); k++) {
      const BurstKind& kind = kinds[k];
      memory.run(kIdleCycles);
      const uint64_t addr = starts[p][k] * kLineBytes + kind.offset;
      TxnPtr t = env.read(p, addr, kind.len, kind.size, kind.burst, -1, static_cast<uint8_t>(w.part));
      t->expect_resp = kRespOkay;
      if (!memory.wait_done(t)) return false;

      const uint64_t latency = t->t_first - t->t_accept;
      spread[kind.name].add(latency);
      *worst = std::max(*worst, latency);
      env.note("%s, port %d, %s at %010llx: %llu cycles", pass, p, kind.name,
               static_cast<unsigned long long>(addr), static_cast<unsigned long long>(latency));
      if (latency > kHitLimit) {
        char buf[300];
        snprintf(buf, sizeof(buf),
                 "%s, port %d, %s at %010llx: CAR read hit took %llu cycles from AR accepted (cycle "
                 "%llu) to the first R beat (cycle %llu), limit %llu",
                 pass, p, kind.name, static_cast<unsigned long long>(addr),
                 static_cast<unsigned long long>(latency), static_cast<unsigned long long>(t->t_accept),
                 static_cast<unsigned long long>(t->t_first), static_cast<unsigned long long>(kHitLimit));
        env.fault(buf);
      }
      if (!env.drain()) return false;
    }
  }
  return memory.check_counts(pass);
}

// Full-line writes of every line the bursts touch, each answered before the next
bool write_lines(Env& env, QuietMemory& memory, const Window& w,
                 const std::vector<std::vector<uint64_t>>& starts) {
  const std::vector<BurstKind>& kinds = hit_kinds();
  int count = 0;
  for (int p = 0; p < kNumPorts; p++) {
    for (size_t k = 0; k < kinds.size(); k++) {
      for (uint64_t line : burst_lines(kinds[k], starts[p][k])) {
        TxnPtr t = env.write(count % kNumPorts, line * kLineBytes, 3, 4, kBurstIncr, -1,
                             static_cast<uint8_t>(w.part));
        t->expect_resp = kRespOkay;
        if (!memory.wait_done(t)) return false;
        count++;
      }
    }
  }
  env.note("wrote %d window lines with known data", count);
  return env.drain() && memory.check_counts("window writes");
}

// Unloaded read hits of every kind on every port in a live CAR window before memory-ready, four
// slices: at most 16 cycles from AR accepted to the first R beat, with the preset zeros and
// again after full-line writes, and no memory traffic throughout
void test_win_car_hit_latency(Env& env) {
  const int slices_log2 = 2;
  if (!bring_up(env, true, slices_log2, false)) return;
  QuietMemory memory(env);
  if (!memory.check_counts("after initialization")) return;

  // Enter CAR
  const Window w = draw_window(env, slices_log2);
  if (!enter_car(env, memory, w)) return;

  // Read the preset lines, then written ones
  const std::vector<std::vector<uint64_t>> starts = place_bursts(env, w);
  std::map<std::string, Spread> spread;
  uint64_t worst = 0;
  if (!read_pass(env, memory, w, starts, "preset", spread, &worst)) return;
  if (!write_lines(env, memory, w, starts)) return;
  if (!read_pass(env, memory, w, starts, "written", spread, &worst)) return;

  // Summarize by kind
  for (const BurstKind& kind : hit_kinds()) {
    const Spread& s = spread[kind.name];
    env.note("%s: %llu to %llu cycles", kind.name, static_cast<unsigned long long>(s.low),
             static_cast<unsigned long long>(s.high));
  }
  printf("MEASURE CAR read hits before memory-ready, %d ways: worst %llu cycles (target at most %llu)\n",
         w.ways, static_cast<unsigned long long>(worst), static_cast<unsigned long long>(kHitLimit));
}

}  // namespace

TestRegistrar reg_win_car_hit_latency("win_car_hit_latency", test_win_car_hit_latency);
