// Set-cooperation tests at the top level

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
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

// Reset, enable and set the retention mode
bool sc_bring_up(Env& env, const ScMode& mode) {
  end_check_options().audit_required = mode.retain;
  if (!bring_up(env, true, mode.slices_log2)) return false;
  must_write(env, reg::kCtrl, ctrl_of(mode), "CTRL");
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

  // Take the counters as they are, so that each step is checked by its own increments
  void clear_counters() {
    for (int part = 0; part < 8; part++) {
      hits_[part] = env_.apb_read(cnt_hits(part));
      misses_[part] = env_.apb_read(cnt_misses(part));
    }
    inserts_ = env_.apb_read(reg::kCntRetInserts);
    ret_hits_ = env_.apb_read(reg::kCntRetHits);
  }

  void set_mask(int part, uint32_t mask) {
    must_write(env_, reg::kPartMask0 + 4 * part, mask, "PART_MASK");
    model.masks[part] = mask;
  }

  void set_sc_cfg(int alpha, int limit) {
    must_write(env_, reg::kScCfg, static_cast<uint32_t>(alpha) | (static_cast<uint32_t>(limit) << 8),
              "SC_CFG");
    model.alpha = alpha;
    model.limit = limit;
  }

  void set_retain(bool on) {
    mode_.retain = on;
    model.ret_en = on;
    must_write(env_, reg::kCtrl, ctrl_of(mode_), "CTRL");
  }

  void set_policy(bool plru) {
    mode_.plru = plru;
    model.plru = plru;
    must_write(env_, reg::kCtrl, ctrl_of(mode_), "CTRL");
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

  uint64_t counter_sum() const {
    uint64_t sum = inserts_ + ret_hits_;
    for (int part = 0; part < 8; part++) sum += hits_[part] + misses_[part];
    return sum;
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
    const uint32_t inserts = env_.apb_read(reg::kCntRetInserts, &err);
    any_err = any_err || err;
    const uint32_t ret_hits = env_.apb_read(reg::kCntRetHits, &err);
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
  const auto hot_lines = slice_set_lines(0, 0, hot, 24, 1);
  env.note("filling set %d and retaining its victims", hot);
  for (int i = 0; i < 22; i++) bench.step(hot_lines[i], 0, i % 5 == 2, "fill the hot set");
  for (int i = 0; i < 6; i++) bench.step(hot_lines[i], 0, i % 2 == 1, "re-read an early line");
  for (int i = 16; i < 22; i++) bench.step(hot_lines[i], 0, false, "home hit on a late line");

  // A two-way partition retains into the same ways of its destination
  env.note("two-way partition on a second hot set");
  bench.set_mask(1, 0x0018);
  const int second = 200;
  const auto second_lines = slice_set_lines(0, 0, second, 8, 1);
  for (int round = 0; round < 2; round++) {
    for (const uint64_t line : second_lines) bench.step(line, 1, round == 1, "two-way partition");
  }

  // Misses in the destinations raise their pressure and push new retentions elsewhere
  env.note("raising the pressure of the destinations");
  const int dest = bench.model.sct[hot][0].valid ? bench.model.sct[hot][0].dest : 0;
  const auto dest_lines = slice_set_lines(0, 0, dest, 8, 1);
  for (const uint64_t line : dest_lines) bench.step(line, 2, false, "miss in a destination");
  for (int i = 0; i < 8; i++) bench.step(hot_lines[(i * 5) % 24], 0, i % 3 == 0, "hot set again");

  // Random accesses over the hot sets and the destinations, with register changes between them
  env.note("random accesses");
  end_check_options().masks_stable = false;
  std::vector<uint64_t> pool(hot_lines.begin(), hot_lines.end());
  for (uint64_t line : second_lines) pool.push_back(line);
  for (uint64_t line : slice_set_lines(0, 0, 300, 20, 1)) pool.push_back(line);
  for (int set = 0; set < 4; set++) {
    for (uint64_t line : slice_set_lines(0, 0, set, 5, 40)) pool.push_back(line);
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

  // CNT_CLEAR zeroes the event counters once, and they count again from there
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  bench.clear_counters();
  if (bench.counter_sum() != 0) env.fault("event counters not zero after CNT_CLEAR");
  for (int i = 0; i < 6; i++) bench.step(pool[env.rng() % pool.size()], i % 3, false, "after CNT_CLEAR");
  env.readback();
}

// CNT_CLEAR written right after initialization, then the fill of a hot set against the model
void test_sc_clear_early(Env& env) {
  const ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  must_write(env, reg::kCntClear, 1, "CNT_CLEAR");
  const uint32_t sc_cfg = env.apb_read(reg::kScCfg);
  if (sc_cfg != (13u | (4u << 8))) {
    char buf[96];
    snprintf(buf, sizeof(buf), "SC_CFG reads %08x after CNT_CLEAR, expected its reset value", sc_cfg);
    env.fault(buf);
  }
  ScBench bench(env, mode);
  if (bench.counter_sum() != 0) env.fault("event counters not zero after CNT_CLEAR");
  env.run(200);
  const auto lines = slice_set_lines(0, 0, 100, 24, 1);
  for (int i = 0; i < 22; i++) bench.step(lines[i], 0, i % 5 == 2, "fill the hot set");
  for (int i = 0; i < 6; i++) bench.step(lines[i], 0, false, "re-read an early line");
  report_model(env, bench);
  if (!bench.ok()) return;
  env.readback();
}

// Random traffic with retention on: hot conflicting sets make sources, the rest destinations
void sc_random(Env& env, const ScMode& mode, bool stress) {
  if (!sc_bring_up(env, mode)) return;
  if (stress) stress_knobs(env);
  // Enough lines per set that every enabled slice overflows its hot sets
  const int slices = 1 << mode.slices_log2;
  TrafficShape shape;
  shape.lines = 160 * slices;
  shape.conflict_sets = 4;
  shape.random_part = true;
  shape.max_len = 7;
  push_random(env, 150, shape);
  shape.base = 0x200000;
  shape.lines = 96 * slices;
  shape.conflict_sets = 3;
  push_random(env, 100, shape);
  if (!env.drain()) return;

  // Cold lines now and then, and the hot sets again
  shape.base = 0x9000000;
  shape.lines = 4096;
  shape.conflict_sets = 0;
  push_random(env, 40, shape, 0x3);
  shape.base = 0;
  shape.lines = 160 * slices;
  shape.conflict_sets = 4;
  push_random(env, 150, shape);
  if (!env.drain()) return;
  env.note("%llu reads and %llu writes done, %llu memory reads and %llu memory writes",
           static_cast<unsigned long long>(env.reads_done),
           static_cast<unsigned long long>(env.writes_done),
           static_cast<unsigned long long>(env.ddr.reads),
           static_cast<unsigned long long>(env.ddr.writes));
  bool err = false;
  const uint32_t inserts = env.apb_read(reg::kCntRetInserts, &err);
  const uint32_t ret_hits = env.apb_read(reg::kCntRetHits, &err);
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


// Directed cases

// Line A of set `home` made dirty or clean, then pushed into a destination by line B, both
// through partition 1 on way 0
struct RetainedLine {
  uint64_t a = 0;
  uint64_t b = 0;
  int home = 0;
  int dest = -1;
};

bool retain_one(Env& env, ScBench& bench, int home, uint64_t first_tag, bool dirty,
                RetainedLine* out) {
  bench.set_mask(1, 0x0001);
  const auto lines = slice_set_lines(0, bench.slice(), home, 2, first_tag);
  out->a = lines[0];
  out->b = lines[1];
  out->home = home;
  bench.step(out->a, 1, dirty, "line A into its home set");
  const ScPrediction pred = bench.step(out->b, 1, false, "line B pushes A out");
  if (!bench.ok()) return false;
  if (!pred.retained || pred.victim_line != out->a) {
    env.fault("setup: the model did not retain line A: " + pred.describe());
    return false;
  }
  out->dest = pred.dest;
  return true;
}

// Push every line out of the given sets of one slice with retention off, way by way through
// a one-way spare partition, then restore the mode
void flush_sets(Env& env, const ScMode& mode, int slice, const std::vector<int>& sets) {
  ScMode off = mode;
  off.retain = false;
  must_write(env, reg::kCtrl, ctrl_of(off), "CTRL");
  for (int way = 0; way < kScWays && !env.hung; way++) {
    must_write(env, reg::kPartMask0 + 4 * 7, 1u << way, "PART_MASK7");
    for (int set : sets) {
      const uint64_t line = slice_set_lines(mode.slices_log2, slice, set, way + 1, 0x7000)[way];
      env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, 7);
    }
    env.drain();
  }
  must_write(env, reg::kPartMask0 + 4 * 7, 0xFFFF, "PART_MASK7");
  must_write(env, reg::kCtrl, ctrl_of(mode), "CTRL");
}

uint32_t read_counter(Env& env, uint16_t addr) { return env.apb_read(addr); }

void expect_counter(Env& env, uint16_t addr, uint32_t base, uint32_t step, const char* name) {
  bool err = false;
  const uint32_t got = env.apb_read(addr, &err);
  if (got - base == step && !err) return;
  char buf[128];
  snprintf(buf, sizeof(buf), "%s went up by %u%s, expected %u", name, got - base,
           err ? " (PSLVERR)" : "", step);
  env.fault(buf);
}

// DR2: two requests to a retained line one to three cycles apart, serial and parallel probes
void test_sc_dr2(Env& env) {
  int cases = 0;
  for (int parallel = 0; parallel < 2 && !env.hung; parallel++) {
    for (int gap = 1; gap <= 3 && !env.hung; gap++) {
      for (int kind = 0; kind < 5 && !env.hung; kind++) {
        ScMode mode;
        mode.parallel = parallel != 0;
        if (!sc_bring_up(env, mode)) return;
        ScBench bench(env, mode);
        env.run(100);
        RetainedLine r;
        if (!retain_one(env, bench, 120 + cases, 1, kind == 2, &r)) return;
        const uint32_t ret_hits = read_counter(env, reg::kCntRetHits);
        const uint32_t misses = read_counter(env, cnt_misses(1));
        const uint64_t before = env.ddr.line_reads[r.a];

        // Two reads, a read and a partial write, or a full-line write and a read
        const uint64_t addr = r.a * kLineBytes;
        if (kind >= 3) {
          env.write(0, addr, 3, 4, kBurstIncr, 1, 1, true);
        } else {
          env.read(0, addr, 3, 4, kBurstIncr, 1, 1);
        }
        env.run(gap);
        if (kind == 1) {
          env.write(1, addr + 16, 0, 4, kBurstIncr, 2, 1, false);
        } else if (kind == 4) {
          env.write(1, addr, 3, 4, kBurstIncr, 2, 1, true);
        } else {
          env.read(1, addr, 3, 4, kBurstIncr, 2, 1);
        }
        if (!env.drain()) return;
        const int reads = env.ddr.line_reads[r.a] - static_cast<int>(before);
        // In parallel mode each home miss issues its own read, discarded on the probe hit
        const int allowed = parallel ? 2 : 0;
        static const char* const kKinds[] = {"two reads", "read and partial write",
                                             "two reads of a dirty line", "full write and read",
                                             "two full writes"};
        env.note("%s probes, gap %d, %s: %d memory reads of A", parallel ? "parallel" : "serial",
                 gap, kKinds[kind], reads);
        if (reads > allowed) {
          char buf[160];
          snprintf(buf, sizeof(buf),
                   "%s probes, requests %d cycles apart: %d memory reads of the retained line, at "
                   "most %d expected (DR2)",
                   parallel ? "parallel" : "serial", gap, reads, allowed);
          env.fault(buf);
        }
        expect_counter(env, reg::kCntRetHits, ret_hits, 2, "CNT_RET_HITS after two requests to a retained line");
        expect_counter(env, cnt_misses(1), misses, 2, "CNT_MISSES1 after two requests to a retained line");
        if (backdoor_present()) audit_invariants(env, "after the two requests");
        env.readback();
        cases++;
      }
    }
  }
}

// DR3 and fill_wait: a dirty retained copy evicted while a request for it probes
// The offsets count from the memory latency after the destination's miss. The fill reaches
// the slice through the memory port's queue and the slice's capture flop, so the eviction
// lands about 12 cycles after the latency; the sweep is centred there.
void forward_sweep(Env& env, bool parallel, int lat_min, int lat_max, int from, int to) {
  int forwarded = 0;
  int cases = 0;
  for (int offset = from; offset <= to && !env.hung; offset++) {
    ScMode mode;
    mode.parallel = parallel;
    if (!sc_bring_up(env, mode)) return;
    ScBench bench(env, mode);
    env.run(100);
    RetainedLine r;
    if (!retain_one(env, bench, 140, 1 + offset - from, true, &r)) return;

    // A miss in the destination evicts A while the read of A probes
    env.ddr.knobs.lat_min = lat_min;
    env.ddr.knobs.lat_max = lat_max;
    const uint64_t c = slice_set_lines(0, 0, r.dest, 1, 0x300 + offset - from)[0];
    const size_t log_from = env.ddr.write_log.size();
    env.read(2, c * kLineBytes, 3, 4, kBurstIncr, 3, 1);
    env.run(lat_min + offset);
    auto rd = env.read(0, r.a * kLineBytes, 3, 4, kBurstIncr, 1, 1);
    if (!env.drain()) return;
    const bool written = writes_of(env, r.a, log_from) > 0;
    if (!written) forwarded++;
    cases++;

    // A reaches memory with its dirty data once it leaves the cache
    flush_sets(env, mode, 0, {r.home, r.dest, 0, 1, 2, 3, 4, 5, 6, 7});
    dram_check_now(env, {r.a, r.b, c}, "after the sets were flushed");
    if (backdoor_present()) audit_invariants(env, "after the flush");
  }
  env.note("%d of %d offsets evicted A while its read was in flight (no write-back of A)",
           forwarded, cases);
  if (forwarded == 0 && !env.hung) {
    env.fault("no offset evicted the retained line while its read probed: the test lost its aim");
  }
}

void test_sc_dr3(Env& env) {
  forward_sweep(env, false, 200, 200, 2, 18);
  forward_sweep(env, true, 200, 200, 2, 18);
}

// The memory read of A answered long after the forwarded victim
void test_sc_fill_wait(Env& env) { forward_sweep(env, true, 400, 400, 2, 18); }

// DR11: a retention insert displaces a retained line of its own source
void test_sc_dr11(Env& env) {
  const ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(100);
  RetainedLine r;
  if (!retain_one(env, bench, 150, 1, true, &r)) return;
  const uint64_t c = slice_set_lines(0, 0, r.home, 1, 0x40)[0];
  const ScPrediction pred = bench.step(c, 1, false, "line C pushes B into A's way");
  if (bench.ok() && (!pred.retained || !pred.displaced_valid || pred.displaced_line != r.a)) {
    env.fault("the model did not displace A by B's retention: " + pred.describe());
  }
  const ScPrediction again = bench.step(r.a, 1, false, "line A misses and is fetched");
  if (bench.ok() && again.outcome != ScOutcome::kMiss) {
    env.fault("the model still finds A: " + again.describe());
  }
  for (int i = 0; i < 6; i++) bench.step(i % 2 ? r.b : c, 1, i % 3 == 0, "lines of the set again");
  report_model(env, bench);
  if (!bench.ok()) return;
  env.readback();
}

// A retained line displaces a dirty retained line of a third set
void test_sc_third_set(Env& env) {
  const ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(100);
  RetainedLine r;
  if (!retain_one(env, bench, 160, 1, true, &r)) return;

  // Misses in a second hot set until one of its victims lands on A
  const auto others = slice_set_lines(0, 0, 170, 20, 1);
  bool displaced = false;
  for (size_t i = 0; i < others.size() && bench.ok() && !displaced; i++) {
    const ScPrediction pred = bench.step(others[i], 1, false, "miss in the second hot set");
    displaced = pred.retained && pred.displaced_valid && pred.displaced_line == r.a;
    if (displaced) {
      env.note("set %d retained a line in set %d over A, which was %s", 170, pred.dest,
               pred.displaced_dirty ? "dirty" : "clean");
    }
  }
  if (bench.ok() && !displaced) env.fault("the model never displaced A: the test lost its aim");
  bench.step(r.a, 1, false, "line A misses and is fetched");
  report_model(env, bench);
  if (!bench.ok()) return;
  env.readback();
}

// DR13: the limit lowered to zero stops new retentions while old pointers drain
void test_sc_limit_drain(Env& env) {
  const ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(100);
  const int hot = 180;
  const auto hot_lines = slice_set_lines(0, 0, hot, 30, 1);
  for (int i = 0; i < 22; i++) bench.step(hot_lines[i], 0, i % 3 == 0, "fill the hot set");
  const int retained = bench.retentions;

  // No retention with the limit at zero, and old copies still hit
  bench.set_sc_cfg(13, 0);
  for (int i = 22; i < 30; i++) bench.step(hot_lines[i], 0, false, "miss with the limit at 0");
  if (bench.retentions != retained) env.fault("the model retained with the limit at 0");
  for (int i = 0; i < 4; i++) bench.step(hot_lines[i], 0, false, "old retained copy");

  // Misses in the destination drain its pointer to zero
  const int dest = bench.model.sct[hot][0].dest;
  const auto dest_lines = slice_set_lines(0, 0, dest, 40, 0x50);
  for (const uint64_t line : dest_lines) bench.step(line, 2, false, "miss in the destination");
  int live = 0;
  for (int j = 0; j < kScSlots; j++) live += bench.model.sct[hot][j].valid ? 1 : 0;
  env.note("%d pointers of set %d left after the destination's misses", live, hot);
  bench.set_sc_cfg(13, 4);
  for (int i = 0; i < 6; i++) bench.step(hot_lines[i], 0, false, "limit back at 4");
  report_model(env, bench);
  if (!bench.ok()) return;
  env.readback();
}

// DR14: sixteen lines of one source in a destination and two more in the retention queue
void test_sc_dest_full(Env& env) {
  ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(100);
  const int hot = 190;
  const auto hot_lines = slice_set_lines(0, 0, hot, 36, 1);
  for (int i = 0; i < 32; i++) bench.step(hot_lines[i], 0, i % 2 == 0, "fill the hot set");
  const int dest = bench.model.sct[hot][0].dest;
  env.note("slot 0 of set %d points to set %d with count %d", hot, dest,
           bench.model.sct[hot][0].count);
  if (bench.model.sct[hot][0].count != 16) {
    env.fault("setup: the model does not hold 16 lines of the source in one destination");
  }
  if (!bench.ok()) return;

  // Two misses together: both victims go through the retention queue to the full destination
  const uint32_t inserts = read_counter(env, reg::kCntRetInserts);
  env.read(0, hot_lines[32] * kLineBytes, 3, 4, kBurstIncr, 1, 0);
  env.read(1, hot_lines[33] * kLineBytes, 3, 4, kBurstIncr, 1, 0);
  if (!env.drain()) return;
  expect_counter(env, reg::kCntRetInserts, inserts, 2, "CNT_RET_INSERTS after the two queued retentions");
  if (!backdoor_present()) {
    env.fault("audit not available: the count of 18 is seen only through the backdoor");
    return;
  }
  audit_invariants(env, "after the two queued retentions");
  const AuditRow row = audit_sct(0, hot);
  env.note("slot 0 now points to set %u with count %u", row[0].dest, row[0].count);
  if (!row[0].valid || row[0].count != 16) env.fault("pointer count is not 16 after 18 retentions");
  env.readback();
}

// A pointer's count reaches zero in the cycle a new retention picks its destination
void test_sc_count_zero(Env& env) {
  int cases = 0;
  for (int offset = -6; offset <= 6 && !env.hung; offset++) {
    ScMode mode;
    if (!sc_bring_up(env, mode)) return;
    ScBench bench(env, mode);
    env.run(100);

    // Raise the home pressure with retention off, so one miss leaves the destination low
    const int home = 210;
    const auto lines = slice_set_lines(0, 0, home, 8, 1 + cases);
    bench.set_mask(1, 0x0003);
    bench.set_mask(2, 0x0001);
    bench.set_retain(false);
    for (int i = 0; i < 6; i++) bench.step(lines[i], 1, false, "raise the home pressure");
    bench.set_retain(true);
    const ScPrediction pred = bench.step(lines[6], 1, false, "retain one line");
    if (!bench.ok()) return;
    if (!pred.retained || pred.dest_way != 0) {
      env.fault("setup: the model did not retain into way 0: " + pred.describe());
      return;
    }
    const uint32_t inserts = read_counter(env, reg::kCntRetInserts);

    // The destination's own miss evicts the retained line while a home miss retains another
    const uint64_t c = slice_set_lines(0, 0, pred.dest, 1, 0x500 + cases)[0];
    const uint64_t e = lines[7];
    const uint64_t first = offset < 0 ? e : c;
    const uint64_t second = offset < 0 ? c : e;
    env.read(2, first * kLineBytes, 3, 4, kBurstIncr, 3, first == c ? 2 : 1);
    env.run(static_cast<uint64_t>(std::abs(offset)));
    env.read(0, second * kLineBytes, 3, 4, kBurstIncr, 1, second == c ? 2 : 1);
    if (!env.drain()) return;
    expect_counter(env, reg::kCntRetInserts, inserts, 1, "CNT_RET_INSERTS after the race");
    if (backdoor_present()) {
      audit_invariants(env, "after the race");
      const AuditRow row = audit_sct(0, home);
      int live = 0;
      for (const AuditSlot& slot : row) live += slot.valid ? static_cast<int>(slot.count) : 0;
      if (live != 1) {
        char buf[128];
        snprintf(buf, sizeof(buf), "offset %d: set %d counts %d retained lines, expected 1",
                 offset, home, live);
        env.fault(buf);
      }
    }
    env.readback();
    cases++;
  }
}

// na_probe: a no-allocate write to part of a retained line updates the copy in place, with
// the cache disabled or as a stash payload write
void test_sc_na_probe(Env& env) {
  for (int variant = 0; variant < 3 && !env.hung; variant++) {
    ScMode mode;
    mode.parallel = variant == 1;
    if (!sc_bring_up(env, mode)) return;
    ScBench bench(env, mode);
    env.run(100);
    RetainedLine r;
    if (!retain_one(env, bench, 220, 1 + variant, variant == 1, &r)) return;
    const uint64_t addr = r.a * kLineBytes;
    const size_t log_from = env.ddr.write_log.size();
    if (variant < 2) {
      must_write(env, reg::kCtrl, ctrl_of(mode, false), "CTRL");
      auto wr = env.write(0, addr + 20, 1, 3, kBurstIncr, 1, 1, true);
      if (!env.wait_done(wr) || !env.drain()) return;
      env.read(1, addr, 3, 4, kBurstIncr, 2, 1);
      if (!env.drain()) return;
      must_write(env, reg::kCtrl, ctrl_of(mode), "CTRL");
    } else {
      // Radio 0's window of one 2 KiB buffer with one header line: the line is payload
      const uint64_t base = addr & ~0x7FFULL;
      must_write(env, 0x080, static_cast<uint32_t>(base), "STASH0_BASE_LO");
      must_write(env, 0x084, static_cast<uint32_t>(base >> 32), "STASH0_BASE_HI");
      must_write(env, 0x088, (1u << 4) | (1u << 16) | (2u << 28) | (1u << 31), "STASH0_CFG");
      auto wr = env.write(1, addr + 20, 1, 3, kBurstIncr, 1, 1 | 8, true);
      if (!env.wait_done(wr) || !env.drain()) return;
    }
    env.note("%s write to the retained line: %d memory writes of it",
             variant < 2 ? "disabled-cache" : "stash payload", writes_of(env, r.a, log_from));
    env.read(1, addr, 3, 4, kBurstIncr, 2, 1);
    if (!env.drain()) return;
    if (backdoor_present()) audit_invariants(env, "after the no-allocate write");
    flush_sets(env, mode, 0, {r.home, r.dest});
    dram_check_now(env, {r.a}, "after the sets were flushed");
  }
}

// probe_held: a partial write to a retained line while a retention insert displaces it
void test_sc_probe_held(Env& env) {
  int cases = 0;
  for (int parallel = 0; parallel < 2 && !env.hung; parallel++) {
    for (int offset = -4; offset <= 10 && !env.hung; offset++) {
      ScMode mode;
      mode.parallel = parallel != 0;
      if (!sc_bring_up(env, mode)) return;
      ScBench bench(env, mode);
      env.run(100);
      RetainedLine r;
      if (!retain_one(env, bench, 230, 1 + cases, true, &r)) return;

      // C pushes B into A's way while a write to A probes
      const uint64_t c = slice_set_lines(0, 0, r.home, 1, 0x700 + cases)[0];
      env.read(2, c * kLineBytes, 3, 4, kBurstIncr, 3, 1);
      env.run(static_cast<uint64_t>(kModelLatency + offset));
      env.write(0, r.a * kLineBytes + 36, 2, 2, kBurstIncr, 1, 1, true);
      if (!env.drain()) return;
      env.read(1, r.a * kLineBytes, 3, 4, kBurstIncr, 2, 1);
      if (!env.drain()) return;
      if (backdoor_present()) audit_invariants(env, "after the write");
      flush_sets(env, mode, 0, {r.home, r.dest, 0, 1, 2, 3, 4, 5, 6, 7});
      dram_check_now(env, {r.a, r.b, c}, "after the sets were flushed");
      cases++;
    }
  }
}

// A mask shrinks to one way with 32 misses of its partition pending, retention on
void test_sc_mask_shrink(Env& env) {
  ScMode mode;
  mode.parallel = env.seed % 2 == 0;
  if (!sc_bring_up(env, mode)) return;
  end_check_options().masks_stable = false;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  const int hot = 240;
  const auto lines = slice_set_lines(0, 0, hot, 64, 1);
  const uint8_t part = 3;

  // Make the set a source first
  for (int i = 0; i < 20; i++) env.read(0, lines[i] * kLineBytes, 3, 4, kBurstIncr, 1, part);
  if (!env.drain()) return;
  env.run(200);
  for (int i = 20; i < 52; i++) {
    env.read(i % 2, lines[i] * kLineBytes, 3, 4, kBurstIncr, i % 8, part);
  }
  const uint64_t start = env.cycle;
  const uint64_t before = env.ddr.reads;
  while (env.ddr.reads - before < 32 && env.cycle - start < 3000 && !env.hung) env.step();
  env.note("%llu misses pending", static_cast<unsigned long long>(env.ddr.reads - before));
  must_write(env, reg::kPartMask0 + 4 * part, 1u << 9, "PART_MASK3");
  if (!env.drain()) return;
  bool err = false;
  env.note("%u lines retained", env.apb_read(reg::kCntRetInserts, &err));
  for (int i = 0; i < 52; i++) env.read(2, lines[i] * kLineBytes, 3, 4, kBurstIncr, 1, part);
  if (!env.drain()) return;
  env.readback();
}

// SCT_LIMIT and ALPHA rewritten under random traffic
void test_sc_cfg_traffic(Env& env) {
  ScMode mode;
  mode.slices_log2 = static_cast<int>(env.seed % 3);
  mode.parallel = env.seed % 2 == 0;
  if (!sc_bring_up(env, mode)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 200;
  TrafficShape shape;
  shape.lines = 128 << mode.slices_log2;
  shape.conflict_sets = 3;
  shape.random_part = true;
  shape.max_len = 7;
  push_random(env, 200, shape);
  int writes = 0;
  while (!env.hung && any_port_busy(env)) {
    env.run(50 + env.rng() % 200);
    const uint32_t alpha = static_cast<uint32_t>(env.rng() % 64);
    const uint32_t limit = static_cast<uint32_t>(env.rng() % 5);
    must_write(env, reg::kScCfg, alpha | (limit << 8), "SC_CFG");
    writes++;
  }
  env.note("%d SC_CFG writes under traffic", writes);
  if (!env.drain()) return;
  env.readback();
}

// Reset in the middle of retention traffic: the slices come back empty, with no pointer and no
// pressure, and retain again
void test_sc_reset_traffic(Env& env) {
  ScMode mode;
  mode.slices_log2 = static_cast<int>(env.seed % 3);
  mode.parallel = env.seed % 2 == 0;
  if (!sc_bring_up(env, mode)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 128 << mode.slices_log2;
  shape.conflict_sets = 3;
  shape.random_part = true;
  shape.max_len = 7;
  push_random(env, 150, shape);
  env.run(4000 + env.rng() % 4000);
  env.note("reset with retention traffic in flight");
  env.reset(5);
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  if (!env.wait_init()) return;
  if (backdoor_present()) {
    int pressed = 0;
    for (int slice = 0; slice < 4; slice++) {
      for (int set = 0; set < kScSets; set++) pressed += audit_pressure(slice, set) != 0;
    }
    if (pressed) env.fault("pressure counters not zero after reset");
    audit_invariants(env, "after the reset");
  }
  if (!sc_bring_up(env, mode)) return;
  push_random(env, 100, shape);
  if (!env.drain()) return;
  bool err = false;
  env.note("%u lines retained after the reset", env.apb_read(reg::kCntRetInserts, &err));
  env.readback();
}

// Error injection into the next data row written in slice 0
void arm_double_error(Env& env) {
  must_write(env, reg::kErrInjBits, 0u | (1u << 16), "ERR_INJ_BITS");
  must_write(env, reg::kErrInj, 1u | (1u << 4), "ERR_INJ");
}

// Reads of each 16-byte beat of a line; beat 0 holds the poisoned word
void read_beats(Env& env, uint64_t line, uint8_t part, const char* what) {
  for (int beat = 0; beat < 4; beat++) {
    auto rd = env.read(0, line * kLineBytes + 16 * beat, 0, 4, kBurstIncr, 1, part);
    if (beat == 0) rd->expect_resp = kRespSlverr;
    if (!env.wait_done(rd)) return;
  }
  env.note("%s: beats of line %09llx read", what, static_cast<unsigned long long>(line));
}

// Watch the manager port for the write-back of a line and report its AWUSER
bool run_until_written(Env& env, uint64_t line, bool* poison, uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !env.hung; i++) {
    env.step();
    const MgrPins& m = env.pins.m;
    if (m.awvalid && m.awready && line_of(m.awaddr) == line) {
      *poison = m.awuser;
      return true;
    }
  }
  return false;
}

// DR9 and the double-bit corner: a poisoned dirty line retained, and a dirty retained line
// poisoned in place; both stay poisoned and leave with AWUSER[0]
void test_sc_poison(Env& env) {
  for (int variant = 0; variant < 2 && !env.hung; variant++) {
    ScMode mode;
    if (!sc_bring_up(env, mode)) return;
    ScBench bench(env, mode);
    env.run(100);
    bench.set_mask(1, 0x0001);
    const auto lines = slice_set_lines(0, 0, 250, 2, 1 + variant);
    const uint64_t a = lines[0];
    const uint64_t b = lines[1];
    bench.step(a, 1, true, "line A written");
    if (variant == 0) {
      // Poison A at home with a partial write hit, then retain it
      arm_double_error(env);
      bench.step(a, 1, true, "partial write hit poisons A");
    }
    const ScPrediction pred = bench.step(b, 1, false, "line B pushes A out");
    if (!pred.retained) {
      env.fault("setup: the model did not retain A: " + pred.describe());
      return;
    }
    if (variant == 1) {
      // Poison the retained copy with a partial write into it
      arm_double_error(env);
      bench.step(a, 1, true, "partial write into the retained copy poisons it");
    }
    if ((env.apb_read(reg::kErrInj) & 1) != 0) env.fault("ERR_INJ.ARM still set after the row write");
    read_beats(env, a, 1, "A retained");
    const uint32_t status = env.apb_read(reg::kErrStatus);
    if ((status & 1) == 0 || ((status >> 2) & 7) != 0) {
      char buf[96];
      snprintf(buf, sizeof(buf), "ERR_STATUS reads %08x, expected VALID and KIND 0", status);
      env.fault(buf);
    }
    if ((env.apb_read(reg::kIrqStatus) & 1) == 0) env.fault("IRQ_STATUS.ERR clear after the error");

    // A miss in the destination evicts the poisoned copy
    const uint64_t c = slice_set_lines(0, 0, pred.dest, 1, 0x900)[0];
    env.read(2, c * kLineBytes, 3, 4, kBurstIncr, 3, 1);
    bool poison = false;
    if (!run_until_written(env, a, &poison, 5000)) {
      env.fault("the poisoned retained line was never written back");
    } else if (!poison) {
      env.fault("the poisoned retained line was written back without AWUSER[0]");
    }
    if (!env.drain()) return;
    // The DDR model takes any AWUSER as unexpected; this one was checked above
    for (size_t i = 0; i < env.ddr.faults.size(); i++) {
      if (env.ddr.faults[i].find("AWUSER poison set") != std::string::npos) {
        env.ddr.faults.erase(env.ddr.faults.begin() + static_cast<long>(i));
        break;
      }
    }
    if (backdoor_present()) audit_invariants(env, "after the poisoned line left");
    must_write(env, reg::kErrStatus, 3, "ERR_STATUS");
    must_write(env, reg::kIrqStatus, 1, "IRQ_STATUS");
  }
}


// Targets with four slices and retention on

// Miss and secondary-hit latency through 0 to 4 serial probes, in slice 0
void test_sc_perf_probe(Env& env) {
  ScMode mode;
  mode.slices_log2 = 2;
  mode.retain = false;
  if (!sc_bring_up(env, mode)) return;
  end_check_options().audit_required = true;
  ScBench bench(env, mode);
  env.run(100);
  bench.set_mask(1, 0x0001);
  const int home = 260;
  const auto home_lines = slice_set_lines(2, 0, home, 40, 1);
  size_t next = 0;

  // Saturate the home pressure with retention off, then turn it on
  for (int i = 0; i < 16; i++) bench.step(home_lines[next++], 1, false, "raise the home pressure");
  mode.retain = true;
  bench.model.ret_en = true;
  must_write(env, reg::kCtrl, ctrl_of(mode), "CTRL");

  // Each miss adds a pointer; a destination is then pressed out of the low sets
  std::array<uint64_t, 5> miss_latency{};
  std::array<uint64_t, 5> hit_latency{};
  std::array<uint64_t, 4> held{};
  for (int k = 0; k <= 4 && bench.ok(); k++) {
    const ScPrediction pred = bench.step(home_lines[next++], 1, false, "miss with k pointers");
    if (pred.outcome != ScOutcome::kMiss || pred.probes != k) {
      env.fault("setup: the model did not miss through the planned probes: " + pred.describe());
      return;
    }
    miss_latency[k] = bench.latency;
    if (k == 4) break;
    if (!pred.retained || pred.slot != k) {
      env.fault("setup: the model did not open the next pointer: " + pred.describe());
      return;
    }
    held[k] = pred.victim_line;
    const auto dest_lines = slice_set_lines(2, 0, pred.dest, 8, 0x80);
    for (size_t i = 0; i < dest_lines.size() && bench.model.is_destination(pred.dest); i++) {
      bench.step(dest_lines[i], 2, false, "press the destination");
      bench.model.sweep();
    }
  }

  // Secondary hits through k probes
  for (int k = 1; k <= 4 && bench.ok(); k++) {
    const ScPrediction pred = bench.step(held[k - 1], 1, false, "secondary hit");
    if (pred.outcome != ScOutcome::kSecondaryHit || pred.probes != k) {
      env.fault("setup: the model did not hit after the planned probes: " + pred.describe());
      return;
    }
    hit_latency[k] = bench.latency;
  }
  if (!bench.ok()) return;
  for (int k = 0; k <= 4; k++) {
    printf("MEASURE serial probes: miss through %d probes %llu cycles, %+lld over none "
           "(target at most %+d)\n",
           k, static_cast<unsigned long long>(miss_latency[k]),
           static_cast<long long>(miss_latency[k]) - static_cast<long long>(miss_latency[0]), 3 * k);
    if (miss_latency[k] > miss_latency[0] + 3 * static_cast<uint64_t>(k)) {
      env.fault("a serial probe adds more than 3 cycles to a miss");
    }
  }
  for (int k = 1; k <= 4; k++) {
    printf("MEASURE secondary hit through %d probes: %llu cycles\n", k,
           static_cast<unsigned long long>(hit_latency[k]));
    if (k > 1 && hit_latency[k] > hit_latency[k - 1] + 3) {
      env.fault("a serial probe adds more than 3 cycles to a secondary hit");
    }
  }
  fflush(stdout);
}

void test_sc_perf_hit_latency(Env& env) {
  ScMode mode;
  mode.slices_log2 = 2;
  if (!sc_bring_up(env, mode)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 16; i++) lines.push_back(0x7000 + i * 3);
  warm(env, 0, lines);
  uint64_t worst = 0;
  uint64_t total = 0;
  for (uint64_t line : lines) {
    env.run(80);
    auto rd = env.read(0, line * kLineBytes, 3, 4, kBurstIncr, 1);
    if (!env.wait_done(rd)) return;
    const uint64_t latency = rd->t_first - rd->t_accept;
    worst = std::max(worst, latency);
    total += latency;
  }
  printf("MEASURE retention on: read hit latency worst %llu cycles, mean %.1f (target at most 16)\n",
         static_cast<unsigned long long>(worst), static_cast<double>(total) / lines.size());
  fflush(stdout);
  if (worst > 16) env.fault("read hit latency above 16 cycles with retention on");
}

void test_sc_perf_hit_bandwidth(Env& env) {
  ScMode mode;
  mode.slices_log2 = 2;
  if (!sc_bring_up(env, mode)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 2048; i++) lines.push_back(0x60000 + i);
  warm(env, 0, lines);
  for (int i = 0; i < 1600; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      env.read(p, lines[env.rng() % lines.size()] * kLineBytes, 3, 4, kBurstIncr);
    }
  }
  env.run(500);
  std::vector<uint64_t> start;
  for (auto& bfm : env.port) start.push_back(bfm->r_beats());
  const uint64_t window = 4000;
  env.run(window);
  double worst = 1.0;
  for (int p = 0; p < kNumPorts; p++) {
    worst = std::min(worst, static_cast<double>(env.port[p]->r_beats() - start[p]) / window);
  }
  printf("MEASURE retention on: five-port read hits, worst port %.1f%% of R beats (target at "
         "least 90%%)\n",
         100.0 * worst);
  fflush(stdout);
  if (worst < 0.90) env.fault("read hit bandwidth below 90% on a port with retention on");
  env.drain();
}

void test_sc_perf_miss_stream(Env& env) {
  ScMode mode;
  mode.slices_log2 = 2;
  mode.parallel = env.seed % 2 == 0;
  if (!sc_bring_up(env, mode)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 150;
  for (int i = 0; i < 160; i++) {
    for (int p = 0; p < 2; p++) {
      const uint64_t base = 0x4000000ULL * (p + 1);
      env.read(p, base + static_cast<uint64_t>(i) * 1024, 63, 4, kBurstIncr, i % 4);
    }
  }
  env.run(1500);
  const uint64_t start = env.ddr.r_busy;
  const uint64_t window = 6000;
  env.run(window);
  const double busy = static_cast<double>(env.ddr.r_busy - start) / window;
  printf("MEASURE retention on, %s probes: streaming misses at 150-cycle latency keep memory R "
         "busy %.1f%% (target at least 85%%)\n",
         mode.parallel ? "parallel" : "serial", 100.0 * busy);
  fflush(stdout);
  if (busy < 0.85) env.fault("memory read channel below 85% busy with retention on");
  env.drain();
}

// Generator parameters of the skewed ring-buffer trace
struct RingTrace {
  int slices_log2 = 2;
  int hot_sets = 8;
  int ring_lines = 20;
  int cold_pct = 20;
  int write_pct = 10;
  int accesses = 3000;
  int latency = 100;
  uint64_t seed = 1;
  uint64_t cold_base = 0x10000000;
  int cold_lines = 65536;
};

bool load_trace(Env& env, const char* path, RingTrace* trace) {
  std::ifstream file(path);
  if (!file) {
    env.fault(std::string("trace parameters not found at ") + path);
    return false;
  }
  std::map<std::string, uint64_t> values;
  std::string text;
  while (std::getline(file, text)) {
    if (text.empty() || text[0] == '#') continue;
    std::istringstream words(text);
    std::string key;
    std::string number;
    char* end = nullptr;
    if (!(words >> key >> number)) {
      env.fault("unreadable trace line: " + text);
      return false;
    }
    values[key] = strtoull(number.c_str(), &end, 0);
    if (*end != '\0') {
      env.fault("unreadable trace value: " + text);
      return false;
    }
  }
  const char* const keys[] = {"slices_log2", "hot_sets",  "ring_lines", "cold_pct", "write_pct",
                              "accesses",    "latency",   "seed",       "cold_base", "cold_lines"};
  for (const char* key : keys) {
    if (!values.count(key)) {
      env.fault(std::string("trace parameter missing: ") + key);
      return false;
    }
  }
  trace->slices_log2 = static_cast<int>(values["slices_log2"]);
  trace->hot_sets = static_cast<int>(values["hot_sets"]);
  trace->ring_lines = static_cast<int>(values["ring_lines"]);
  trace->cold_pct = static_cast<int>(values["cold_pct"]);
  trace->write_pct = static_cast<int>(values["write_pct"]);
  trace->accesses = static_cast<int>(values["accesses"]);
  trace->latency = static_cast<int>(values["latency"]);
  trace->seed = values["seed"];
  trace->cold_base = values["cold_base"];
  trace->cold_lines = static_cast<int>(values["cold_lines"]);
  return true;
}

// Hot (slice, set) pairs each cycle through a ring of more lines than ways; the rest is cold
std::vector<std::pair<uint64_t, bool>> make_trace(const RingTrace& trace) {
  std::mt19937_64 rng(trace.seed);
  const int slices = 1 << trace.slices_log2;
  std::vector<std::vector<uint64_t>> rings;
  for (int h = 0; h < trace.hot_sets; h++) {
    const int set = 64 + 37 * h;
    rings.push_back(slice_set_lines(trace.slices_log2, h % slices, set, trace.ring_lines, 0x100));
  }
  std::vector<size_t> cursor(rings.size(), 0);
  std::vector<std::pair<uint64_t, bool>> out;
  for (int i = 0; i < trace.accesses; i++) {
    const bool write = static_cast<int>(rng() % 100) < trace.write_pct;
    if (static_cast<int>(rng() % 100) < trace.cold_pct) {
      out.emplace_back(trace.cold_base / kLineBytes + rng() % trace.cold_lines, write);
      continue;
    }
    const size_t h = rng() % rings.size();
    out.emplace_back(rings[h][cursor[h]], write);
    cursor[h] = (cursor[h] + 1) % rings[h].size();
  }
  return out;
}

// Miss count of the ring-buffer trace with retention off and on; a report, not a target
void test_sc_ring_trace(Env& env) {
  RingTrace trace;
  if (!load_trace(env, "dv/tests/cases/sc_ring_trace.txt", &trace)) return;
  const auto accesses = make_trace(trace);
  std::array<uint64_t, 2> misses{};
  for (int on = 0; on < 2 && !env.hung; on++) {
    ScMode mode;
    mode.slices_log2 = trace.slices_log2;
    mode.retain = on != 0;
    if (!sc_bring_up(env, mode)) return;
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = trace.latency;
    env.run(100);
    const uint64_t before = env.ddr.reads;
    for (size_t i = 0; i < accesses.size() && !env.hung; i++) {
      const uint64_t addr = accesses[i].first * kLineBytes;
      TxnPtr t = accesses[i].second ? env.write(0, addr, 3, 4, kBurstIncr, 1, 0, false)
                                    : env.read(0, addr, 3, 4, kBurstIncr, 1, 0);
      if (!env.wait_done(t)) return;
      if (i % 1000 == 999) env.note("retention %s: %zu accesses done", on ? "on" : "off", i + 1);
    }
    if (!env.drain()) return;
    misses[on] = env.ddr.reads - before;
    bool err = false;
    const uint32_t inserts = env.apb_read(reg::kCntRetInserts, &err);
    const uint32_t ret_hits = env.apb_read(reg::kCntRetHits, &err);
    printf("MEASURE ring-buffer trace, retention %s: %llu misses of %zu accesses (%u lines "
           "retained, %u secondary hits)\n",
           on ? "on" : "off", static_cast<unsigned long long>(misses[on]), accesses.size(),
           inserts, ret_hits);
    fflush(stdout);
    if (on) {
      printf("MEASURE ring-buffer trace: retention removes %.1f%% of the misses\n",
             misses[0] ? 100.0 * (static_cast<double>(misses[0]) - misses[1]) / misses[0] : 0.0);
      fflush(stdout);
    }
  }
}

}  // namespace

// Clean-and-invalidate by an address range that covers only retained lines: the walk must
// reach the destination sets through the SCT and remove the dirty retained copies
void test_sc_range_maint(Env& env) {
  ScMode mode = mode_from_seed(env.seed);
  if (!sc_bring_up(env, mode)) return;
  ScBench bench(env, mode);
  env.run(100);
  RetainedLine retained;
  if (!retain_one(env, bench, 150, 1, true, &retained)) return;
  report_model(env, bench);
  if (!bench.ok()) return;

  // Range of two lines: A, retained elsewhere, and the next line, which is not cached
  const size_t writes_before = env.ddr.write_log.size();
  const uint64_t start = retained.a * kLineBytes;
  const uint64_t last = start + 2 * kLineBytes - 1;
  must_write(env, reg::kMaintStartLo, static_cast<uint32_t>(start), "MAINT_START_LO");
  must_write(env, reg::kMaintStartHi, static_cast<uint32_t>(start >> 32), "MAINT_START_HI");
  must_write(env, reg::kMaintEndLo, static_cast<uint32_t>(last), "MAINT_END_LO");
  must_write(env, reg::kMaintEndHi, static_cast<uint32_t>(last >> 32), "MAINT_END_HI");
  must_write(env, reg::kMaintCmd, 3u | reg::kMaintStart, "MAINT_CMD clean-and-invalidate by range");
  const uint64_t begin = env.cycle;
  while (!env.hung && (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) == 0) {
    env.run(20);
    if (env.cycle - begin > 200000) {
      env.fault("no MAINT_DONE after a range clean-and-invalidate");
      return;
    }
  }
  must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS clear MAINT_DONE");
  env.note("range clean-and-invalidate done in %llu cycles",
           static_cast<unsigned long long>(env.cycle - begin));

  // The dirty retained line was written back once and left its destination
  const int writes = writes_of(env, retained.a, writes_before);
  if (writes != 1) {
    char buf[128];
    snprintf(buf, sizeof(buf), "retained line %09llx written back %d times by the range command",
             static_cast<unsigned long long>(retained.a), writes);
    env.fault(buf);
  }
  dram_check_now(env, {retained.a}, "range clean-and-invalidate");
  if (!audit_available || !audit_available()) {
    env.fault("the backdoor is needed to check the destination set");
    return;
  }
  for (int way = 0; way < kScWays; way++) {
    const AuditTag entry = audit_tag(0, retained.dest, way);
    if (entry.valid && entry.retained && entry.src_set == static_cast<uint32_t>(retained.home) &&
        entry.tag == static_cast<uint32_t>(retained.a >> 9)) {
      env.fault("the retained line in the range is still valid after the command");
    }
  }
  env.readback();
}

static TestRegistrar reg_sc_one_slice("sc_one_slice", test_sc_one_slice);
static TestRegistrar reg_sc_rand("sc_rand", test_sc_rand);
static TestRegistrar reg_sc_rand_stress("sc_rand_stress", test_sc_rand_stress);
static TestRegistrar reg_sc_dr2("sc_dr2", test_sc_dr2);
static TestRegistrar reg_sc_dr3("sc_dr3", test_sc_dr3);
static TestRegistrar reg_sc_fill_wait("sc_fill_wait", test_sc_fill_wait);
static TestRegistrar reg_sc_dr11("sc_dr11", test_sc_dr11);
static TestRegistrar reg_sc_range_maint("sc_range_maint", test_sc_range_maint);
static TestRegistrar reg_sc_third_set("sc_third_set", test_sc_third_set);
static TestRegistrar reg_sc_limit_drain("sc_limit_drain", test_sc_limit_drain);
static TestRegistrar reg_sc_dest_full("sc_dest_full", test_sc_dest_full);
static TestRegistrar reg_sc_count_zero("sc_count_zero", test_sc_count_zero);
static TestRegistrar reg_sc_na_probe("sc_na_probe", test_sc_na_probe);
static TestRegistrar reg_sc_probe_held("sc_probe_held", test_sc_probe_held);
static TestRegistrar reg_sc_mask_shrink("sc_mask_shrink", test_sc_mask_shrink);
static TestRegistrar reg_sc_cfg_traffic("sc_cfg_traffic", test_sc_cfg_traffic);
static TestRegistrar reg_sc_poison("sc_poison", test_sc_poison);
static TestRegistrar reg_sc_perf_probe("sc_perf_probe", test_sc_perf_probe);
static TestRegistrar reg_sc_perf_hit_latency("sc_perf_hit_latency", test_sc_perf_hit_latency);
static TestRegistrar reg_sc_perf_hit_bandwidth("sc_perf_hit_bandwidth", test_sc_perf_hit_bandwidth);
static TestRegistrar reg_sc_perf_miss_stream("sc_perf_miss_stream", test_sc_perf_miss_stream);
static TestRegistrar reg_sc_ring_trace("sc_ring_trace", test_sc_ring_trace);
static TestRegistrar reg_sc_clear_early("sc_clear_early", test_sc_clear_early);
static TestRegistrar reg_sc_reset_traffic("sc_reset_traffic", test_sc_reset_traffic);
