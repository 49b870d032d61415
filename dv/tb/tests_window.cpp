// Window class at the address handshake

#include <algorithm>
#include <array>
#include <cstdio>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr uint8_t kStashHint = 8;
constexpr uint32_t kWindowEnable = 1u << 31;
constexpr uint64_t kPage = 4096;
// Cycles from planning an event to its register write, room for the bursts queued before it
constexpr uint64_t kLead = 40;

std::string signed_text(int64_t value) { return (value > 0 ? "+" : "") + std::to_string(value); }

// One burst aimed at a handshake cycle relative to a register write
struct Timed {
  TxnPtr txn;
  int offset = 0;
  bool queued = false;
  std::string what;
};

// Bursts around one register write whose access cycle is `zero`
class Event {
 public:
  Event(Env& env, uint64_t zero) : env_(env), zero_(zero) {}

  uint64_t zero() const { return zero_; }

  // Offers the address in cycle zero + offset and the first W beat no earlier than data_from
  void add(const TxnPtr& txn, int offset, bool queued, const std::string& what,
           uint64_t data_from = 0) {
    env_.port[txn->port]->hold(txn, zero_ + static_cast<uint64_t>(offset), data_from);
    bursts.push_back(Timed{txn, offset, queued, what});
  }

  // Handshake cycle of an accepted burst relative to cycle 0
  int64_t accepted(const Timed& t) const {
    return static_cast<int64_t>(t.txn->t_accept) - static_cast<int64_t>(zero_);
  }

  std::vector<Timed> bursts;

 private:
  Env& env_;
  uint64_t zero_;
};

// Offsets the sweep met exactly, by kind of burst, over a whole run
class Aim {
 public:
  void record(const Event& event) {
    for (const Timed& t : event.bursts) {
      planned_[kind(t)].insert(t.offset);
      total_++;
      if (t.txn->accepted && event.accepted(t) == t.offset) {
        met_[kind(t)].insert(t.offset);
        exact_++;
      }
    }
  }

  // A kind of burst that never met cycle 0 or 1, or met under half of its planned cycles, has
  // lost its aim
  void check(Env& env) {
    env.note("%d of %d bursts accepted in their planned cycle", exact_, total_);
    for (const auto& [name, offsets] : planned_) {
      const std::set<int>& met = met_[name];
      std::string missed;
      for (int offset : offsets) {
        if (!met.count(offset)) missed += " " + signed_text(offset);
      }
      if (missed.empty()) continue;
      env.note("%s: never accepted in cycle%s", name.c_str(), missed.c_str());
      const bool edge = (offsets.count(0) && !met.count(0)) || (offsets.count(1) && !met.count(1));
      if (edge || 2 * met.size() < offsets.size()) {
        env.fault(name + ": the handshakes missed their planned cycles: the test lost its aim");
      }
    }
  }

 private:
  static std::string kind(const Timed& t) {
    return std::string(t.queued ? "queued " : "") + (t.txn->write ? "writes" : "reads");
  }
  std::map<std::string, std::set<int>> planned_;
  std::map<std::string, std::set<int>> met_;
  int total_ = 0;
  int exact_ = 0;
};

// Partition of the home copy of a line, or -1 when its slice does not hold it
int held_part(int slices_log2, uint64_t line) {
  const int slice = slice_of(line, slices_log2);
  const int set = static_cast<int>(line & 0x1FF);
  for (int way = 0; way < kScWays; way++) {
    const AuditTag t = audit_tag(slice, set, way);
    if (t.valid && !t.retained && !t.meta_error && entry_line(t.tag, set) == line) {
      return static_cast<int>(t.part);
    }
  }
  return -1;
}

std::array<int64_t, kParts> occupancy(Env& env) {
  std::array<int64_t, kParts> lines{};
  for (int p = 0; p < kParts; p++) lines[p] = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * p);
  return lines;
}

// CAR

uint64_t car_base_reg(Env& env) {
  return env.apb_read(reg::kCarBaseLo) |
         (static_cast<uint64_t>(env.apb_read(reg::kCarBaseHi) & 0xFF) << 32);
}

// Keep exit before memory-ready with pairs of bursts accepted in consecutive cycles from six
// cycles before the CAR_CMD.EXIT write to four after it. On ports 0 and 1, two reads wait behind
// a 64-line read and two writes behind a write whose W beats come 120 cycles late. Ports 2 to 4
// issue their pairs with nothing ahead of them. A burst accepted in cycle 0 or before sees the
// live window and must be performed; one accepted later must get SLVERR and change nothing.
void test_win_car_keep(Env& env) {
  struct Shape {
    int slices_log2;
    int ways;
    uint64_t near;
    // First cycles of the pairs: queued reads, queued writes, then reads and writes of ports 2 to 4
    std::array<int, 2> queued_reads;
    std::array<int, 2> queued_writes;
    std::array<int, 3> reads;
    std::array<int, 3> writes;
  };
  static const Shape kShapes[] = {
      {0, 1, 0x40000, {-4, 0}, {-4, 0}, {0, -6, 2}, {0, -5, 3}},
      {2, 1, 0x2300000, {-6, 0}, {-2, 0}, {0, -3, 3}, {0, -6, -3}},
      {1, 2, 0x8a0000000, {-2, 0}, {-6, 0}, {0, -5, 2}, {0, -4, 2}},
      {0, 3, 0x1c0000, {-5, 0}, {-3, 0}, {0, -4, 3}, {0, -2, -6}},
  };
  const Shape& shape = kShapes[(env.seed - 1) % 4];
  if (!bring_up(env, true, shape.slices_log2, false)) return;
  const CarWindow w = car_window(shape.slices_log2, shape.ways, 4, shape.near);
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t start = car_start(env, w, kExitKeep);
  if (!start || !car_live(env, w, start)) return;

  // Name window lines by page
  auto line_at = [&](int page, int index) {
    return (w.base + kPage * static_cast<uint64_t>(page)) / kLineBytes + static_cast<uint64_t>(index);
  };

  // Write boot data for every line a read returns
  std::vector<uint64_t> boot;
  for (int i = 0; i < 64; i += 5) boot.push_back(line_at(0, i));
  for (int i = 0; i < 16; i++) boot.push_back(line_at(1, i));
  env.note("boot writes of %zu window lines", boot.size());
  if (!boot_writes(env, boot)) return;

  Event event(env, env.cycle + kLead);
  const uint64_t zero = event.zero();

  // Queue pairs behind a long read and a late write
  for (int p = 0; p < 2; p++) {
    const int r = shape.queued_reads[static_cast<size_t>(p)];
    event.add(env.read(p, line_at(0, 0) * kLineBytes, 255, 4, kBurstIncr, 1), r - 8, false,
              "64-line read");
    for (int i = 0; i < 2; i++) {
      event.add(env.read(p, line_at(1, 2 * p + i) * kLineBytes, 3, 4, kBurstIncr, 2 + i), r + i,
                true, "queued read");
    }
    const int q = shape.queued_writes[static_cast<size_t>(p)];
    event.add(env.write(p, line_at(2, p) * kLineBytes, 3, 4, kBurstIncr, 1), q - 10, false,
              "write with late data", zero + q - 10 + 120);
    for (int i = 0; i < 2; i++) {
      event.add(env.write(p, line_at(3, 2 * p + i) * kLineBytes, 3, 4, kBurstIncr, 2 + i), q + i,
                true, "queued write");
    }
  }

  // Issue pairs with nothing ahead
  for (int p = 2; p < kNumPorts; p++) {
    const int r = shape.reads[static_cast<size_t>(p - 2)];
    const uint64_t read_line = line_at(1, 4 + 2 * (p - 2));
    event.add(env.read(p, read_line * kLineBytes, 3, 4, kBurstIncr), r, false, "read");
    event.add(env.read(p, (read_line + 1) * kLineBytes + 8ULL * static_cast<uint64_t>(p), 7, 3,
                       kBurstWrap),
              r + 1, false, "wrapping read");
    const int q = shape.writes[static_cast<size_t>(p - 2)];
    const uint64_t write_line = line_at(4, 4 * (p - 2));
    event.add(env.write(p, write_line * kLineBytes + 16ULL * static_cast<uint64_t>(p - 2), 0, 4,
                        kBurstIncr),
              q, false, "one-beat write");
    event.add(env.write(p, (write_line + 1) * kLineBytes + 32, 3, 4, kBurstIncr), q + 1, false,
              "two-line write");
  }

  // Exit in keep mode in cycle 0
  env.note("CAR_CMD.EXIT (keep) in cycle %llu, %zu bursts around it",
           static_cast<unsigned long long>(zero), event.bursts.size());
  env.model.pin(zero);
  if (!env.apb_write_at(zero, reg::kCarCmd, reg::kCarExit)) env.fault("CAR_CMD.EXIT refused or late");
  env.model.car_end(zero + 1, true);
  if (!env.drain()) return;
  env.model.unpin(zero);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0, "STATUS after the keep exit");

  // Check each response against the window of its handshake cycle
  int wrong = 0;
  int live = 0;
  for (const Timed& t : event.bursts) {
    if (!t.txn->done) continue;
    const int64_t at = event.accepted(t);
    const uint8_t expect = at <= 0 ? kRespOkay : kRespSlverr;
    live += at <= 0;
    const uint8_t got = t.txn->write ? t.txn->bresp : t.txn->rresp.front();
    env.note("%s of %s on port %d accepted in cycle %s: %s", t.what.c_str(), hex(t.txn->addr).c_str(),
             t.txn->port, signed_text(at).c_str(), got == kRespOkay ? "OKAY" : "SLVERR");
    if (got == expect) continue;
    if (wrong++ < 12) {
      env.fault(t.what + " of " + hex(t.txn->addr) + " on port " + std::to_string(t.txn->port) +
                " accepted in cycle " + signed_text(at) + " of the keep exit answered " +
                (got == kRespOkay ? "OKAY" : "SLVERR") + ", expected " +
                (expect == kRespOkay ? "OKAY" : "SLVERR"));
    }
  }
  env.note("%zu bursts, %d accepted with the window live, %d answered by the wrong window",
           event.bursts.size(), live, wrong);
  Aim aim;
  aim.record(event);
  aim.check(env);
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");

  // Read the kept lines back after memory-ready
  env.set_mem_ready(true);
  env.run(16);
  const uint64_t reads = env.ddr.reads;
  env.readback();
  env.note("%llu memory reads in the read-back of the window",
           static_cast<unsigned long long>(env.ddr.reads - reads));
  clean_invalidate_all(env);
}

// CAR_BASE_LO and CAR_BASE_HI written during the entry, while the window is live, during a
// flush or discard exit and in cycle 2 of a keep exit: every write must get PSLVERR and leave
// the base, and the live window must stay where it was, so reads of it answer OKAY with its data
void test_win_car_base(Env& env) {
  struct Shape {
    int slices_log2;
    int ways;
    int exit_mode;
  };
  static const Shape kShapes[] = {{0, 1, kExitDiscard}, {2, 1, kExitFlush}, {1, 2, kExitDiscard},
                                  {0, 2, kExitFlush},   {1, 1, kExitKeep},  {2, 3, kExitKeep}};
  const Shape& shape = kShapes[(env.seed - 1) % 6];
  if (!bring_up(env, true, shape.slices_log2, false)) return;
  const CarWindow w = car_window(shape.slices_log2, shape.ways, 3, 0x40000 + (env.seed << 24));
  const uint64_t other = w.base + 0x1000000 + (1ULL << 32);
  int tried = 0;

  // Try base writes that must all be refused
  auto try_moves = [&](const char* when, const std::function<void()>& then) {
    const uint64_t before = car_base_reg(env);
    const uint32_t status = env.apb_read(reg::kStatus);
    char what[160];
    snprintf(what, sizeof(what), "CAR_BASE_LO %s", when);
    must_refuse(env, reg::kCarBaseLo, static_cast<uint32_t>(other), what);
    snprintf(what, sizeof(what), "CAR_BASE_HI %s", when);
    must_refuse(env, reg::kCarBaseHi, static_cast<uint32_t>(other >> 32) & 0xFF, what);
    snprintf(what, sizeof(what), "CAR_BASE_LO to the same value %s", when);
    must_refuse(env, reg::kCarBaseLo, static_cast<uint32_t>(w.base), what);
    const uint64_t after = car_base_reg(env);
    if (before != w.base || after != w.base) {
      env.fault(std::string("CAR_BASE ") + when + ": reads " + hex(before) + " then " + hex(after) +
                ", expected " + hex(w.base));
    }
    if (then) then();
    if (car_base_reg(env) != w.base) {
      // Put the base back, so that the later steps are checked on their own
      env.apb_write(reg::kCarBaseLo, static_cast<uint32_t>(w.base));
      env.apb_write(reg::kCarBaseHi, static_cast<uint32_t>(w.base >> 32) & 0xFF);
    }
    env.note("CAR_BASE writes %s (STATUS %02x), %d faults so far", when, status,
             static_cast<int>(env.faults.size()));
    tried += 3;
  };

  // Try them during the entry
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t start = car_start(env, w, shape.exit_mode);
  if (!start) return;
  if (!(env.apb_read(reg::kStatus) & reg::kStatusCarBusy)) {
    env.fault("STATUS.CAR_BUSY clear after CAR_CMD.ENTER");
  }
  try_moves("during the CAR entry", {});
  env.run(2000);
  if (env.apb_read(reg::kStatus) & reg::kStatusCarBusy) {
    try_moves("later in the CAR entry", {});
  } else {
    env.fault("CAR entry ended within 2,000 cycles: the busy case lost its aim");
  }
  if (!car_live(env, w, start)) return;

  // Check that the live window stays where it was
  std::vector<uint64_t> boot;
  for (uint64_t i = 0; i < 24; i++) boot.push_back(w.first() + i * 37 % (w.end() - w.first()));
  if (!boot_writes(env, boot)) return;
  try_moves("while the window is live", [&] {
    for (uint64_t line : boot) {
      TxnPtr t = env.read(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
      t->expect_resp = kRespOkay;
    }
    for (int i = 0; i < 4; i++) {
      TxnPtr t = env.read(i, other + kLineBytes * static_cast<uint64_t>(i), 3, 4, kBurstIncr);
      t->expect_resp = kRespSlverr;
    }
    env.drain();
  });
  if (env.hung) return;
  CarWindow resized = w;
  resized.ways = w.ways % 16 + 1;
  must_refuse(env, reg::kCarCtrl, car_ctrl(resized, shape.exit_mode), "CAR_CTRL while the window is live");
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");

  // Exit in keep mode, busy in cycles 1 and 2 only
  if (shape.exit_mode == kExitKeep) {
    const uint64_t zero = env.cycle + 2;
    env.note("CAR exit in keep mode in cycle %llu", static_cast<unsigned long long>(zero));
    if (!env.apb_write_at(zero, reg::kCarCmd, reg::kCarExit)) {
      env.fault("CAR_CMD.EXIT refused or late");
      return;
    }
    env.model.car_end(zero + 1, true);
    if (env.apb_write_at(zero + 2, reg::kCarBaseLo, static_cast<uint32_t>(other))) {
      env.fault("CAR_BASE_LO written in cycle 2 of a keep exit was accepted");
    }
    tried++;
    if (car_base_reg(env) != w.base) {
      env.fault("CAR_BASE reads " + hex(car_base_reg(env)) + " after a refused write in a keep exit");
    }
  }

  // Exit in flush or discard mode, trying the moves while it runs
  std::map<uint64_t, LineData> dram;
  if (shape.exit_mode != kExitKeep) {
    if (shape.exit_mode == kExitFlush) {
      env.set_mem_ready(true);
      env.run(16);
    } else {
      for (uint64_t line = w.first(); line < w.end(); line++) {
        dram[line] = env.ddr.read_line(line);
        env.model.allow_alternative(line, env.cycle, kLater, dram[line]);
      }
    }
    const uint64_t exit_start = env.cycle;
    env.model.pin(exit_start);
    env.note("CAR exit in %s mode", shape.exit_mode == kExitFlush ? "flush" : "discard");
    if (!must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT")) return;
    env.model.car_end(env.cycle);
    if (env.apb_read(reg::kStatus) & reg::kStatusCarBusy) {
      try_moves("during the CAR exit", {});
    } else {
      env.fault("STATUS.CAR_BUSY clear right after CAR_CMD.EXIT: the busy case lost its aim");
    }
    const uint64_t done = maint_wait(env, "CAR exit");
    if (!done) return;
    if (shape.exit_mode == kExitFlush) {
      std::vector<uint64_t> window;
      for (uint64_t line = w.first(); line < w.end(); line++) window.push_back(line);
      dram_check_between(env, window, exit_start, done, "CAR flush exit");
    } else {
      for (const auto& [line, data] : dram) env.model.set_line(line, data);
    }
    env.model.unpin(exit_start);
  }
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0, "STATUS after the exit");

  // Write the base once CAR is idle
  write_addr(env, reg::kCarBaseLo, other, "CAR_BASE after the exit");
  if (car_base_reg(env) != other) env.fault("CAR_BASE does not read back the write made after the exit");
  env.note("%d CAR_BASE writes tried while CAR was live or busy", tried);
  if (!env.pins.mem_ready) {
    env.set_mem_ready(true);
    env.run(16);
  }
  clean_invalidate_all(env);
}

// Exits that walk the window

// Cycles a burst may take while memory stays not ready, from its handshake or from the release
// of its W beats
constexpr uint64_t kBurstBound = 2000;
// Cycles within which a burst refused at its handshake answers, far below a walk's length
constexpr uint64_t kPrompt = 200;
// Cycles after the exit before held W beats are released, at least
constexpr uint64_t kLateData = 3000;
// W beats that wait for an explicit release
constexpr uint64_t kNever = ~0ULL >> 4;
constexpr int kSets = 512;
// Marks a port without a late write
constexpr int kNoWrite = 99;

// What the block may answer for one line of a burst
enum Verdict { kServed, kRefused, kEither };
const char* const kVerdictNames[] = {"served", "refused", "either"};

bool line_cached(int slices_log2, uint64_t line) {
  return home_way(slice_of(line, slices_log2), line) >= 0;
}

// Picked lines that a slice still holds
std::vector<uint64_t> still_cached(int slices_log2, const std::vector<uint64_t>& lines) {
  std::vector<uint64_t> held;
  for (uint64_t line : lines) {
    if (line_cached(slices_log2, line)) held.push_back(line);
  }
  return held;
}

// A burst of an exit sweep and what the backdoor showed of its lines
struct Probe {
  std::vector<uint64_t> lines;
  bool late = false;
  uint64_t released = 0;
  std::vector<bool> gone_at_release;
  std::vector<bool> held_at_done;
};

// Bursts around a CAR_CMD.EXIT before memory-ready, judged line by line. A line still cached
// when its burst completes was cached at its lookup, because nothing brings a window line back
// before memory-ready, so it must be served. A line gone before cycle 0, or gone before the W
// beats of its write were released, must be refused. Any other line of a burst accepted in cycle
// 0 or before races the walk, and either answer is legal.
class ExitRun {
 public:
  ExitRun(Env& env, int slices_log2, uint64_t zero)
      : event(env, zero), env_(env), slices_log2_(slices_log2) {
    for (auto& bfm : env.port) {
      saved_.push_back(bfm->on_done);
      auto previous = bfm->on_done;
      bfm->on_done = [this, previous](const TxnPtr& t) {
        seen(t);
        if (previous) previous(t);
      };
    }
    either_ = allow_either(env);
  }
  ~ExitRun() { close(); }
  ExitRun(const ExitRun&) = delete;
  ExitRun& operator=(const ExitRun&) = delete;

  // Offers a burst in cycle `offset`; a late write keeps its W beats until release()
  void add(const TxnPtr& txn, int offset, bool queued, const std::string& what, bool late) {
    Probe probe;
    for (const BeatLanes& b : burst_beats(txn->addr, txn->len, txn->size, txn->burst)) {
      if (probe.lines.empty() || probe.lines.back() != line_of(b.addr)) {
        probe.lines.push_back(line_of(b.addr));
      }
    }
    for (uint64_t line : probe.lines) either_->insert(line);
    if (!txn->write) txn->expect_beats.assign(static_cast<size_t>(txn->beats()), -1);
    probe.late = late;
    index_[txn.get()] = probes_.size();
    probes_.push_back(probe);
    const bool held = late && !queued;
    event.add(txn, offset, queued, what, held ? kNever : 0);
  }

  // Lines gone before cycle 0, such as a window line that lost its tag
  void gone_before(uint64_t line) { gone_.insert(line); }

  // Hands the checks back to the environment alone
  void close() {
    for (size_t p = 0; p < saved_.size(); p++) env_.port[p]->on_done = saved_[p];
    saved_.clear();
    either_->clear();
  }

  // Lets the held W beats go and notes which of their lines are gone
  void release() {
    released_ = env_.cycle;
    for (size_t i = 0; i < probes_.size(); i++) {
      Probe& probe = probes_[i];
      const TxnPtr& t = event.bursts[i].txn;
      if (!probe.late || t->wlast_sent) continue;
      probe.released = env_.cycle;
      for (uint64_t line : probe.lines) probe.gone_at_release.push_back(!cached(line));
      env_.port[t->port]->hold(t, 0, env_.cycle);
    }
    env_.note("W beats of the late writes released %llu cycles after cycle 0",
              static_cast<unsigned long long>(env_.cycle - event.zero()));
  }

  // Steps until every burst is done; false when one stays open past its bound
  bool finish() {
    const uint64_t limit = std::max(released_, event.zero()) + kBurstBound + 64;
    while (!env_.hung && env_.cycle < limit && !all_done()) env_.step();
    if (all_done()) return true;
    int open = 0;
    for (const Timed& t : event.bursts) {
      if (t.txn->done) continue;
      open++;
      env_.note("open: %s of %s on port %d accepted in cycle %s", t.what.c_str(),
                hex(t.txn->addr).c_str(), t.txn->port,
                t.txn->accepted ? signed_text(event.accepted(t)).c_str() : "(none)");
    }
    env_.fault(std::to_string(open) + " of " + std::to_string(event.bursts.size()) +
               " bursts did not complete within " + std::to_string(kBurstBound) +
               " cycles with memory not ready; every burst accepted before memory-ready must " +
               "complete without it");
    return false;
  }

  // Checks every burst against its verdicts, its bound and, when refused, zero data
  void judge() {
    std::map<std::pair<int, uint8_t>, int> tally;
    int wrong = 0;
    for (size_t i = 0; i < probes_.size(); i++) {
      const Probe& probe = probes_[i];
      const Timed& t = event.bursts[i];
      const AxiTxn& txn = *t.txn;
      const int64_t at = event.accepted(t);
      if (!txn.done) continue;
      std::vector<std::pair<std::string, int>> runs;
      for (size_t k = 0; k < probe.lines.size(); k++) {
        const Verdict v = verdict(probe, k, at);
        const uint8_t got = answer(txn, probe.lines[k]);
        tally[{v, got}]++;
        const std::string seen_text = std::string(kVerdictNames[v]) + " " + resp_name(got);
        if (runs.empty() || runs.back().first != seen_text) runs.push_back({seen_text, 0});
        runs.back().second++;
        const bool right = v == kEither ? (got == kRespOkay || got == kRespSlverr)
                                        : got == (v == kServed ? kRespOkay : kRespSlverr);
        if (right) continue;
        if (wrong++ < 12) {
          env_.fault(t.what + " of " + hex(txn.addr) + " on port " + std::to_string(txn.port) +
                     " accepted in cycle " + signed_text(at) + ": line " +
                     hex(probe.lines[k] * kLineBytes) + " answered " + resp_name(got) + ", " +
                     reason(probe, k, at, v));
        }
      }
      std::string text;
      for (const auto& [seen_text, count] : runs) {
        text += (text.empty() ? "" : ", ") +
                (count > 1 ? std::to_string(count) + " lines " : std::string()) + seen_text;
      }
      env_.note("%s of %s on port %d accepted in cycle %s, done after %llu cycles: %s",
                t.what.c_str(), hex(txn.addr).c_str(), txn.port, signed_text(at).c_str(),
                static_cast<unsigned long long>(txn.t_done - start(probe, txn)), text.c_str());

      // Check the bound, and that a refusal at the handshake is prompt
      const uint64_t took = txn.t_done - start(probe, txn);
      if (took > kBurstBound) {
        env_.fault(t.what + " of " + hex(txn.addr) + " took " + std::to_string(took) +
                   " cycles with memory not ready");
      }
      if (at >= 1 && !probe.late && !t.queued && took > kPrompt) {
        env_.fault(t.what + " of " + hex(txn.addr) + " accepted in cycle " + signed_text(at) +
                   " took " + std::to_string(took) + " cycles to be refused");
      }

      // Check that refused read beats carry zero data
      if (txn.write) continue;
      for (size_t n = 0; n < txn.rresp.size(); n++) {
        if (txn.rresp[n] == kRespOkay) continue;
        if (std::any_of(txn.rdata[n].begin(), txn.rdata[n].end(), [](uint8_t b) { return b != 0; })) {
          env_.fault(t.what + " of " + hex(txn.addr) + ": SLVERR beat " + std::to_string(n) +
                     " carries data other than zero");
          break;
        }
      }
    }
    for (const auto& [key, count] : tally) {
      env_.note("%d lines %s, answered %s", count, kVerdictNames[key.first],
                resp_name(key.second).c_str());
    }
    aim_.record(event);
    aim_.check(env_);
  }

  Event event;

 private:
  bool cached(uint64_t line) const { return line_cached(slices_log2_, line); }

  void seen(const TxnPtr& t) {
    auto it = index_.find(t.get());
    if (it == index_.end()) return;
    Probe& probe = probes_[it->second];
    const bool ready = env_.pins.mem_ready;
    for (uint64_t line : probe.lines) probe.held_at_done.push_back(!ready && cached(line));

    // Leave the window's answers to judge(); the model still checks data and refusals
    const bool live = t->accepted && t->t_accept <= event.zero();
    if (t->write && live && (t->bresp == kRespOkay || t->bresp == kRespSlverr)) {
      t->expect_resp = t->bresp;
    }
  }

  bool all_done() const {
    return std::all_of(event.bursts.begin(), event.bursts.end(),
                       [](const Timed& t) { return t.txn->done; });
  }

  uint64_t start(const Probe& probe, const AxiTxn& txn) const {
    return std::max(txn.t_accept, probe.released);
  }

  Verdict verdict(const Probe& probe, size_t k, int64_t at) const {
    if (at >= 1 || gone_.count(probe.lines[k])) return kRefused;
    if (k < probe.held_at_done.size() && probe.held_at_done[k]) return kServed;
    if (k < probe.gone_at_release.size() && probe.gone_at_release[k]) return kRefused;
    return kEither;
  }

  std::string reason(const Probe& probe, size_t k, int64_t at, Verdict v) const {
    if (v == kEither) return "expected OKAY or SLVERR on every beat of the line";
    const std::string expect = v == kServed ? "expected OKAY: " : "expected SLVERR: ";
    if (at >= 1) return expect + "accepted after the window closed";
    if (gone_.count(probe.lines[k])) return expect + "a miss in the live window before memory-ready";
    if (probe.held_at_done[k]) return expect + "the line was still cached when the burst completed";
    return expect + "a miss in the live window, the line gone before the W beats were released";
  }

  // Response of the burst for one line; a read whose beats of the line disagree answers 1
  static uint8_t answer(const AxiTxn& txn, uint64_t line) {
    if (txn.write) return txn.bresp;
    const auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
    int resp = -1;
    for (size_t n = 0; n < beats.size() && n < txn.rresp.size(); n++) {
      if (line_of(beats[n].addr) != line) continue;
      if (resp >= 0 && resp != txn.rresp[n]) return 1;
      resp = txn.rresp[n];
    }
    return static_cast<uint8_t>(resp < 0 ? 1 : resp);
  }

  static std::string resp_name(uint8_t resp) {
    if (resp == kRespOkay) return "OKAY";
    if (resp == kRespSlverr) return "SLVERR";
    return "mixed";
  }

  Env& env_;
  int slices_log2_;
  std::vector<Probe> probes_;
  std::map<const AxiTxn*, size_t> index_;
  std::set<uint64_t> gone_;
  std::vector<std::function<void(const TxnPtr&)>> saved_;
  std::shared_ptr<std::set<uint64_t>> either_;
  uint64_t released_ = 0;
  Aim aim_;
};

// Waits up to `limit` cycles for STATUS.IDLE with memory not ready
bool idle_within(Env& env, uint64_t limit) {
  const uint64_t from = env.cycle;
  while (!env.hung && env.cycle - from < limit) {
    if (env.apb_read(reg::kStatus) & reg::kStatusIdle) return true;
    env.run(8);
  }
  return false;
}

// Flush or discard exit before memory-ready with reads and writes accepted from cycle -4 to +2,
// some with their W beats held until the walk has removed their lines
void exit_walk(Env& env, int exit_mode, int slices_log2, int ways) {
  struct Offsets {
    std::array<int, 2> queued_reads;
    std::array<int, 2> queued_writes;
    std::array<int, 3> reads;
    std::array<int, 3> writes;
    std::array<int, 3> late;
  };
  // A late write follows its port's unqueued pair in AW order, so that nothing waits behind
  // it. It is planned four cycles after the pair's first write, because a port that has taken
  // two writes in consecutive cycles takes no third for two cycles. One port in each seed has
  // no late write, so its pair can sit in cycles 0 and 1.
  static const Offsets kOffsets[] = {
      {{-4, 0}, {0, -3}, {0, -2, 1}, {-4, -2, 0}, {0, 2, kNoWrite}},
      {{0, -3}, {-4, 1}, {-4, 1, 0}, {0, -4, -3}, {kNoWrite, 0, 1}},
      {{-2, 1}, {0, -2}, {1, -3, 0}, {-3, 0, -4}, {1, kNoWrite, 2}},
      {{1, -4}, {-2, 0}, {-1, 0, -4}, {-4, -3, 0}, {0, 1, kNoWrite}},
      {{0, -1}, {1, -4}, {-4, 1, -2}, {-2, 0, -4}, {2, kNoWrite, 0}},
      {{-3, 0}, {-1, 0}, {0, 1, -1}, {0, -4, -2}, {kNoWrite, 0, 2}},
  };
  const Offsets& plan = kOffsets[(env.seed - 1) % 6];
  const bool flush = exit_mode == kExitFlush;
  if (!bring_up(env, true, slices_log2, false)) return;
  if (!backdoor_present()) {
    env.fault("the exit tests need the backdoor to see which window lines are still cached");
    return;
  }
  const CarWindow w = car_window(slices_log2, ways, 4, 0x3000000ULL + (env.seed << 26));
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t start = car_start(env, w, exit_mode);
  if (!start || !car_live(env, w, start)) return;
  env.note("%s exit before memory-ready, %d slices, %d ways", flush ? "flush" : "discard",
           1 << slices_log2, ways);

  // Pick early lines, which the walk reaches first, and late ones. A flush walk stops once
  // the write-back buffers are full, so its early lines are kept to the first sets.
  const int chunks = static_cast<int>(w.size / kWay);
  auto at = [&](int chunk, int set) {
    return w.first() + static_cast<uint64_t>(kSets) * static_cast<uint64_t>(chunk) +
           static_cast<uint64_t>(set);
  };
  std::vector<uint64_t> early;
  for (int set = 0; set < (flush ? 4 : 16); set++) {
    for (int chunk = 0; chunk < chunks; chunk++) early.push_back(at(chunk, set));
  }
  std::vector<uint64_t> late;
  for (int i = 0; i < 24; i++) late.push_back(at(i % chunks, 200 + 5 * i));
  size_t next_early = 0;
  size_t next_late = 0;
  auto take_early = [&]() { return early[next_early++ % early.size()]; };
  auto take_late = [&]() { return late[next_late++ % late.size()]; };

  // Write boot data for every picked line
  std::vector<uint64_t> boot = early;
  for (uint64_t line : late) {
    boot.push_back(line);
    boot.push_back(line + 1);
  }
  env.note("boot writes of %zu window lines", boot.size());
  if (!boot_writes(env, boot)) return;

  ExitRun run(env, slices_log2, env.cycle + kLead);
  const uint64_t zero = run.event.zero();

  // Queue pairs behind a 64-line read and a write whose W beats are held
  for (int p = 0; p < 2; p++) {
    const int r = plan.queued_reads[static_cast<size_t>(p)];
    run.add(env.read(p, at(p % chunks, 320 + 64 * p) * kLineBytes, 255, 4, kBurstIncr, 1), r - 8,
            false, "64-line read", false);
    run.add(env.read(p, take_early() * kLineBytes, 3, 4, kBurstIncr, 2), r, true,
            "queued read", false);
    run.add(env.read(p, take_late() * kLineBytes + 16, 1, 4, kBurstIncr, 3), r + 1, true,
            "queued partial read", false);
    const int q = plan.queued_writes[static_cast<size_t>(p)];
    run.add(env.write(p, take_early() * kLineBytes, 3, 4, kBurstIncr, 1), q - 8, false,
            "write with late data", true);
    run.add(env.write(p, take_early() * kLineBytes, 3, 4, kBurstIncr, 2), q, true,
            "queued write", true);
    run.add(env.write(p, take_late() * kLineBytes + 48, 0, 4, kBurstIncr, 3), q + 1, true,
            "queued one-beat write", true);
  }

  // Issue pairs with nothing ahead, then a late write
  for (int p = 2; p < kNumPorts; p++) {
    const size_t k = static_cast<size_t>(p - 2);
    const int r = plan.reads[k];
    if (p == 3) {
      run.add(env.read(p, take_late() * kLineBytes, 7, 4, kBurstIncr, 1), r, false,
              "two-line read", false);
    } else {
      run.add(env.read(p, take_late() * kLineBytes, 3, 4, kBurstIncr, 1), r, false, "read", false);
    }
    run.add(env.read(p, take_early() * kLineBytes + 8ULL * static_cast<uint64_t>(p), 7, 3,
                     kBurstWrap, 2),
            r + 1, false, "wrapping read", false);
    const int q = plan.writes[k];
    run.add(env.write(p, take_late() * kLineBytes, 3, 4, kBurstIncr, 4), q, false,
            "full-line write", false);
    run.add(env.write(p, take_early() * kLineBytes + 16ULL * k, 1, 4, kBurstIncr, 5), q + 1, false,
            "two-beat write", false);
    if (plan.late[k] == kNoWrite) continue;
    const uint64_t line = p == 3 ? take_late() : take_early();
    run.add(env.write(p, line * kLineBytes + 16, 0, 4, kBurstIncr, 6), plan.late[k], false,
            "one-beat write with late data", true);
  }

  // Exit in cycle 0
  env.note("CAR_CMD.EXIT (%s) in cycle %llu, %zu bursts around it", flush ? "flush" : "discard",
           static_cast<unsigned long long>(zero), run.event.bursts.size());
  std::map<uint64_t, LineData> dram;
  if (!flush) {
    for (uint64_t line = w.first(); line < w.end(); line++) dram[line] = env.ddr.read_line(line);
  }
  env.model.pin(zero);
  if (!env.apb_write_at(zero, reg::kCarCmd, reg::kCarExit)) {
    env.fault("CAR_CMD.EXIT refused or late");
    return;
  }
  env.model.car_end(zero + 1, true);

  // Wait for the discard walk to end, or the flush walk to pass the early lines
  if (flush) {
    const uint64_t limit = zero + kLateData + 6000;
    while (!env.hung &&
           (env.cycle < zero + kLateData || !still_cached(slices_log2, early).empty())) {
      if (env.cycle > limit) {
        env.fault("the flush walk never removed the early lines of the late writes: the test "
                  "lost its aim");
        env.hung = true;
        return;
      }
      env.run(16);
    }
  } else {
    if (!maint_wait(env, "discard exit", 20000)) return;
    std::vector<uint64_t> picked = early;
    picked.insert(picked.end(), late.begin(), late.end());
    const auto held = still_cached(slices_log2, picked);
    if (!held.empty()) {
      env.fault("window line " + hex(held.front() * kLineBytes) +
                " still cached after the discard exit's MAINT_DONE");
    }
  }
  run.release();
  const bool bounded = run.finish();

  // Check that the block went quiet without memory
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
  if (!flush && bounded && !idle_within(env, 2000)) {
    env.fault("STATUS.IDLE stays clear after the discard exit with every burst answered and "
              "memory not ready: a request waits for memory");
  }

  // Let open bursts finish with memory ready, so that their answers are judged too
  if (!bounded) {
    env.note("raising memory-ready for the open bursts");
    env.set_mem_ready(true);
    if (!env.drain()) return;
  }
  run.judge();
  run.close();

  // Raise memory-ready; no refused burst may read memory afterwards
  if (!flush) {
    for (const auto& [line, data] : dram) env.model.set_line(line, data);
  }
  const uint64_t reads_before = env.ddr.reads;
  if (bounded) {
    env.set_mem_ready(true);
    env.run(16);
  }
  if (flush) {
    const uint64_t done = maint_wait(env, "flush exit");
    if (!done) return;
    std::vector<uint64_t> window;
    for (uint64_t line = w.first(); line < w.end(); line++) window.push_back(line);
    dram_check_between(env, window, zero, done, "CAR flush exit");
  }
  env.model.unpin(zero);
  if (!env.drain()) return;
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after the exit");
  if (env.ddr.reads > reads_before) {
    env.fault(std::to_string(env.ddr.reads - reads_before) + " memory reads after memory-ready " +
              "rose, with no burst open: a refused burst left a miss waiting for memory");
  }
  if (!flush && env.ddr.writes) {
    env.fault(std::to_string(env.ddr.writes) + " memory writes after the discard exit");
  }
  env.note("%llu memory writes after memory-ready", static_cast<unsigned long long>(env.ddr.writes));
  env.readback();
  clean_invalidate_all(env);
}

// Keep exit before memory-ready with a window line lost to a tag error, and bursts that end
// on it accepted around cycle 0
void exit_keep_lost(Env& env, int slices_log2) {
  if (!bring_up(env, true, slices_log2, false)) return;
  if (!backdoor_present()) {
    env.fault("the exit tests need the backdoor to find the window line that lost its tag");
    return;
  }
  const int slice = static_cast<int>((env.seed + 1) % (1u << slices_log2));
  static const int kLastIndex[] = {46, 63};
  const int last_index = kLastIndex[env.seed % 2];
  const CarWindow w = car_window(slices_log2, 1, 4, 0x5000000ULL + (env.seed << 26));
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  const uint64_t lost = car_losing_line(env, w, slices_log2, slice, kSets / 2 + last_index - 1);
  if (!lost) return;
  const uint64_t index = lost % 64;
  if (index < 4) {
    env.fault("the lost line is too close to the start of its page: the test lost its aim");
    return;
  }

  // Write boot data up to the lost line
  const uint64_t page_first = lost - index;
  std::vector<uint64_t> boot;
  for (uint64_t line = page_first; line < lost; line++) boot.push_back(line);
  if (!boot_writes(env, boot)) return;

  ExitRun run(env, slices_log2, env.cycle + kLead);
  const uint64_t zero = run.event.zero();
  run.gone_before(lost);
  const int lines = static_cast<int>(index) + 1;
  const uint64_t other_page = page_first + 64 < w.end() ? page_first + 64 : page_first - 64;

  // Read up to the lost line, alone and queued
  run.add(env.read(0, page_first * kLineBytes, 4 * lines - 1, 4, kBurstIncr, 1), 0, false,
          std::to_string(lines) + "-line read", false);
  run.add(env.read(1, other_page * kLineBytes, 255, 4, kBurstIncr, 1), -8, false, "64-line read",
          false);
  run.add(env.read(1, (lost - 1) * kLineBytes, 7, 4, kBurstIncr, 2), -1, true,
          "queued two-line read", false);
  run.add(env.read(1, (lost - 3) * kLineBytes, 15, 4, kBurstIncr, 3), 0, true,
          "queued four-line read", false);
  run.add(env.read(2, (lost - 1) * kLineBytes, 7, 4, kBurstIncr, 1), 1, false, "two-line read",
          false);

  // Write the lost line and its neighbours
  run.add(env.write(3, lost * kLineBytes + 32, 0, 4, kBurstIncr, 1), 0, false,
          "one-beat write with late data", true);
  run.add(env.write(4, lost * kLineBytes, 3, 4, kBurstIncr, 1), -1, false, "full-line write",
          false);
  run.add(env.write(4, (lost - 1) * kLineBytes, 3, 4, kBurstIncr, 2), 0, false,
          "full-line write", false);
  run.add(env.write(2, (lost - 2) * kLineBytes + 16, 0, 4, kBurstIncr, 3), 1, false,
          "one-beat write", false);

  // Exit in keep mode in cycle 0
  env.note("CAR_CMD.EXIT (keep) in cycle %llu", static_cast<unsigned long long>(zero));
  env.model.pin(zero);
  if (!env.apb_write_at(zero, reg::kCarCmd, reg::kCarExit)) {
    env.fault("CAR_CMD.EXIT refused or late");
    return;
  }
  env.model.car_end(zero + 1, true);
  env.run(zero + kLateData > env.cycle ? zero + kLateData - env.cycle : 0);
  run.release();
  const bool bounded = run.finish();
  if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
  if (bounded && !idle_within(env, 2000)) {
    env.fault("STATUS.IDLE stays clear after the keep exit with every burst answered and memory "
              "not ready: a request waits for memory");
  }

  // Let open bursts finish with memory ready, so that their answers are judged too
  if (!bounded) {
    env.note("raising memory-ready for the open bursts");
    env.set_mem_ready(true);
    if (!env.drain()) return;
  }
  const uint64_t reads_before = env.ddr.reads;
  run.judge();
  run.close();
  env.model.unpin(zero);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after the keep exit");

  // Raise memory-ready; the refused bursts must not read memory
  env.set_mem_ready(true);
  env.run(16);
  if (!env.drain()) return;
  if (env.ddr.reads > reads_before) {
    env.fault(std::to_string(env.ddr.reads - reads_before) + " memory reads after memory-ready " +
              "rose, with no burst open: a refused burst left a miss waiting for memory");
  }
  env.readback();
  clean_invalidate_all(env);
}

// Exit sweeps by seed: discard or flush with 1, 2 or 4 slices, then keep with a lost line
void test_win_car_exit(Env& env) {
  struct Shape {
    int exit_mode;
    int slices_log2;
    int ways;
  };
  static const Shape kShapes[] = {{kExitDiscard, 0, 1}, {kExitFlush, 1, 1}, {kExitDiscard, 2, 1},
                                  {kExitFlush, 0, 1},   {kExitDiscard, 1, 2}, {kExitFlush, 2, 1},
                                  {kExitKeep, 0, 1},    {kExitKeep, 2, 1}};
  const Shape& shape = kShapes[(env.seed - 1) % 8];
  if (shape.exit_mode == kExitKeep) {
    exit_keep_lost(env, shape.slices_log2);
  } else {
    exit_walk(env, shape.exit_mode, shape.slices_log2, shape.ways);
  }
}

// Stash windows

enum Kind { kOrdinary, kHeader, kPayload };
const char* const kKindNames[] = {"ordinary", "header", "payload"};

struct StashWindow {
  int radio = 0;
  uint64_t base = 0;
  int size_code = 0;
  int hdr = 1;
  int bufs = 16;
  int part = 3;
  bool enabled = false;

  uint64_t first() const { return base / kLineBytes; }
  uint64_t buf_lines() const { return 32ULL << size_code; }
  uint64_t end() const { return first() + buf_lines() * static_cast<uint64_t>(bufs); }
  bool inside(uint64_t line) const { return enabled && line >= first() && line < end(); }
  Kind kind(uint64_t line) const {
    if (!inside(line)) return kOrdinary;
    return (line - first()) % buf_lines() < static_cast<uint64_t>(hdr) ? kHeader : kPayload;
  }
  uint32_t cfg() const {
    return static_cast<uint32_t>(size_code) | (static_cast<uint32_t>(hdr) << 4) |
           (static_cast<uint32_t>(bufs) << 16) | (static_cast<uint32_t>(part) << 28) |
           (enabled ? kWindowEnable : 0);
  }
  uint16_t offset() const { return static_cast<uint16_t>(reg::kStashStride * radio); }
};

// What a hinted write must do: its kind and, for a header line, the window's partition
struct Outcome {
  Kind kind = kOrdinary;
  int part = 0;
  bool operator==(const Outcome& o) const { return kind == o.kind && part == o.part; }
};

std::string describe(const Outcome& o) {
  if (o.kind == kHeader) return std::string("header of partition ") + std::to_string(o.part);
  return kKindNames[o.kind];
}

// One register write that changes a window, and the lines it reclassifies
struct Change {
  const char* name;
  StashWindow before;
  StashWindow after;
  uint16_t addr;
  uint32_t value;
};

class StashRun {
 public:
  StashRun(Env& env, int slices_log2, int radio, int user_part, int read_part)
      : env_(env), slices_log2_(slices_log2), radio_(radio), user_part_(user_part),
        read_part_(read_part) {}

  // Drives the change once for each pair of handshake cycles, with the bursts queued or not,
  // and checks every line written
  void run(const Change& change, bool queued);
  void finish();
  int wrong = 0;
  int hinted = 0;
  int misclassified = 0;

 private:
  struct Hinted {
    size_t burst;
    uint64_t line;
    Outcome before;
    Outcome after;
    bool full;
  };
  using Picked = std::pair<uint64_t, std::pair<Outcome, Outcome>>;

  Outcome outcome(const StashWindow& w, uint64_t line) const {
    const Kind k = w.kind(line);
    return Outcome{k, k == kHeader ? w.part : user_part_};
  }
  void program(const StashWindow& w);
  void event(const Change& change, bool queued, int offset, const std::string& name);
  std::vector<Picked> pick(const Change& change, size_t count);
  // Fresh lines outside every window, `count` of them in one aligned block
  uint64_t fresh_plain(uint64_t count);
  void report(const std::string& text) {
    if (wrong++ < 16) env_.fault(text);
  }

  Env& env_;
  int slices_log2_;
  int radio_;
  int user_part_;
  int read_part_;
  std::set<uint64_t> used_;
  uint64_t next_plain_ = 0x340000000ULL / kLineBytes;
  size_t turn_ = 0;
  Aim aim_;
  // Hinted writes and misclassified ones by handshake cycle, queued or not
  std::map<std::pair<bool, int64_t>, std::pair<int, int>> tally_;
};

void StashRun::finish() {
  aim_.check(env_);
  for (bool queued : {true, false}) {
    std::string line;
    for (const auto& [key, count] : tally_) {
      if (key.first != queued) continue;
      line += " " + signed_text(key.second) + ":" + std::to_string(count.second) + "/" +
              std::to_string(count.first);
    }
    env_.note("%s hinted writes misclassified by cycle:%s", queued ? "queued" : "unqueued",
              line.c_str());
  }
}

void StashRun::program(const StashWindow& w) {
  StashWindow off = w;
  off.enabled = false;
  must_write(env_, reg::kStashCfg + w.offset(), off.cfg(), "STASHr_CFG off");
  write_addr(env_, reg::kStashBaseLo + w.offset(), w.base, "STASHr_BASE");
  if (w.enabled) must_write(env_, reg::kStashCfg + w.offset(), w.cfg(), "STASHr_CFG");
}

// Fresh lines whose outcome the change alters, taking each kind of change in turn
std::vector<StashRun::Picked> StashRun::pick(const Change& change, size_t count) {
  std::set<uint64_t> span;
  for (const StashWindow* w : {&change.before, &change.after}) {
    for (uint64_t line = w->first(); line < w->end(); line++) {
      if (!used_.count(line)) span.insert(line);
    }
  }
  std::map<std::pair<int, int>, std::vector<uint64_t>> groups;
  for (uint64_t line : span) {
    const Outcome a = outcome(change.before, line);
    const Outcome b = outcome(change.after, line);
    if (!(a == b)) groups[{a.kind * 8 + a.part, b.kind * 8 + b.part}].push_back(line);
  }
  std::vector<Picked> out;
  if (groups.empty()) return out;
  std::vector<std::vector<uint64_t>*> order;
  for (auto& [key, lines] : groups) order.push_back(&lines);
  for (size_t tries = 0; out.size() < count && tries < 4 * order.size() * count; tries++) {
    std::vector<uint64_t>& group = *order[turn_++ % order.size()];
    if (group.empty()) continue;
    const size_t index = env_.rng() % group.size();
    const uint64_t line = group[index];
    group.erase(group.begin() + static_cast<std::ptrdiff_t>(index));
    used_.insert(line);
    out.push_back({line, {outcome(change.before, line), outcome(change.after, line)}});
  }
  return out;
}

uint64_t StashRun::fresh_plain(uint64_t count) {
  const uint64_t first = (next_plain_ + count - 1) / count * count;
  next_plain_ = first + count;
  return first;
}

void StashRun::run(const Change& change, bool queued) {
  const std::string name = std::string(change.name) + (queued ? ", queued" : "");
  const int before = misclassified;
  const int count = hinted;
  for (int offset : {-6, -4, -2, -1, 0, 1, 3}) {
    if (env_.hung) return;
    event(change, queued, offset, name);
  }
  env_.note("%s: %d hinted writes, %d misclassified", name.c_str(), hinted - count,
            misclassified - before);
}

// Two hinted writes accepted in cycles `offset` and `offset` + 1 of the change, and a read in
// each of those cycles
void StashRun::event(const Change& change, bool queued, int offset, const std::string& name) {
  program(change.before);
  if (!env_.drain()) return;
  const int port = radio_ + 1;
  const auto lines = pick(change, 4);
  if (lines.size() < 4) {
    env_.fault(name + ": too few fresh lines change class");
    env_.hung = true;
    return;
  }

  // Mark the counters and the write log
  const auto occupied = occupancy(env_);
  const size_t write_mark = env_.ddr.write_log.size();
  std::array<int64_t, kParts> want{};
  Event event(env_, env_.cycle + kLead);
  const uint64_t zero = event.zero();
  std::vector<Hinted> writes;
  std::vector<std::pair<uint64_t, int>> plain;

  // Queue behind a write whose data waits and a long read
  if (queued) {
    const uint64_t line = fresh_plain(1);
    const uint64_t late = zero + 20 + env_.rng() % 50;
    event.add(env_.write(port, line * kLineBytes, 3, 4, kBurstIncr, 0, static_cast<uint8_t>(user_part_)),
              offset - 4, false, "plain write with late data", late);
    want[user_part_]++;
    plain.push_back({line, user_part_});
    const uint64_t first = fresh_plain(16);
    event.add(env_.read(port, first * kLineBytes, 63, 4, kBurstIncr, 0, static_cast<uint8_t>(read_part_)),
              offset - 6, false, "16-line read");
    want[read_part_] += 16;
    for (uint64_t i = 0; i < 16; i++) plain.push_back({first + i, read_part_});
  }

  // Issue hinted writes in consecutive cycles
  for (int i = 0; i < 2; i++) {
    const uint64_t line = lines[static_cast<size_t>(i)].first;
    const bool full = env_.rng() % 2 == 0;
    const uint8_t user = static_cast<uint8_t>(kStashHint | user_part_);
    TxnPtr t = full ? env_.write(port, line * kLineBytes, 3, 4, kBurstIncr, 1 + i, user)
                    : env_.write(port, line * kLineBytes + 16ULL * (env_.rng() % 4), 0, 4,
                                 kBurstIncr, 1 + i, user);
    event.add(t, offset + i, queued, full ? "hinted full-line write" : "hinted one-beat write");
    const auto& [was, becomes] = lines[static_cast<size_t>(i)].second;
    writes.push_back(Hinted{event.bursts.size() - 1, line, was, becomes, full});
  }

  // Read window lines, which the windows never affect
  for (int i = 0; i < 2; i++) {
    const uint64_t line = lines[static_cast<size_t>(2 + i)].first;
    event.add(env_.read(port, line * kLineBytes, 3, 4, kBurstIncr, 5, static_cast<uint8_t>(read_part_)),
              offset + i, queued, "read");
    want[read_part_]++;
    plain.push_back({line, read_part_});
  }

  // Change the window in cycle 0
  if (!env_.apb_write_at(zero, change.addr, change.value)) {
    env_.fault(name + ": register write refused or late");
    return;
  }
  if (!env_.drain()) return;
  aim_.record(event);
  if (!backdoor_present()) {
    env_.fault("the window tests need the backdoor to find a line's partition");
    env_.hung = true;
    return;
  }

  // Check each hinted line against the window of its handshake cycle
  for (const Hinted& h : writes) {
    hinted++;
    const Timed& t = event.bursts[h.burst];
    const int64_t at = event.accepted(t);
    const Outcome expect = at <= 0 ? h.before : h.after;
    want[expect.part] += expect.kind != kPayload;
    const int part = held_part(slices_log2_, h.line);
    const int written = writes_of(env_, h.line, write_mark);
    const uint64_t reads = reads_of(env_, h.line);
    Outcome got{kPayload, user_part_};
    std::string seen = "payload";
    if (part >= 0 && written == 0) {
      got = Outcome{part == user_part_ ? kOrdinary : kHeader, part};
      seen = describe(got);
    } else if (part >= 0 || written != 1) {
      seen = "held in partition " + std::to_string(part) + " with " + std::to_string(written) +
             " memory writes";
      got.part = -1;
    }
    const uint64_t want_reads = expect.kind == kPayload || h.full ? 0 : 1;
    auto& count = tally_[{queued, at}];
    count.first++;
    if (!(got == expect) || reads != want_reads) {
      count.second++;
      misclassified++;
      report(name + ": " + t.what + " of line " + hex(h.line) + " accepted in cycle " +
             signed_text(at) + " was " + seen + " with " + std::to_string(reads) +
             " memory reads, expected " + describe(expect) + " with " + std::to_string(want_reads));
    }
  }

  // Check that unhinted accesses allocate in their own partition
  for (const auto& [line, expect] : plain) {
    const int part = held_part(slices_log2_, line);
    if (part == expect) continue;
    report(name + ": line " + hex(line) + " of an access without a stash hint is held in partition " +
           std::to_string(part) + ", expected " + std::to_string(expect));
  }

  // Check occupancy through the counters
  const auto now = occupancy(env_);
  for (int p = 0; p < kParts; p++) {
    if (now[p] - occupied[p] == want[p]) continue;
    report(name + ", cycle " + signed_text(offset) + ": CNT_OCCUPANCY" + std::to_string(p) +
           " grew by " + std::to_string(now[p] - occupied[p]) + ", expected " +
           std::to_string(want[p]));
  }
}

// Run setup shared by the stash tests
struct StashSetup {
  int slices_log2;
  int radio;
  int user_part;
  int window_part;
  uint64_t base;
};

StashSetup stash_setup(Env& env) {
  StashSetup s;
  s.slices_log2 = env.seed == 1 ? 2 : static_cast<int>(env.seed % 3);
  s.radio = static_cast<int>((env.seed - 1) % 3);
  s.user_part = env.seed == 1 ? 0 : static_cast<int>(env.seed % 3);
  s.window_part = 3 + static_cast<int>((env.seed + 1) % 2);
  s.base = env.seed == 1 ? 0x890000000ULL : 0x890000000ULL + (env.seed << 28);
  return s;
}

// A window switched on and off and its layout and partition changed by STASHr_CFG, with the
// hinted writes of its radio accepted from six cycles before the write to four after it
void test_win_stash_cfg(Env& env) {
  const StashSetup s = stash_setup(env);
  if (!bring_up(env, true, s.slices_log2)) return;
  end_check_options().audit_required = true;
  StashRun run(env, s.slices_log2, s.radio, s.user_part, 7);
  env.note("radio %d, %d slices, hinted writes of partition %d", s.radio, 1 << s.slices_log2,
           s.user_part);

  uint64_t area = s.base;
  auto next_area = [&]() {
    const uint64_t base = area;
    area += 0x100000 + 3 * kPage;
    return base;
  };
  auto window = [&](bool enabled, int size_code, int hdr, int part) {
    StashWindow w;
    w.radio = s.radio;
    w.base = next_area();
    w.size_code = size_code;
    w.hdr = hdr;
    w.part = part;
    w.enabled = enabled;
    return w;
  };
  const int other_part = s.window_part == 3 ? 5 : 6;
  for (bool queued : {true, false}) {
    // Switch the window on and off
    StashWindow off = window(false, 0, 1, s.window_part);
    StashWindow on = off;
    on.enabled = true;
    run.run({"STASHr_CFG enable", off, on, static_cast<uint16_t>(reg::kStashCfg + on.offset()), on.cfg()},
            queued);
    on = window(true, 1, 2, s.window_part);
    off = on;
    off.enabled = false;
    run.run({"STASHr_CFG disable", on, off, static_cast<uint16_t>(reg::kStashCfg + on.offset()), off.cfg()},
            queued);

    // Lengthen and shorten the header
    StashWindow shorter = window(true, 0, 1, s.window_part);
    StashWindow longer = shorter;
    longer.hdr = 6;
    run.run({"STASHr_CFG.HDR_LINES 1 to 6", shorter, longer,
             static_cast<uint16_t>(reg::kStashCfg + shorter.offset()), longer.cfg()},
            queued);
    longer = window(true, 0, 8, s.window_part);
    shorter = longer;
    shorter.hdr = 2;
    run.run({"STASHr_CFG.HDR_LINES 8 to 2", longer, shorter,
             static_cast<uint16_t>(reg::kStashCfg + longer.offset()), shorter.cfg()},
            queued);

    // Grow the buffers
    StashWindow small = window(true, 0, 3, s.window_part);
    StashWindow large = small;
    large.size_code = 1;
    large.bufs = 12;
    run.run({"STASHr_CFG.BUF_SIZE 2 to 4 KiB", small, large,
             static_cast<uint16_t>(reg::kStashCfg + small.offset()), large.cfg()},
            queued);

    // Move the header lines to another partition
    StashWindow first = window(true, 0, 4, s.window_part);
    StashWindow second = first;
    second.part = other_part;
    run.run({"STASHr_CFG.PART", first, second, static_cast<uint16_t>(reg::kStashCfg + first.offset()),
             second.cfg()},
            queued);
  }
  run.finish();
  env.note("%d of %d hinted writes misclassified", run.misclassified, run.hinted);
  env.readback();
  clean_invalidate_all(env);
}

// A window moved by STASHr_BASE_LO and STASHr_BASE_HI, with the hinted writes of its radio
// accepted from six cycles before the write to four after it
void test_win_stash_base(Env& env) {
  const StashSetup s = stash_setup(env);
  if (!bring_up(env, true, s.slices_log2)) return;
  end_check_options().audit_required = true;
  StashRun run(env, s.slices_log2, s.radio, s.user_part, 7);
  env.note("radio %d, %d slices, hinted writes of partition %d", s.radio, 1 << s.slices_log2,
           s.user_part);
  uint64_t area = s.base;
  auto window_at = [&](uint64_t base) {
    StashWindow w;
    w.radio = s.radio;
    w.base = base;
    w.size_code = static_cast<int>(env.rng() % 2);
    w.hdr = 1 + static_cast<int>(env.rng() % 4);
    w.part = s.window_part;
    w.enabled = true;
    return w;
  };
  for (bool queued : {true, false}) {
    // Move the window within the low word
    StashWindow from = window_at(area);
    StashWindow to = from;
    to.base = from.base + 0x80000;
    run.run({"STASHr_BASE_LO", from, to, static_cast<uint16_t>(reg::kStashBaseLo + from.offset()),
             static_cast<uint32_t>(to.base)},
            queued);
    area += 0x100000 + 3 * kPage;

    // Move it up and down across 4 GiB
    for (int64_t step : {1LL << 32, -(1LL << 32)}) {
      from = window_at(step > 0 ? area : area + (1ULL << 32));
      to = from;
      to.base = from.base + static_cast<uint64_t>(step);
      run.run({step > 0 ? "STASHr_BASE_HI up" : "STASHr_BASE_HI down", from, to,
               static_cast<uint16_t>(reg::kStashBaseHi + from.offset()),
               static_cast<uint32_t>(to.base >> 32) & 0xFF},
              queued);
      area += 0x100000 + 3 * kPage;
    }
  }
  run.finish();
  env.note("%d of %d hinted writes misclassified", run.misclassified, run.hinted);
  env.readback();
  clean_invalidate_all(env);
}

TestRegistrar reg_car_keep("win_car_keep", test_win_car_keep);
TestRegistrar reg_car_base("win_car_base", test_win_car_base);
TestRegistrar reg_car_exit("win_car_exit", test_win_car_exit);
TestRegistrar reg_stash_cfg("win_stash_cfg", test_win_stash_cfg);
TestRegistrar reg_stash_base("win_stash_base", test_win_stash_base);

}  // namespace
