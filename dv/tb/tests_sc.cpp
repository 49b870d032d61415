// Set-cooperation tests at the top level

#include <algorithm>
#include <array>
#include <cstdio>
#include <fstream>
#include <map>
#include <set>
#include <sstream>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr uint32_t kCtrlRetEn = 1u << 4;
constexpr uint32_t kCtrlProbePar = 1u << 5;
constexpr uint16_t kCntRetInserts = 0x280;
constexpr uint16_t kCntRetHits = 0x284;
constexpr uint16_t kCntClear = 0x28C;
constexpr uint16_t kErrStatus = 0x100;
constexpr uint16_t kErrCount = 0x110;
constexpr uint16_t kErrInj = 0x140;
constexpr uint16_t kErrInjBits = 0x144;
constexpr uint16_t kIrqStatus = 0x014;

// Idle cycles after each serial access, so that a sweep sees every pressure change
constexpr int kIdle = 140;
// Memory latency of the model-checked tests: longer than two sweeps
constexpr int kModelLatency = 200;

uint16_t cnt_misses(int part) { return static_cast<uint16_t>(0x204 + 16 * part); }
uint16_t cnt_hits(int part) { return static_cast<uint16_t>(0x208 + 16 * part); }

struct ScMode {
  int slices_log2 = 0;
  bool plru = false;
  bool parallel = false;
  bool retain = true;
};

uint32_t ctrl_of(const ScMode& mode, bool enable = true) {
  return (enable ? reg::kCtrlEnable : 0) | (static_cast<uint32_t>(mode.slices_log2) << 1) |
         (mode.plru ? reg::kCtrlPolicy : 0) | (mode.retain ? kCtrlRetEn : 0) |
         (mode.parallel ? kCtrlProbePar : 0);
}

void write_reg(Env& env, uint16_t addr, uint32_t value, const char* name) {
  if (env.apb_write(addr, value)) return;
  char buf[96];
  snprintf(buf, sizeof(buf), "legal %s write of %08x refused", name, value);
  env.fault(buf);
}

// Reset, enable and set the retention mode
bool sc_bring_up(Env& env, const ScMode& mode) {
  end_check_options().audit_required = mode.retain;
  if (!bring_up(env, true, mode.slices_log2)) return false;
  write_reg(env, reg::kCtrl, ctrl_of(mode), "CTRL");
  const uint32_t back = env.apb_read(reg::kCtrl);
  if ((back & 0x3F) != ctrl_of(mode)) {
    char buf[96];
    snprintf(buf, sizeof(buf), "CTRL reads %08x after writing %08x", back, ctrl_of(mode));
    env.fault(buf);
    return false;
  }
  env.note("slices %d, %s, %s probes, retention %s", 1 << mode.slices_log2,
           mode.plru ? "PLRU" : "SRRIP", mode.parallel ? "parallel" : "serial",
           mode.retain ? "on" : "off");
  return true;
}

// Line addresses of one set in one slice, from tag `first` up
std::vector<uint64_t> lines_of(int slices_log2, int slice, int set, int count, uint64_t first) {
  std::vector<uint64_t> lines;
  for (uint64_t tag = first; static_cast<int>(lines.size()) < count; tag++) {
    const uint64_t line = (tag << 9) | static_cast<uint64_t>(set);
    if (slice_of(line, slices_log2) == slice) lines.push_back(line);
  }
  return lines;
}

bool ports_idle(Env& env) {
  for (auto& bfm : env.port) {
    if (!bfm->idle()) return false;
  }
  return true;
}

// Serial accesses to one slice, each checked against the state model
class ScBench {
 public:
  ScBench(Env& env, const ScMode& mode, int slice = 0) : env_(env), mode_(mode), slice_(slice) {
    model.plru = mode.plru;
    model.ret_en = mode.retain;
    model.probe_par = mode.parallel;
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kModelLatency;
    audit_ = backdoor_present();
    env.note("state model checks %s the backdoor audit", audit_ ? "with" : "without");
    clear_counters();
  }

  bool ok() const { return diverged_ == 0 && !env_.hung; }
  int slice() const { return slice_; }

  void clear_counters() {
    write_reg(env_, kCntClear, 1, "CNT_CLEAR");
    hits_.fill(0);
    misses_.fill(0);
    inserts_ = 0;
    ret_hits_ = 0;
  }

  void set_mask(int part, uint32_t mask) {
    write_reg(env_, reg::kPartMask0 + 4 * part, mask, "PART_MASK");
    model.masks[part] = mask;
  }

  void set_sc_cfg(int alpha, int limit) {
    write_reg(env_, reg::kScCfg, static_cast<uint32_t>(alpha) | (static_cast<uint32_t>(limit) << 8),
              "SC_CFG");
    model.alpha = alpha;
    model.limit = limit;
  }

  void set_policy(bool plru) {
    mode_.plru = plru;
    model.plru = plru;
    write_reg(env_, reg::kCtrl, ctrl_of(mode_), "CTRL");
  }

  // One access, alone; returns the prediction the design was checked against
  ScPrediction step(uint64_t line, int part, bool write, const char* what) {
    ScPrediction pred;
    if (!ok()) return pred;
    const uint64_t reads = env_.ddr.reads;
    const uint64_t writes = env_.ddr.writes;
    const uint64_t addr = line * kLineBytes;
    TxnPtr t = write ? env_.write(0, addr + 16 * (env_.rng() % 4), 0, 4, kBurstIncr, -1,
                                  static_cast<uint8_t>(part), true)
                     : env_.read(0, addr, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
    if (!env_.wait_done(t) || !env_.drain()) {
      diverged_++;
      return pred;
    }
    env_.run(kIdle);
    pred = model.access(line, part, write);
    steps++;
    latency = write ? 0 : t->t_first - t->t_accept;
    if (pred.outcome == ScOutcome::kSecondaryHit) secondary++;
    if (pred.retained) retentions++;

    // Memory traffic of the access
    const int got_reads = static_cast<int>(env_.ddr.reads - reads);
    const int got_writes = static_cast<int>(env_.ddr.writes - writes);
    const bool par_hit = mode_.parallel && pred.outcome == ScOutcome::kSecondaryHit;
    const bool reads_ok = par_hit ? got_reads <= 1 : got_reads == pred.mem_reads;
    if (!reads_ok || got_writes != pred.mem_writes) {
      diverge(what, line, part, write, pred, "%d memory reads and %d writes, expected %d and %d",
              got_reads, got_writes, pred.mem_reads, pred.mem_writes);
      return pred;
    }

    // A secondary hit is far faster than a miss
    if (!write && pred.outcome == ScOutcome::kSecondaryHit && latency * 2 > kModelLatency) {
      mismatch(what, line, part, write, pred, "secondary hit took %llu cycles",
               static_cast<unsigned long long>(latency));
    }
    if (!write && pred.outcome == ScOutcome::kMiss && latency < kModelLatency) {
      mismatch(what, line, part, write, pred, "miss answered after %llu cycles",
               static_cast<unsigned long long>(latency));
    }

    // Event counters
    if (pred.outcome == ScOutcome::kHomeHit) {
      hits_[part]++;
    } else {
      misses_[part]++;
    }
    if (pred.retained) inserts_++;
    if (pred.outcome == ScOutcome::kSecondaryHit) ret_hits_++;
    check_counters(what, line, part, write, pred);

    // Slice state through the backdoor
    touched_.insert(pred.set);
    if (pred.hit_dest >= 0) touched_.insert(pred.hit_dest);
    if (pred.dest >= 0) touched_.insert(pred.dest);
    if (audit_) compare_state(what, line, part, write, pred);
    return pred;
  }

  ScModel model;
  int steps = 0;
  int secondary = 0;
  int retentions = 0;
  uint64_t latency = 0;

 private:
  template <typename... Args>
  void mismatch(const char* what, uint64_t line, int part, bool write, const ScPrediction& pred,
                const char* format, Args... args) {
    char detail[200];
    snprintf(detail, sizeof(detail), format, args...);
    char buf[640];
    snprintf(buf, sizeof(buf), "%s: %s of line %09llx (partition %d): %s; model: %s", what,
             write ? "write" : "read", static_cast<unsigned long long>(line), part, detail,
             pred.describe().c_str());
    env_.fault(buf);
  }

  template <typename... Args>
  void diverge(const char* what, uint64_t line, int part, bool write, const ScPrediction& pred,
               const char* format, Args... args) {
    mismatch(what, line, part, write, pred, format, args...);
    diverged_++;
  }

  void check_counters(const char* what, uint64_t line, int part, bool write,
                      const ScPrediction& pred) {
    if (counter_faults_ >= 3) return;
    bool err = false;
    bool any_err = false;
    const uint32_t hits = env_.apb_read(cnt_hits(part), &err);
    any_err = any_err || err;
    const uint32_t misses = env_.apb_read(cnt_misses(part), &err);
    any_err = any_err || err;
    const uint32_t inserts = env_.apb_read(kCntRetInserts, &err);
    any_err = any_err || err;
    const uint32_t ret_hits = env_.apb_read(kCntRetHits, &err);
    any_err = any_err || err;
    if (!any_err && hits == hits_[part] && misses == misses_[part] && inserts == inserts_ &&
        ret_hits == ret_hits_) {
      return;
    }
    counter_faults_++;
    mismatch(what, line, part, write, pred,
             "counters hits %u misses %u inserts %u retained hits %u%s, expected %u %u %u %u",
             hits, misses, inserts, ret_hits, any_err ? " (PSLVERR)" : "", hits_[part],
             misses_[part], inserts_, ret_hits_);
    // Take the design's values as the base, so each later step is checked on its own
    hits_[part] = hits;
    misses_[part] = misses;
    inserts_ = inserts;
    ret_hits_ = ret_hits;
  }

  void compare_state(const char* what, uint64_t line, int part, bool write,
                     const ScPrediction& pred) {
    for (int set : touched_) {
      for (int way = 0; way < kScWays; way++) {
        const AuditTag got = audit_tag(slice_, set, way);
        const ScModel::Way& want = model.ways[set][way];
        bool same = got.valid == want.valid;
        if (same && want.valid) {
          const int home = want.retained ? want.src_set : set;
          same = got.retained == want.retained && entry_line(got.tag, home) == want.line &&
                 static_cast<int>(got.part) == want.part && got.dirty == want.dirty &&
                 (!want.retained || static_cast<int>(got.src_set) == want.src_set);
        }
        if (!same) {
          diverge(what, line, part, write, pred,
                  "set %d way %d holds valid %d retained %d tag %07x source %u partition %u dirty "
                  "%d, expected valid %d retained %d line %09llx source %d partition %d dirty %d",
                  set, way, got.valid, got.retained, got.tag, got.src_set, got.part, got.dirty,
                  want.valid, want.retained, static_cast<unsigned long long>(want.line),
                  want.src_set, want.part, want.dirty);
          return;
        }
      }
      const AuditRow row = audit_sct(slice_, set);
      for (int j = 0; j < kScSlots; j++) {
        const ScModel::Slot& want = model.sct[set][j];
        const AuditSlot& got = row[j];
        if (got.valid != want.valid ||
            (want.valid && (static_cast<int>(got.dest) != want.dest ||
                            static_cast<int>(got.count) != want.count))) {
          diverge(what, line, part, write, pred,
                  "SCT of set %d slot %d is valid %d destination %u count %u, expected valid %d "
                  "destination %d count %d",
                  set, j, got.valid, got.dest, got.count, want.valid, want.dest, want.count);
          return;
        }
      }
      const int p = audit_pressure(slice_, set);
      if (p != model.pressure[set]) {
        diverge(what, line, part, write, pred, "pressure of set %d is %d, expected %d", set, p,
                model.pressure[set]);
        return;
      }
    }
  }

  Env& env_;
  ScMode mode_;
  int slice_;
  bool audit_ = false;
  int diverged_ = 0;
  int counter_faults_ = 0;
  std::set<int> touched_;
  std::array<uint32_t, 8> hits_{};
  std::array<uint32_t, 8> misses_{};
  uint32_t inserts_ = 0;
  uint32_t ret_hits_ = 0;
};

ScMode mode_from_seed(uint64_t seed) {
  ScMode mode;
  mode.plru = ((seed - 1) & 1) != 0;
  mode.parallel = ((seed - 1) & 2) != 0;
  return mode;
}

// Make `line` retained: it and a second line of its set through a one-way partition
// on a set that is already a source
void report_model(Env& env, const ScBench& bench) {
  env.note("%d accesses checked against the state model: %d secondary hits, %d retentions",
           bench.steps, bench.secondary, bench.retentions);
}

// Tests

// Directed single-port accesses to one slice, checked against the state model
void test_sc_one_slice(Env& env) {
  const ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(200);

  // Fill a hot set, then retain its victims in the lowest set
  const int hot = 100;
  const auto hot_lines = lines_of(0, 0, hot, 24, 1);
  env.note("filling set %d and retaining its victims", hot);
  for (int i = 0; i < 22; i++) bench.step(hot_lines[i], 0, i % 5 == 2, "fill the hot set");
  for (int i = 0; i < 6; i++) bench.step(hot_lines[i], 0, i % 2 == 1, "re-read an early line");
  for (int i = 16; i < 22; i++) bench.step(hot_lines[i], 0, false, "home hit on a late line");

  // A two-way partition retains into the same ways of its destination
  env.note("two-way partition on a second hot set");
  bench.set_mask(1, 0x0018);
  const int second = 200;
  const auto second_lines = lines_of(0, 0, second, 8, 1);
  for (int round = 0; round < 2; round++) {
    for (const uint64_t line : second_lines) bench.step(line, 1, round == 1, "two-way partition");
  }

  // Misses in the destinations raise their pressure and push new retentions elsewhere
  env.note("raising the pressure of the destinations");
  const int dest = bench.model.sct[hot][0].valid ? bench.model.sct[hot][0].dest : 0;
  const auto dest_lines = lines_of(0, 0, dest, 8, 1);
  for (const uint64_t line : dest_lines) bench.step(line, 2, false, "miss in a destination");
  for (int i = 0; i < 8; i++) bench.step(hot_lines[(i * 5) % 24], 0, i % 3 == 0, "hot set again");

  // Random accesses over the hot sets and the destinations, with register changes between them
  env.note("random accesses");
  std::vector<uint64_t> pool(hot_lines.begin(), hot_lines.end());
  for (uint64_t line : second_lines) pool.push_back(line);
  for (uint64_t line : lines_of(0, 0, 300, 20, 1)) pool.push_back(line);
  for (int set = 0; set < 4; set++) {
    for (uint64_t line : lines_of(0, 0, set, 5, 40)) pool.push_back(line);
  }
  static const int kAlphas[] = {13, 13, 32, 63, 5};
  static const uint32_t kMasks[] = {0xFFFF, 0x0018, 0x00F0, 0x8001, 0x0001};
  for (int i = 0; i < 220 && bench.ok(); i++) {
    const int pick = static_cast<int>(env.rng() % 40);
    if (pick == 0) bench.set_sc_cfg(kAlphas[env.rng() % 5], static_cast<int>(env.rng() % 5));
    if (pick == 1) bench.set_mask(static_cast<int>(env.rng() % 3), kMasks[env.rng() % 5]);
    if (pick == 2) bench.set_policy(!bench.model.plru);
    const uint64_t line = pool[env.rng() % pool.size()];
    bench.step(line, static_cast<int>(env.rng() % 3), env.rng() % 4 == 0, "random step");
  }
  report_model(env, bench);
  if (bench.retentions == 0 || bench.secondary == 0) {
    env.fault("the model predicted no retention or no secondary hit: the test lost its aim");
  }
  if (!bench.ok()) return;
  env.readback();
}

// Random traffic with retention on: hot conflicting sets make sources, the rest destinations
void sc_random(Env& env, const ScMode& mode, bool stress) {
  if (!sc_bring_up(env, mode)) return;
  if (stress) stress_knobs(env);
  TrafficShape shape;
  shape.lines = 160;
  shape.conflict_sets = 4;
  shape.random_part = true;
  shape.max_len = 7;
  push_random(env, 150, shape);
  shape.base = 0x200000;
  shape.lines = 96;
  shape.conflict_sets = 3;
  push_random(env, 100, shape);
  if (!env.drain()) return;

  // Cold lines now and then, and the hot sets again
  shape.base = 0x9000000;
  shape.lines = 4096;
  shape.conflict_sets = 0;
  push_random(env, 40, shape, 0x3);
  shape.base = 0;
  shape.lines = 160;
  shape.conflict_sets = 4;
  push_random(env, 150, shape);
  if (!env.drain()) return;
  env.note("%llu reads and %llu writes done, %llu memory reads and %llu memory writes",
           static_cast<unsigned long long>(env.reads_done),
           static_cast<unsigned long long>(env.writes_done),
           static_cast<unsigned long long>(env.ddr.reads),
           static_cast<unsigned long long>(env.ddr.writes));
  bool err = false;
  const uint32_t inserts = env.apb_read(kCntRetInserts, &err);
  const uint32_t ret_hits = env.apb_read(kCntRetHits, &err);
  env.note("%u lines retained, %u secondary hits%s", inserts, ret_hits, err ? " (PSLVERR)" : "");
  env.readback();
}

// Seeds pick the slice count, probe mode and policy
void test_sc_rand(Env& env) {
  ScMode mode;
  mode.slices_log2 = static_cast<int>((env.seed - 1) % 3);
  mode.parallel = ((env.seed - 1) / 3) % 2 != 0;
  mode.plru = ((env.seed - 1) / 6) % 2 != 0;
  sc_random(env, mode, false);
}

void test_sc_rand_stress(Env& env) {
  ScMode mode;
  mode.slices_log2 = static_cast<int>((env.seed + 1) % 3);
  mode.parallel = (env.seed % 2) != 0;
  mode.plru = (env.seed % 4) >= 2;
  sc_random(env, mode, true);
}

}  // namespace

static TestRegistrar reg_sc_one_slice("sc_one_slice", test_sc_one_slice);
static TestRegistrar reg_sc_rand("sc_rand", test_sc_rand);
static TestRegistrar reg_sc_rand_stress("sc_rand_stress", test_sc_rand_stress);
