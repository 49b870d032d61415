// Random test of every feature at once

#include <algorithm>
#include <array>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <tuple>
#include <utility>
#include <vector>

#include "axi_util.h"
#include "run_args.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kStashPart0 = 4;
constexpr int kCarPart = 7;
constexpr int kExitKeep = 0;
constexpr int kExitFlush = 1;
constexpr int kExitDiscard = 2;
constexpr uint64_t kNever = ~0ULL >> 1;
constexpr int kEither = -1;

// A read can still merge into a fill whose memory read failed this long after the DDR model
// stops answering the line with errors
constexpr uint64_t kFillErrorTail = 1500;

// Address areas
constexpr uint64_t kHotTag = 0x400;
constexpr uint64_t kFreshTag = 0x6000;
constexpr uint64_t kRegionBase = 0x03000000;
constexpr int kRegionPages = 3;
constexpr uint64_t kHighPage = 0xF012345000ULL;
constexpr uint64_t kStashBase = 0x04000000;
constexpr uint64_t kStashArea = 0x40000;
constexpr uint64_t kCarArea = 0x08000000;
constexpr uint64_t kCarAreaBytes = 0x400000;
constexpr uint64_t kPageLines = 64;

const char* const kOpNames[] = {"none", "clean", "invalidate", "clean-and-invalidate"};
const char* const kScopeNames[] = {"range", "partition", "set/way", "all"};
const char* const kExitNames[] = {"keep", "flush", "discard"};

enum class Event {
  kMask,
  kShrinkPending,
  kScCfg,
  kCtrl,
  kKnobs,
  kStash,
  kFillError,
  kAudit,
  kMaint,
  kInjectDirty,
  kInjectClean,
  kInjectSingle,
  kInjectTag,
  kCarExit,
  kTight,
};

struct MaintPick {
  int op;
  int scope;
};

struct SegmentPlan {
  int slices_log2 = 2;
  bool plru = false;
  bool parallel = false;
  bool car = false;
  bool aw_after_w = false;
  std::vector<Event> events;
  std::vector<MaintPick> maint;
};

struct StashWindow {
  bool enabled = false;
  uint64_t base = 0;
  int size_code = 0;
  int hdr_lines = 1;
  int num_bufs = 1;
  int part = 0;

  uint64_t buf_bytes() const { return 2048ULL << size_code; }
  uint64_t buf_lines() const { return buf_bytes() / kLineBytes; }
  uint64_t first() const { return base / kLineBytes; }
  bool inside(uint64_t line) const {
    return enabled && line >= first() && line < first() + buf_lines() * num_bufs;
  }
  bool header(uint64_t line) const {
    return inside(line) && (line - first()) % buf_lines() < static_cast<uint64_t>(hdr_lines);
  }
};

struct CarState {
  bool live = false;
  bool locked = false;
  uint64_t base = 0;
  uint64_t size = 0;
  int ways = 0;
  int exit_mode = 0;

  uint64_t first() const { return base / kLineBytes; }
  uint64_t count() const { return size / kLineBytes; }
  bool contains(uint64_t line) const {
    return size != 0 && line >= first() && line < first() + count();
  }
};

// An uncorrectable word of a dirty line, found by a read at t0
struct Poison {
  uint64_t line = 0;
  int word = 0;
  uint64_t t0 = 0;
  // From here a read may find the word cleared or the line refetched
  uint64_t uncertain_from = kNever;
  // Reads issued after this cycle find no poison: an eviction wrote the line back, or an
  // invalidate removed it
  uint64_t closed_at = kNever;
  // B of every write-back of the line since t0; a read that overlaps one may find either
  std::vector<uint64_t> write_backs;
  // Writes that cover the whole word in one beat
  std::vector<TxnPtr> clearers;
};

// One access as the generator draws it, before it becomes a transaction
struct Access {
  bool write = false;
  uint64_t addr = 0;
  int len = 0;
  int size = 4;
  int burst = kBurstIncr;
  uint8_t user = 0;
  // 0 every strobe, 1 sparse, 2 none
  int strobes = 0;
  int id = -1;
};

class MixTest {
 public:
  explicit MixTest(Env& env) : env_(env) {}
  void run();

 private:
  // Plan
  std::vector<SegmentPlan> make_plan();
  void begin_segment(const SegmentPlan& plan, bool first);
  void end_segment_with_reset();
  void finish();
  void check_aim();
  void do_event(Event event);

  // Registers
  void mask(int part, uint32_t value);
  uint32_t random_mask();
  void write_ctrl();
  void count_retention();
  void note_latency();
  void program_stash(int r, bool enabled);
  void random_knobs();

  // Traffic
  int part_of(uint64_t line) const;
  bool allowed(const Access& a) const;
  std::set<uint64_t> lines_of(const Access& a) const;
  TxnPtr push(int port, const Access& a);
  bool draw(int port, Access* a);
  Access line_access(uint64_t line, bool hint);
  Access region_burst(uint64_t page_line);
  Access stash_access(int radio);
  void top_up();
  void traffic(uint64_t cycles);
  void tick(uint64_t cycles);
  bool quiet();
  void note_issue(const TxnPtr& t);
  void note_read_done(AxiTxn& t);
  uint64_t memory_reads_open() const;

  // Checks
  bool fill_error(uint64_t line, uint64_t from, uint64_t to) const;
  void process_events();
  int poison_beat(Poison& p, const BeatLanes& beat, const AxiTxn& t);
  void audit(const char* when);
  void expect_log(const char* what, int kind, int slice, int set, int way, uint64_t line,
                  int uncorrectable);

  // Events
  void car_boot();
  void car_exit();
  void maintenance(const MaintPick& pick);
  void inject_dirty();
  void inject_clean();
  void inject_single();
  void inject_tag();
  void fill_errors();
  void shrink_pending();
  void tight();
  bool free_way(int* slice, int* set, int* way);
  bool pick_held(HeldLine* out, bool dirty_first, bool retained_first = false);
  uint64_t fresh_line(int slice, int set);

  Env& env_;
  int segment_ = 0;
  int slices_log2_ = 2;
  bool plru_ = false;
  bool parallel_ = false;
  int limit_ = 4;
  std::array<uint32_t, 8> masks_{};
  std::array<uint32_t, 8> union_{};
  std::array<StashWindow, 3> stash_{};
  CarState car_;
  bool boot_ = false;

  // Line pools of the segment
  std::vector<uint64_t> hot_;
  std::vector<uint64_t> pages_;
  uint64_t fresh_tag_ = kFreshTag;
  // Lines that most of the traffic goes to for a while: absent lines of one partition while a
  // mask shrink waits for misses, or the few lines of a tight phase
  std::vector<uint64_t> focus_;
  int focus_pct_ = 0;

  // Traffic state
  std::array<std::vector<TxnPtr>, kNumPorts> open_;
  int depth_ = 4;
  // Lines of a running invalidate's scope, which traffic leaves alone
  std::function<bool(uint64_t)> quiet_scope_;
  int quiet_slice_ = -1;
  bool window_read_only_ = false;
  bool reads_only_ = false;
  bool track_during_ = false;
  std::set<uint64_t> touched_during_;
  std::set<uint64_t> accessed_;
  std::set<uint64_t> payload_only_;
  std::set<uint64_t> tainted_;
  uint64_t open_beats_base_ = 0;

  // Errors in play
  std::vector<Poison> poison_;
  std::vector<std::pair<uint64_t, uint64_t>> fill_off_;
  std::set<uint64_t> fill_lines_;
  // Clean commands, start and done: a write-back then leaves the line cached, clean and
  // poisoned
  std::vector<std::pair<uint64_t, uint64_t>> cleans_;

  // Tag entries at the last audit: (slice, set, way) to (line, partition)
  std::map<std::tuple<int, int, int>, std::pair<uint64_t, int>> snapshot_;

  // Retention counters at the last read, and the probe mode and pointer limit in force since
  bool ctrl_parallel_ = false;
  int ctrl_limit_ = 4;
  uint32_t last_inserts_ = 0;
  uint32_t last_hits_ = 0;

  // Run totals
  uint64_t ret_inserts_ = 0;
  uint64_t ret_hits_ = 0;
  // Retained lines and retained hits by probe mode (serial, parallel), and lines by pointer
  // limit
  std::array<uint64_t, 2> mode_inserts_{};
  std::array<uint64_t, 2> mode_hits_{};
  std::array<uint64_t, 5> limit_inserts_{};
  // Nonzero pointer limits written with a nonzero ALPHA, under which lines can be retained
  std::set<int> limits_tried_;
  int maint_done_ = 0;
  std::array<int, 4> scope_done_{};
  std::array<int, 4> op_done_{};
  int injections_ = 0;
  // Dirty, clean, single and tag injections
  std::array<int, 4> inject_kinds_{};
  uint64_t fill_slverr_ = 0;
  int lat_low_ = 1000;
  int lat_high_ = 0;
  int fill_error_lines_ = 0;
  int resets_ = 0;
  int exits_ = 0;
  int audits_ = 0;
  int shrink_pending_ = -1;
  uint64_t poison_slverr_ = 0;
  uint64_t poison_either_ = 0;
  uint64_t stash_writes_ = 0;
  uint64_t window_accesses_ = 0;
  uint64_t refused_ = 0;
  uint64_t mask_writes_ = 0;
};

// Plan

std::vector<SegmentPlan> MixTest::make_plan() {
  const uint64_t seed = env_.seed;
  const int segments = seed == 1 ? 2 : 2 + static_cast<int>(env_.rng() % 2);
  std::vector<SegmentPlan> plan(segments);
  static const int kSlices[] = {2, 1, 0};
  for (int k = 0; k < segments; k++) {
    SegmentPlan& s = plan[k];
    s.slices_log2 = kSlices[(seed + static_cast<uint64_t>(k)) % 3];
    s.plru = env_.rng() % 3 == 0;
    s.parallel = env_.rng() % 2 == 0;
    s.aw_after_w = env_.rng() % 5 == 0;
    s.events = {Event::kAudit, Event::kAudit, Event::kScCfg, Event::kScCfg, Event::kCtrl,
                Event::kCtrl,  Event::kMask,  Event::kMask,  Event::kMask,  Event::kKnobs,
                Event::kKnobs, Event::kFillError, Event::kStash,  Event::kTight};
  }

  // CAR in the first segment for most seeds, in the second for the rest
  const int car_segment = seed % 4 == 0 ? 1 : 0;
  plan[car_segment].car = true;
  plan[car_segment].events.push_back(Event::kCarExit);

  // Every scope and every operation at least once, over random segments. The first seed runs
  // in the CI tier, and its final clean is its command over the whole cache.
  std::vector<int> scopes = {kScopeRange, kScopePart, kScopeSetWay};
  std::vector<int> ops = {kOpClean, kOpInval, kOpCleanInval};
  if (seed != 1) {
    scopes.push_back(kScopeAll);
    ops.push_back(1 + static_cast<int>(env_.rng() % 3));
  }
  std::shuffle(scopes.begin(), scopes.end(), env_.rng);
  std::shuffle(ops.begin(), ops.end(), env_.rng);
  std::vector<MaintPick> picks;
  for (size_t i = 0; i < scopes.size(); i++) picks.push_back({ops[i], scopes[i]});
  picks.push_back({1 + static_cast<int>(env_.rng() % 3), kScopeRange});
  if (seed != 1) picks.push_back({1 + static_cast<int>(env_.rng() % 3), kScopeRange});
  for (const MaintPick& p : picks) plan[env_.rng() % segments].maint.push_back(p);

  // Injections, fill errors and the pending shrink, each at least once in the run
  const Event once[] = {Event::kInjectDirty,  Event::kInjectClean, Event::kInjectSingle,
                        Event::kInjectTag,    Event::kInjectTag,   Event::kShrinkPending,
                        Event::kFillError};
  for (Event e : once) plan[env_.rng() % segments].events.push_back(e);
  for (SegmentPlan& s : plan) {
    for (size_t i = 0; i < s.maint.size(); i++) s.events.push_back(Event::kMaint);
    std::shuffle(s.events.begin(), s.events.end(), env_.rng);

    // Keep the CAR exit in the second half, after the window has seen traffic
    auto exit = std::find(s.events.begin(), s.events.end(), Event::kCarExit);
    if (exit != s.events.end() && exit - s.events.begin() < static_cast<long>(s.events.size() / 2)) {
      std::iter_swap(exit, s.events.begin() + static_cast<long>(s.events.size() / 2) +
                               static_cast<long>(env_.rng() % (s.events.size() / 2)));
    }
  }
  return plan;
}

void MixTest::run() {
  EndCheckOptions& options = end_check_options();
  options.audit_required = true;
  options.masks_stable = false;

  // Hooks on every port: issue and read completion
  for (int p = 0; p < kNumPorts; p++) {
    PortBfm& bfm = *env_.port[p];
    auto issue = bfm.on_issue;
    bfm.on_issue = [this, issue](const TxnPtr& t) {
      note_issue(t);
      issue(t);
    };
    auto done = bfm.on_done;
    bfm.on_done = [this, done](const TxnPtr& t) {
      if (env_.model.refusal(*t) == 1) refused_++;
      if (!t->write) note_read_done(*t);
      done(t);

      // Count beats that a memory read error may explain
      if (t->write || env_.model.refusal(*t) != 0) return;
      const auto beats = burst_beats(t->addr, t->len, t->size, t->burst);
      for (size_t n = 0; n < beats.size() && n < t->rresp.size(); n++) {
        if (t->rresp[n] != kRespSlverr) continue;
        if (fill_error(line_of(beats[n].addr), t->t_issue, t->t_done)) fill_slverr_++;
      }
    };
  }
  env_.model.line_error_in = [this](uint64_t line, uint64_t from, uint64_t to) {
    if (fill_error(line, from, to)) return true;
    for (const Poison& p : poison_) {
      if (p.line == line) return true;
    }
    return false;
  };
  env_.ddr.log_events = true;

  // The run's CAR window and exit mode
  car_.exit_mode = static_cast<int>((env_.seed - 1) % 3);
  car_.ways = 1 + static_cast<int>(env_.rng() % 3);

  std::vector<SegmentPlan> plan = make_plan();
  env_.note("%zu segments, CAR exit in %s mode", plan.size(), kExitNames[car_.exit_mode]);
  for (size_t k = 0; k < plan.size() && !env_.hung; k++) {
    segment_ = static_cast<int>(k);
    begin_segment(plan[k], k == 0);
    // The backdoor registers each slice on a clock edge, so it is known once the block is up
    if (k == 0 && !backdoor_present()) {
      env_.fault("the test audits the slices through the backdoor, which this build lacks");
      return;
    }
    size_t maint_next = 0;
    for (Event e : plan[k].events) {
      if (env_.hung) break;
      traffic(300 + env_.rng() % 700);
      if (e == Event::kMaint) {
        if (maint_next < plan[k].maint.size()) maintenance(plan[k].maint[maint_next++]);
        continue;
      }
      do_event(e);
    }
    if (car_.live && !env_.hung) car_exit();
    if (k + 1 < plan.size() && !env_.hung) end_segment_with_reset();
  }
  if (!env_.hung) finish();
}

void MixTest::do_event(Event event) {
  switch (event) {
    case Event::kMask: {
      const int part = static_cast<int>(env_.rng() % 8);
      const uint32_t value = random_mask();
      env_.note("PART_MASK%d to %04x under traffic", part, value);
      mask(part, value);
      break;
    }
    case Event::kShrinkPending:
      shrink_pending();
      break;
    case Event::kScCfg: {
      // Draw a limit other than the one in force, so that the limit changes at every event
      count_retention();
      limit_ = (limit_ + 1 + static_cast<int>(env_.rng() % 4)) % 5;
      const int pick = static_cast<int>(env_.rng() % 4);
      const uint32_t alpha = pick == 0 ? 0 : pick == 1 ? 63 : static_cast<uint32_t>(env_.rng() % 64);
      env_.note("SC_CFG: SCT_LIMIT %d, ALPHA %u", limit_, alpha);
      must_write(env_, reg::kScCfg, alpha | (static_cast<uint32_t>(limit_) << 8), "SC_CFG");
      ctrl_limit_ = limit_;
      if (alpha != 0 && limit_ != 0) limits_tried_.insert(limit_);
      break;
    }
    case Event::kCtrl:
      parallel_ = !parallel_;
      if (env_.rng() % 3 == 0) plru_ = !plru_;
      env_.note("CTRL: %s probes, %s", parallel_ ? "parallel" : "serial", plru_ ? "PLRU" : "SRRIP");
      write_ctrl();
      break;
    case Event::kKnobs:
      random_knobs();
      break;
    case Event::kStash: {
      if (!quiet()) return;
      for (int r = 0; r < 3; r++) program_stash(r, env_.rng() % 4 != 0);
      break;
    }
    case Event::kFillError:
      fill_errors();
      break;
    case Event::kAudit:
      audit("between events");
      break;
    case Event::kInjectDirty:
      inject_dirty();
      break;
    case Event::kInjectClean:
      inject_clean();
      break;
    case Event::kInjectSingle:
      inject_single();
      break;
    case Event::kInjectTag:
      inject_tag();
      break;
    case Event::kCarExit:
      if (car_.live) car_exit();
      break;
    case Event::kTight:
      tight();
      break;
    case Event::kMaint:
      break;
  }
}

// Segments

void MixTest::begin_segment(const SegmentPlan& plan, bool first) {
  slices_log2_ = plan.slices_log2;
  plru_ = plan.plru;
  parallel_ = plan.parallel;
  limit_ = 4;

  // A CAR segment starts with memory-ready low. The power-up reset lasts 8 cycles and a reset
  // in mid-traffic 2 to 8, unless +first_reset or +mid_reset gives the length. One cycle is
  // left to +mid_reset (seed 13), because the error log's assertions fail after a one-cycle
  // reset while the log holds an error, as it does at every reset here, and the run would
  // stop there.
  int reset_cycles = first ? 8 : 2 + static_cast<int>(env_.rng() % 7);
  const std::string arg = run_plusarg(first ? "first_reset" : "mid_reset");
  if (!arg.empty()) reset_cycles = std::max(1, atoi(arg.c_str()));
  env_.set_mem_ready(!plan.car);
  env_.reset(reset_cycles);
  if (!first) resets_++;
  last_inserts_ = 0;
  last_hits_ = 0;
  env_.ddr.knobs.aw_after_w = plan.aw_after_w;
  env_.ddr.events.clear();
  open_beats_base_ = 2 * env_.ddr.reads - env_.ddr.r_busy;
  for (auto& list : open_) list.clear();
  poison_.clear();
  for (uint64_t line : fill_lines_) env_.ddr.set_error(line, false, env_.cycle);
  fill_lines_.clear();
  fill_off_.clear();
  cleans_.clear();
  snapshot_.clear();
  payload_only_.clear();
  tainted_.clear();
  masks_.fill(0xFFFF);
  union_.fill(0xFFFF);
  car_.live = false;
  car_.locked = false;
  car_.size = 0;
  for (StashWindow& s : stash_) s.enabled = false;

  // Accesses offered in the first cycle after reset
  for (auto& bfm : env_.port) bfm->knobs = PortKnobs{};
  hot_.clear();
  const uint64_t line_a = (kHotTag << 9) + env_.rng() % 512;
  const uint64_t line_b = kRegionBase / kLineBytes + env_.rng() % (kRegionPages * kPageLines);
  const int port_a = static_cast<int>(env_.rng() % kNumPorts);
  const int port_b = static_cast<int>(env_.rng() % kNumPorts);
  TxnPtr rd = env_.read(port_a, line_a * kLineBytes, 3, 4, kBurstIncr, -1,
                        static_cast<uint8_t>(part_of(line_a)));
  TxnPtr wr = env_.write(port_b, line_b * kLineBytes, 3, 4, kBurstIncr, -1,
                         static_cast<uint8_t>(part_of(line_b)));
  accessed_.insert(line_a);
  accessed_.insert(line_b);
  env_.note("segment %d: %d slices, %s, %s probes, memory %s, after a %s reset of %d cycles",
            segment_, 1 << slices_log2_, plru_ ? "PLRU" : "SRRIP", parallel_ ? "parallel" : "serial",
            plan.car ? "not ready (CAR boot)" : "ready", first ? "power-up" : "mid-traffic",
            reset_cycles);
  if (!env_.wait_init()) return;
  if (!env_.drain()) return;
  if (rd->t_issue != env_.reset_release || wr->t_issue != env_.reset_release) {
    env_.fault("the accesses offered in the first cycle after reset were not issued then");
  }
  if (rd->t_accept > env_.reset_release + 600 || wr->t_accept > env_.reset_release + 600) {
    env_.fault("an access offered in the first cycle after reset waited over 600 cycles");
  }
  env_.note("first accesses after reset accepted %llu and %llu cycles after it",
            static_cast<unsigned long long>(rd->t_accept - env_.reset_release),
            static_cast<unsigned long long>(wr->t_accept - env_.reset_release));

  // Configure
  if (!must_write(env_, reg::kCtrl, static_cast<uint32_t>(slices_log2_) << reg::kCtrlSlicesShift,
                  "CTRL.SLICES")) {
    return;
  }
  write_ctrl();
  must_write(env_, reg::kScCfg, 13u | (4u << 8), "SC_CFG");
  ctrl_limit_ = limit_;
  limits_tried_.insert(limit_);
  must_write(env_, reg::kIrqEnable, reg::kIrqErr | reg::kIrqMaintDone, "IRQ_ENABLE");
  for (int part = 0; part < 8; part++) {
    if (env_.rng() % 3 == 0) mask(part, random_mask());
  }

  // Hot sets: three in every enabled slice, each with more lines than ways
  const int slices = 1 << slices_log2_;
  const int base_set = 32 + static_cast<int>(env_.rng() % 400);
  for (int slice = 0; slice < slices; slice++) {
    for (int k = 0; k < 3; k++) {
      const int set = (base_set + 37 * k + 11 * slice) % 512;
      for (uint64_t line : slice_set_lines(slices_log2_, slice, set, 24,
                                           kHotTag + static_cast<uint64_t>(segment_) * 0x100)) {
        hot_.push_back(line);
      }
    }
  }
  pages_.clear();
  for (int k = 0; k < kRegionPages; k++) pages_.push_back(kRegionBase / kLineBytes + k * kPageLines);
  pages_.push_back(kHighPage / kLineBytes);
  env_.note("%zu hot lines in %d sets per slice from set %d, %zu pages of bursts", hot_.size(), 3,
            base_set, pages_.size());

  // Stash windows on the three radios
  for (int r = 0; r < 3; r++) program_stash(r, true);
  random_knobs();
  if (plan.car) car_boot();
}

void MixTest::end_segment_with_reset() {
  // Leave an error in the log at the reset: a read of an absent line that memory answers with
  // an error
  const uint64_t hot = hot_[env_.rng() % hot_.size()];
  const uint64_t failing = fresh_line(slice_of(hot, slices_log2_), static_cast<int>(hot % kScSets));
  env_.ddr.set_error(failing, true, env_.cycle, 3);
  fill_lines_.insert(failing);
  env_.read(static_cast<int>(env_.rng() % kNumPorts), failing * kLineBytes, 3, 4, kBurstIncr, -1,
            static_cast<uint8_t>(part_of(failing)));

  // Sometimes the reset lands in a maintenance walk. The walk keeps every written byte, as an
  // invalidate under write traffic would not.
  top_up();
  traffic(200 + env_.rng() % 1500);
  if (env_.rng() % 2 == 0 && !env_.hung) {
    MaintOp cmd;
    cmd.op = env_.rng() % 2 ? kOpClean : kOpCleanInval;
    cmd.scope = kScopeAll;
    if (env_.rng() % 2) {
      cmd.scope = kScopeRange;
      cmd.first = kRegionBase;
      cmd.last = kRegionBase + kRegionPages * 4096 - 1;
    }
    env_.note("%s by %s started just before the reset", kOpNames[cmd.op], kScopeNames[cmd.scope]);
    maint_begin(env_, cmd);
    traffic(50 + env_.rng() % 600);
  }
  const ErrLog log = read_err_log(env_);
  env_.note("reset in mid-traffic; the error log holds %s, %u corrected and %u uncorrectable",
            describe(log).c_str(), log.corrected(), log.uncorrectable());
  count_retention();
}

void MixTest::finish() {
  if (!quiet()) return;
  for (uint64_t line : fill_lines_) env_.ddr.set_error(line, false, env_.cycle);
  fill_lines_.clear();
  count_retention();
  audit("before the final clean");

  // Final clean of the whole cache: DRAM then holds every byte written
  env_.note("final clean of the whole cache");
  MaintOp cmd;
  cmd.op = kOpClean;
  cmd.scope = kScopeAll;
  const auto [start, done] = maint_run(env_, cmd, "final clean");
  if (!done || !quiet()) return;
  scope_done_[kScopeAll]++;
  op_done_[kOpClean]++;
  const auto& touched = env_.model.touched_lines();
  const std::vector<uint64_t> lines(touched.begin(), touched.end());
  const int bad = dram_check_between(env_, lines, env_.cycle, env_.cycle, "after the final clean");
  env_.note("DRAM image checked after the final clean: %zu lines, %d bad bytes", lines.size(), bad);
  int dirty = 0;
  for (const HeldLine& h : held_lines(slices_log2_)) dirty += h.dirty ? 1 : 0;
  if (dirty) {
    char buf[120];
    snprintf(buf, sizeof(buf), "%d dirty lines stay after a clean of the whole cache with the ports quiet",
             dirty);
    env_.fault(buf);
  }
  audit("after the final clean");
  if (env_.seed % 2 == 0) clean_invalidate_all(env_);

  env_.note("run: %d resets, %d maintenance commands, %d injections, %d CAR exits, %d audits, "
            "%d lines with fill errors, %llu mask writes",
            resets_, maint_done_, injections_, exits_, audits_, fill_error_lines_,
            static_cast<unsigned long long>(mask_writes_));
  env_.note("run: %llu stash writes, %llu CAR window accesses, %llu refused bursts, poisoned beats "
            "%llu SLVERR and %llu free, mask shrunk with %d memory reads open",
            static_cast<unsigned long long>(stash_writes_),
            static_cast<unsigned long long>(window_accesses_),
            static_cast<unsigned long long>(refused_),
            static_cast<unsigned long long>(poison_slverr_),
            static_cast<unsigned long long>(poison_either_), shrink_pending_);
  env_.note("run: %llu lines retained, %llu retained hits, %llu reads and %llu writes",
            static_cast<unsigned long long>(ret_inserts_), static_cast<unsigned long long>(ret_hits_),
            static_cast<unsigned long long>(env_.reads_done),
            static_cast<unsigned long long>(env_.writes_done));
  check_aim();
}

// A run that missed one of its features has lost its aim and fails
void MixTest::check_aim() {
  env_.note("run: serial probes %llu lines retained and %llu retained hits, parallel %llu and %llu",
            static_cast<unsigned long long>(mode_inserts_[0]),
            static_cast<unsigned long long>(mode_hits_[0]),
            static_cast<unsigned long long>(mode_inserts_[1]),
            static_cast<unsigned long long>(mode_hits_[1]));
  env_.note("run: lines retained under SCT_LIMIT 0 to 4: %llu %llu %llu %llu %llu",
            static_cast<unsigned long long>(limit_inserts_[0]),
            static_cast<unsigned long long>(limit_inserts_[1]),
            static_cast<unsigned long long>(limit_inserts_[2]),
            static_cast<unsigned long long>(limit_inserts_[3]),
            static_cast<unsigned long long>(limit_inserts_[4]));
  env_.note("run: commands by scope %d %d %d %d, by operation %d %d %d, injections %d %d %d %d, "
            "%llu beats with a memory read error, memory latency %d to %d",
            scope_done_[0], scope_done_[1], scope_done_[2], scope_done_[3], op_done_[1],
            op_done_[2], op_done_[3], inject_kinds_[0], inject_kinds_[1], inject_kinds_[2],
            inject_kinds_[3], static_cast<unsigned long long>(fill_slverr_), lat_low_, lat_high_);
  std::vector<std::string> missed;
  for (int parallel = 0; parallel < 2; parallel++) {
    if (mode_inserts_[parallel] == 0 || mode_hits_[parallel] == 0) {
      missed.push_back(std::string("a retained line and a retained hit with ") +
                       (parallel ? "parallel" : "serial") + " probes");
    }
  }
  if (limits_tried_.size() < 2) {
    missed.push_back("change of SCT_LIMIT between two nonzero values with a nonzero ALPHA");
  }
  if (shrink_pending_ < 32) missed.push_back("a mask shrunk to one way with 32 memory reads open");
  if (stash_writes_ == 0) missed.push_back("a hinted write inside its radio's window");
  if (exits_ != 1 || window_accesses_ == 0 || refused_ == 0) {
    missed.push_back("CAR boot traffic, refused accesses and one exit");
  }
  for (int scope = 0; scope < 4; scope++) {
    if (scope_done_[scope] == 0) missed.push_back(std::string("a command by ") + kScopeNames[scope]);
  }
  for (int op = 1; op < 4; op++) {
    if (op_done_[op] == 0) missed.push_back(std::string("a ") + kOpNames[op] + " command");
  }
  static const char* const kInjectNames[] = {"dirty line", "clean line", "single error", "tag"};
  for (int k = 0; k < 4; k++) {
    if (inject_kinds_[k] == 0) missed.push_back(std::string("a ") + kInjectNames[k] + " injection");
  }
  if (fill_slverr_ == 0) missed.push_back("a read answered SLVERR after a memory read error");
  if (lat_low_ > 60 || lat_high_ < 400) missed.push_back("memory latencies of 60 and 400 cycles");
  if (resets_ == 0) missed.push_back("a reset in mid-traffic");
  for (const std::string& what : missed) env_.fault("the run lost its aim: no " + what);
}

// Registers

void MixTest::mask(int part, uint32_t value) {
  set_mask(env_, part, value);
  masks_[part] = value;
  union_[part] |= value;
  mask_writes_++;
}

uint32_t MixTest::random_mask() {
  switch (env_.rng() % 6) {
    case 0:
      return 1u << (env_.rng() % kScWays);
    case 1:
      return (1u << (env_.rng() % kScWays)) | (1u << (env_.rng() % kScWays));
    case 2:
      return 0xFFFF;
    case 3:
      return 0xFFu << (8 * (env_.rng() % 2));
    default: {
      const uint32_t value = static_cast<uint32_t>(env_.rng() & 0xFFFF);
      return value ? value : 0x8000;
    }
  }
}

void MixTest::write_ctrl() {
  count_retention();
  must_write(env_, reg::kCtrl, ctrl_word(slices_log2_, plru_, true, parallel_), "CTRL");
  ctrl_parallel_ = parallel_;
}

// Add the retention counters' steps since the last read to the mode and limit in force
void MixTest::count_retention() {
  bool err = false;
  const uint32_t inserts = env_.apb_read(reg::kCntRetInserts, &err);
  const uint32_t hits = env_.apb_read(reg::kCntRetHits, &err);
  const uint32_t new_inserts = inserts - last_inserts_;
  const uint32_t new_hits = hits - last_hits_;
  last_inserts_ = inserts;
  last_hits_ = hits;
  ret_inserts_ += new_inserts;
  ret_hits_ += new_hits;
  mode_inserts_[ctrl_parallel_ ? 1 : 0] += new_inserts;
  mode_hits_[ctrl_parallel_ ? 1 : 0] += new_hits;
  limit_inserts_[ctrl_limit_] += new_inserts;
}

void MixTest::note_latency() {
  lat_low_ = std::min(lat_low_, env_.ddr.knobs.lat_min);
  lat_high_ = std::max(lat_high_, env_.ddr.knobs.lat_max);
}

void MixTest::program_stash(int r, bool enabled) {
  StashWindow& s = stash_[r];
  s.base = kStashBase + kStashArea * static_cast<uint64_t>(r);
  s.size_code = static_cast<int>(env_.rng() % 4);
  s.hdr_lines = 1 + static_cast<int>(env_.rng() % 8);
  s.num_bufs = 1 + static_cast<int>(env_.rng() % 8);
  s.part = kStashPart0 + r;
  const uint16_t cfg_addr = static_cast<uint16_t>(reg::kStashCfg + reg::kStashStride * r);
  must_write(env_, cfg_addr, (1u << 4) | (1u << 16), "STASHr_CFG off");
  write_addr(env_, static_cast<uint16_t>(reg::kStashBaseLo + reg::kStashStride * r), s.base,
             "STASHr_BASE");
  const uint32_t cfg = static_cast<uint32_t>(s.size_code) |
                       (static_cast<uint32_t>(s.hdr_lines) << 4) |
                       (static_cast<uint32_t>(s.num_bufs) << 16) |
                       (static_cast<uint32_t>(s.part) << 28) | (enabled ? 1u << 31 : 0u);
  must_write(env_, cfg_addr, cfg, "STASHr_CFG");
  s.enabled = enabled;
  env_.note("radio %d window %010llx %s: %d buffers of %llu bytes, %d header lines, partition %d", r,
            static_cast<unsigned long long>(s.base), enabled ? "on" : "off", s.num_bufs,
            static_cast<unsigned long long>(s.buf_bytes()), s.hdr_lines, s.part);
}

void MixTest::random_knobs() {
  const int gap = static_cast<int>(env_.rng() % 30);
  const int stall = env_.rng() % 6 == 0 ? 85 : static_cast<int>(env_.rng() % 60);
  for (auto& bfm : env_.port) {
    bfm->knobs.ar_gap = gap;
    bfm->knobs.aw_gap = gap;
    bfm->knobs.w_gap = static_cast<int>(env_.rng() % 30);
    bfm->knobs.r_stall = stall;
    bfm->knobs.b_stall = static_cast<int>(env_.rng() % 60);
    bfm->knobs.w_first = static_cast<int>(env_.rng() % 30);
  }
  DdrKnobs& d = env_.ddr.knobs;
  switch (env_.rng() % 4) {
    case 0:
      d.lat_min = d.lat_max = 60;
      break;
    case 1:
      d.lat_min = d.lat_max = 400;
      break;
    case 2:
      d.lat_min = 60;
      d.lat_max = 400;
      break;
    default:
      d.lat_min = 100 + static_cast<int>(env_.rng() % 200);
      d.lat_max = d.lat_min + static_cast<int>(env_.rng() % 100);
      break;
  }
  d.ar_stall = static_cast<int>(env_.rng() % 40);
  d.aw_stall = static_cast<int>(env_.rng() % 40);
  d.w_stall = static_cast<int>(env_.rng() % 40);
  if (env_.rng() % 4 == 0) {
    // Write-backs wait in their buffers
    d.aw_stall = 60 + static_cast<int>(env_.rng() % 15);
    d.w_stall = 60 + static_cast<int>(env_.rng() % 15);
  }
  d.interleave = env_.rng() % 2 == 0;
  if (env_.rng() % 3 == 0) {
    d.b_lat_min = 60;
    d.b_lat_max = 300;
  } else {
    d.b_lat_min = d.b_lat_max = 0;
  }
  depth_ = 2 + static_cast<int>(env_.rng() % 6);
  note_latency();
  env_.note("knobs: memory latency %d to %d, manager stalls %d/%d/%d%%, R stall %d%%, %d open per "
            "port", d.lat_min, d.lat_max, d.ar_stall, d.aw_stall, d.w_stall, stall, depth_);
}

// Traffic

int MixTest::part_of(uint64_t line) const {
  const uint64_t addr = line * kLineBytes;
  if (addr >= kCarArea && addr < kCarArea + kCarAreaBytes) return kCarPart;
  if (addr >= kStashBase && addr < kStashBase + 3 * kStashArea) {
    return kStashPart0 + static_cast<int>((addr - kStashBase) / kStashArea);
  }
  const uint64_t x = (line / kPageLines + 1) * 0x9E3779B97F4A7C15ULL;
  return static_cast<int>(x >> 62);
}

std::set<uint64_t> MixTest::lines_of(const Access& a) const {
  std::set<uint64_t> out;
  for (const BeatLanes& b : burst_beats(a.addr, a.len, a.size, a.burst)) out.insert(line_of(b.addr));
  return out;
}

bool MixTest::allowed(const Access& a) const {
  for (uint64_t line : lines_of(a)) {
    if (quiet_scope_ && quiet_scope_(line)) return false;
    if (quiet_slice_ >= 0 && slice_of(line, slices_log2_) == quiet_slice_) return false;
    if (!a.write) continue;
    if (window_read_only_ && car_.contains(line)) return false;
    if (reads_only_ && !(car_.live && car_.contains(line))) return false;
  }
  return true;
}

TxnPtr MixTest::push(int port, const Access& a) {
  TxnPtr t = a.write ? env_.write(port, a.addr, a.len, a.size, a.burst, a.id, a.user, a.strobes == 0)
                     : env_.read(port, a.addr, a.len, a.size, a.burst, a.id,
                                 static_cast<uint8_t>(a.user & 7));
  if (a.write && a.strobes == 2) {
    for (uint16_t& s : t->wstrb) s = 0;
  }
  return t;
}

Access MixTest::line_access(uint64_t line, bool hint) {
  Access a;
  a.user = static_cast<uint8_t>(part_of(line) | (hint ? 8 : 0));
  a.id = env_.rng() % 4 == 0 ? static_cast<int>(env_.rng() % 64) : static_cast<int>(env_.rng() % 8);
  const uint64_t base = line * kLineBytes;
  const int pick = static_cast<int>(env_.rng() % 100);
  if (pick < 12) {
    // Whole line, in INCR or WRAP order
    a.write = true;
    a.len = 3;
    a.burst = env_.rng() % 3 == 0 ? kBurstWrap : kBurstIncr;
    a.addr = base + (a.burst == kBurstWrap ? 16 * (env_.rng() % 4) : 0);
    return a;
  }
  if (pick < 30) {
    // Some beats, sparse strobes
    a.write = true;
    const uint64_t offset = (env_.rng() % 4) * 16;
    a.addr = base + offset;
    a.len = static_cast<int>(env_.rng() % ((kLineBytes - offset) / 16));
    a.strobes = 1;
    return a;
  }
  if (pick < 40) {
    // Narrow beats
    a.write = true;
    a.size = static_cast<int>(env_.rng() % 4);
    const uint64_t bytes = 1ULL << a.size;
    const uint64_t offset = (env_.rng() % kLineBytes) & ~(bytes - 1);
    const int room = static_cast<int>((kLineBytes - offset) / bytes);
    a.addr = base + offset;
    a.len = static_cast<int>(env_.rng() % std::min(room, 8));
    a.strobes = env_.rng() % 4 == 0 ? 1 : 0;
    return a;
  }
  if (pick < 44) {
    a.write = true;
    a.burst = kBurstFixed;
    a.size = static_cast<int>(env_.rng() % 5);
    a.addr = base + ((env_.rng() % kLineBytes) & ~((1ULL << a.size) - 1));
    a.len = static_cast<int>(env_.rng() % 8);
    return a;
  }
  if (pick < 46) {
    a.write = true;
    a.addr = base + 16 * (env_.rng() % 4);
    a.strobes = 2;
    return a;
  }
  if (pick < 56) {
    static const int kLens[] = {1, 3, 7, 15};
    a.burst = kBurstWrap;
    a.len = kLens[env_.rng() % 4];
    a.size = static_cast<int>(env_.rng() % 5);
    while ((a.len + 1) << a.size > kLineBytes) a.size--;
    a.addr = base + ((env_.rng() % kLineBytes) & ~((1ULL << a.size) - 1));
    return a;
  }
  if (pick < 61) {
    a.burst = kBurstFixed;
    a.size = static_cast<int>(env_.rng() % 5);
    a.addr = base + ((env_.rng() % kLineBytes) & ~((1ULL << a.size) - 1));
    a.len = static_cast<int>(env_.rng() % 8);
    return a;
  }
  a.size = static_cast<int>(env_.rng() % 5);
  const uint64_t bytes = 1ULL << a.size;
  const uint64_t offset = (env_.rng() % kLineBytes) & ~(bytes - 1);
  const int room = static_cast<int>((kLineBytes - offset) / bytes);
  a.addr = base + offset;
  a.len = static_cast<int>(env_.rng() % room);
  return a;
}

// A burst inside one page: INCR over several lines, WRAP that can visit its first line twice,
// or FIXED
Access MixTest::region_burst(uint64_t page_line) {
  Access a;
  a.user = static_cast<uint8_t>(part_of(page_line));
  a.id = static_cast<int>(env_.rng() % 8);
  a.write = env_.rng() % 100 < 45;
  const uint64_t page = page_line * kLineBytes;
  const int pick = static_cast<int>(env_.rng() % 10);
  if (pick < 6) {
    a.size = env_.rng() % 4 == 0 ? static_cast<int>(env_.rng() % 4) : 4;
    a.addr = page + (env_.rng() % 4096);
    if (env_.rng() % 2) a.addr &= ~((1ULL << a.size) - 1);
    a.len = page_len(a.addr, static_cast<int>(env_.rng() % 64), a.size);
  } else if (pick < 9) {
    static const int kLens[] = {1, 3, 7, 15};
    a.burst = kBurstWrap;
    a.size = 4;
    a.len = kLens[env_.rng() % 4];
    a.addr = page + ((env_.rng() % 4096) & ~15ULL);
  } else {
    a.burst = kBurstFixed;
    a.size = static_cast<int>(env_.rng() % 5);
    a.addr = page + ((env_.rng() % 4096) & ~((1ULL << a.size) - 1));
    a.len = static_cast<int>(env_.rng() % 16);
  }
  a.strobes = a.write && env_.rng() % 3 == 0 ? 1 : 0;
  return a;
}

// A radio's access to its ring: hinted header and payload writes, and reads
Access MixTest::stash_access(int radio) {
  const int r = env_.rng() % 10 == 0 ? static_cast<int>(env_.rng() % 3) : radio;
  const StashWindow& s = stash_[r];
  const uint64_t buf = env_.rng() % (static_cast<uint64_t>(s.num_bufs) + (env_.rng() % 8 == 0));
  const uint64_t buf_line = s.first() + buf * s.buf_lines();
  const bool header = env_.rng() % 2 == 0;
  const uint64_t line = header ? buf_line + env_.rng() % s.hdr_lines
                               : buf_line + s.hdr_lines + env_.rng() % (s.buf_lines() - s.hdr_lines);
  if (env_.rng() % 5 == 0) return line_access(line, false);
  Access a = line_access(line, true);
  if (!a.write) {
    a.write = true;
    a.burst = kBurstIncr;
    a.size = 4;
    a.addr = line * kLineBytes;
    a.len = 3;
    a.strobes = 0;
  }
  // Payload often comes in bursts of a few whole lines
  if (!header && env_.rng() % 2 == 0) {
    a.burst = kBurstIncr;
    a.size = 4;
    a.addr = line * kLineBytes;
    a.len = page_len(a.addr, 4 * (1 + static_cast<int>(env_.rng() % 4)) - 1, 4);
    a.strobes = 0;
  }
  return a;
}

bool MixTest::draw(int port, Access* a) {
  const bool radio = port >= 1 && port <= 3;
  for (int attempt = 0; attempt < 8; attempt++) {
    const int pick = static_cast<int>(env_.rng() % 100);
    if (!focus_.empty() && pick < focus_pct_) {
      *a = line_access(focus_[env_.rng() % focus_.size()], false);
    } else if (!poison_.empty() && pick % 5 == 0) {
      // Poisoned lines stay in reach of the traffic, mostly read
      const uint64_t line = poison_[env_.rng() % poison_.size()].line;
      *a = line_access(line, false);
      if (a->write && env_.rng() % 4 != 0) {
        a->write = false;
        a->burst = kBurstIncr;
        a->size = 4;
        a->addr = line * kLineBytes;
        a->len = 3;
      }
    } else if (boot_) {
      // Before memory-ready: mostly the window, some refused accesses elsewhere
      if (pick < 80) {
        *a = line_access(car_.first() + env_.rng() % car_.count(), radio && env_.rng() % 2);
      } else {
        *a = line_access(hot_[env_.rng() % hot_.size()], false);
      }
    } else if (car_.size != 0 && pick < (car_.live ? (radio ? 30 : 10) : 5)) {
      // The window while it is live, and its lines as ordinary ones after the exit
      *a = line_access(car_.first() + env_.rng() % car_.count(), radio);
    } else if (radio && pick < 60) {
      *a = stash_access(port - 1);
    } else if (pick < 80) {
      *a = line_access(hot_[env_.rng() % hot_.size()], env_.rng() % 8 == 0);
    } else {
      *a = region_burst(pages_[env_.rng() % pages_.size()]);
    }
    if (allowed(*a)) return true;
  }
  return false;
}

void MixTest::top_up() {
  if (env_.hung) return;
  for (int p = 0; p < kNumPorts; p++) {
    auto& list = open_[p];
    list.erase(std::remove_if(list.begin(), list.end(), [](const TxnPtr& t) { return t->done; }),
               list.end());
    while (static_cast<int>(list.size()) < depth_) {
      Access a;
      if (!draw(p, &a)) break;
      list.push_back(push(p, a));
    }
  }
}

void MixTest::traffic(uint64_t cycles) {
  const uint64_t end = env_.cycle + cycles;
  while (env_.cycle < end && !env_.hung) {
    top_up();
    tick(16 + env_.rng() % 32);
  }
}

void MixTest::tick(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !env_.hung; i++) env_.step();

  // Switch off fill errors that have run their time
  for (auto it = fill_off_.begin(); it != fill_off_.end();) {
    if (env_.cycle < it->second) {
      ++it;
      continue;
    }
    env_.ddr.set_error(it->first, false, env_.cycle);
    it = fill_off_.erase(it);
  }
  if (env_.ddr.events.size() > 4096) process_events();
}

bool MixTest::quiet() {
  if (!env_.drain()) return false;
  for (auto& list : open_) list.clear();
  return true;
}

uint64_t MixTest::memory_reads_open() const {
  const uint64_t beats = 2 * env_.ddr.reads - env_.ddr.r_busy - open_beats_base_;
  return (beats + 1) / 2;
}

void MixTest::note_issue(const TxnPtr& t) {
  const auto beats = burst_beats(t->addr, t->len, t->size, t->burst);
  std::set<uint64_t> lines;
  for (const BeatLanes& b : beats) lines.insert(line_of(b.addr));
  for (uint64_t line : lines) {
    accessed_.insert(line);
    if (track_during_) touched_during_.insert(line);
    if (car_.live && car_.contains(line)) window_accesses_++;
  }
  if (t->write && (t->user & 8) && t->port >= 1 && t->port <= 3 &&
      stash_[t->port - 1].inside(line_of(t->addr))) {
    stash_writes_++;
  }

  // Payload lines written only by their own radio's hinted writes must never be cached
  for (uint64_t line : lines) {
    const StashWindow& s = stash_[std::max(0, std::min(2, t->port - 1))];
    const bool payload = t->write && (t->user & 8) && t->port >= 1 && t->port <= 3 &&
                         s.inside(line) && !s.header(line);
    if (payload && !tainted_.count(line)) {
      payload_only_.insert(line);
    } else if (!payload) {
      tainted_.insert(line);
      payload_only_.erase(line);
    }
  }

  // A write that covers a poisoned word may clear it
  if (!t->write) return;
  for (Poison& p : poison_) {
    if (!lines.count(p.line)) continue;
    uint32_t covered = 0;
    bool single = false;
    for (size_t n = 0; n < beats.size(); n++) {
      if (line_of(beats[n].addr) != p.line) continue;
      const uint64_t bus_base = beats[n].addr & ~static_cast<uint64_t>(kSubBytes - 1);
      uint32_t here = 0;
      for (int lane = beats[n].lower; lane <= beats[n].upper; lane++) {
        if (!((t->wstrb[n] >> lane) & 1)) continue;
        const int byte = static_cast<int>((bus_base & 63) + lane) - 8 * p.word;
        if (byte >= 0 && byte < 8) here |= 1u << byte;
      }
      covered |= here;
      single = single || here == 0xFF;
    }
    if (covered != 0xFF) continue;
    p.uncertain_from = std::min(p.uncertain_from, t->t_issue);
    if (single) p.clearers.push_back(t);
  }
}

// Per-beat responses of a read of a poisoned line, given to the model before it checks the read
void MixTest::note_read_done(AxiTxn& t) {
  if (poison_.empty() || env_.model.refusal(t) != 0) return;
  const auto beats = burst_beats(t.addr, t.len, t.size, t.burst);
  bool touches = false;
  for (const BeatLanes& b : beats) {
    for (const Poison& p : poison_) touches = touches || p.line == line_of(b.addr);
  }
  if (!touches) return;
  process_events();
  t.expect_beats.assign(beats.size(), kRespOkay);
  for (size_t n = 0; n < beats.size(); n++) {
    const uint64_t line = line_of(beats[n].addr);
    int expect = kRespOkay;
    if (fill_error(line, t.t_issue, t.t_done)) expect = kEither;
    for (Poison& p : poison_) {
      if (p.line != line || expect == kEither) continue;
      const int here = poison_beat(p, beats[n], t);
      if (here == kEither || here == kRespSlverr) expect = here;
    }
    t.expect_beats[n] = expect;
    if (expect == kRespSlverr) poison_slverr_++;
    if (expect == kEither) poison_either_++;
  }
}

int MixTest::poison_beat(Poison& p, const BeatLanes& beat, const AxiTxn& t) {
  const uint64_t bus_base = beat.addr & ~static_cast<uint64_t>(kSubBytes - 1);
  const int chunk = static_cast<int>((bus_base & 63) / 16);
  if (chunk != p.word / 2) return kRespOkay;
  if (t.t_issue > p.closed_at) return kRespOkay;
  for (const TxnPtr& w : p.clearers) {
    if (w->done && w->bresp == kRespOkay && w->t_done < t.t_issue) return kRespOkay;
  }
  if (p.uncertain_from <= t.t_done) return kEither;
  for (uint64_t b : p.write_backs) {
    if (b >= t.t_issue && b <= t.t_done) return kEither;
  }
  const int lo = static_cast<int>(bus_base & 63) + beat.lower;
  const int hi = static_cast<int>(bus_base & 63) + beat.upper;
  const bool overlaps = lo <= 8 * p.word + 7 && hi >= 8 * p.word;
  return overlaps ? kRespSlverr : kEither;
}

// Checks

bool MixTest::fill_error(uint64_t line, uint64_t from, uint64_t to) const {
  return env_.ddr.error_in(line, from > kFillErrorTail ? from - kFillErrorTail : 0, to);
}

void MixTest::process_events() {
  for (const DdrModel::Event& e : env_.ddr.events) {
    if (e.kind != 'B') continue;
    bool cleaning = false;
    for (const auto& [start, done] : cleans_) cleaning = cleaning || (e.cycle >= start && e.cycle <= done);
    for (Poison& p : poison_) {
      if (p.line != e.line || e.cycle <= p.t0) continue;
      p.write_backs.push_back(e.cycle);
      if (cleaning) {
        p.uncertain_from = std::min(p.uncertain_from, e.cycle);
      } else {
        p.closed_at = std::min(p.closed_at, e.cycle);
      }
    }
  }
  env_.ddr.events.clear();
}

// Audit of the idle block: the shared invariants, allocation against the masks in force since
// the last audit, occupancy counters and payload lines
void MixTest::audit(const char* when) {
  if (!quiet()) return;
  audits_++;
  audit_invariants(env_, when);
  const std::vector<HeldLine> held = held_lines(slices_log2_);
  std::map<std::tuple<int, int, int>, std::pair<uint64_t, int>> now;
  std::array<uint32_t, 8> count{};
  int fresh = 0;
  int reported = 0;
  for (const HeldLine& h : held) {
    const auto key = std::make_tuple(h.slice, h.set, h.way);
    now[key] = {h.line, h.part};
    if (h.part >= 0 && h.part < 8) count[h.part]++;
    char buf[240];
    if (payload_only_.count(h.line) && reported++ < 8) {
      snprintf(buf, sizeof(buf), "%s: payload line %09llx, written only by hinted payload writes "
               "of its radio, is cached in slice %d set %d way %d", when,
               static_cast<unsigned long long>(h.line), h.slice, h.set, h.way);
      env_.fault(buf);
    }
    auto old = snapshot_.find(key);
    if (old != snapshot_.end() && old->second == std::make_pair(h.line, h.part)) continue;
    fresh++;
    const bool preset = car_.contains(h.line) && h.way < car_.ways && h.part == kCarPart;
    if (preset || h.part < 0 || h.part >= 8) continue;
    if ((union_[h.part] >> h.way) & 1) continue;
    if (reported++ < 8) {
      snprintf(buf, sizeof(buf), "%s: line %09llx of partition %d%s installed in slice %d set %d "
               "way %d, outside every mask the partition had since the last audit (%04x)", when,
               static_cast<unsigned long long>(h.line), h.part, h.retained ? " (retained)" : "",
               h.slice, h.set, h.way, union_[h.part]);
      env_.fault(buf);
    }
  }
  for (int part = 0; part < 8; part++) {
    const uint32_t reads = env_.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
    if (reads == count[part]) continue;
    char buf[160];
    snprintf(buf, sizeof(buf), "%s: CNT_OCCUPANCY%d reads %u, the slices hold %u lines of it", when,
             part, reads, count[part]);
    env_.fault(buf);
  }
  snapshot_.swap(now);
  union_ = masks_;
  env_.note("audit %s: %zu lines held, %d new since the last audit, %zu payload-only lines", when,
            held.size(), fresh, payload_only_.size());
}

void MixTest::expect_log(const char* what, int kind, int slice, int set, int way, uint64_t line,
                         int uncorrectable) {
  const ErrLog log = read_err_log(env_);
  const bool ok = log.valid() && !log.overflow() && log.kind() == kind && log.slice() == slice &&
                  log.set() == set && log.way() == way && log.addr == line * kLineBytes &&
                  static_cast<int>(log.uncorrectable()) == uncorrectable;
  if (ok) return;
  char buf[320];
  snprintf(buf, sizeof(buf), "%s: log %s, %u uncorrectable; expected kind %d slice %d set %d way %d "
           "address %010llx and %d uncorrectable", what, describe(log).c_str(),
           log.uncorrectable(), kind, slice, set, way,
           static_cast<unsigned long long>(line * kLineBytes), uncorrectable);
  env_.fault(buf);
}

// CAR

void MixTest::car_boot() {
  car_.size = static_cast<uint64_t>(car_.ways) * (1ULL << slices_log2_) * kWay;
  car_.base = kCarArea;
  env_.note("CAR entry before memory-ready: %d ways, window %010llx of %llu KiB, %s exit", car_.ways,
            static_cast<unsigned long long>(car_.base),
            static_cast<unsigned long long>(car_.size / 1024), kExitNames[car_.exit_mode]);
  must_write(env_, reg::kCarCtrl,
             static_cast<uint32_t>(car_.ways) | (static_cast<uint32_t>(car_.exit_mode) << 8) |
                 (static_cast<uint32_t>(kCarPart) << 12),
             "CAR_CTRL");
  write_addr(env_, reg::kCarBaseLo, car_.base, "CAR_BASE");
  const uint64_t start = env_.cycle;
  env_.model.pin(start);
  if (!must_write(env_, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) return;
  car_.locked = true;
  const uint64_t live = maint_wait(env_, "CAR entry");
  env_.model.unpin(start);
  if (!live) return;
  expect_reg(env_, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after CAR entry");
  const LineData zero{};
  for (uint64_t line = car_.first(); line < car_.first() + car_.count(); line++) {
    env_.model.set_line(line, zero);
  }
  env_.model.car_live(car_.base, car_.size, env_.cycle);
  car_.live = true;
  env_.note("window live after %llu cycles", static_cast<unsigned long long>(live - start));

  // Boot traffic: the window hits, everything else is refused, and memory sees nothing
  const uint64_t reads = env_.ddr.reads;
  const uint64_t writes = env_.ddr.writes;
  boot_ = true;
  traffic(1500 + env_.rng() % 2000);
  boot_ = false;
  if (!quiet()) return;
  if (env_.ddr.reads != reads || env_.ddr.writes != writes) {
    env_.fault("memory traffic before memory-ready while CAR was live");
  }
  audit("with CAR live before memory-ready");
  env_.set_mem_ready(true);
  env_.note("memory-ready rises");
  env_.run(8);
}

void MixTest::car_exit() {
  const std::vector<uint64_t> window = [this] {
    std::vector<uint64_t> out;
    for (uint64_t line = car_.first(); line < car_.first() + car_.count(); line++) out.push_back(line);
    return out;
  }();
  exits_++;
  std::map<uint64_t, LineData> dram;
  if (car_.exit_mode == kExitDiscard) {
    // Window writes finish first: a write during a discard may land in either copy
    if (!quiet()) return;
    for (uint64_t line : window) dram[line] = env_.ddr.read_line(line);
    window_read_only_ = true;
    top_up();
    env_.run(100 + env_.rng() % 300);
    for (uint64_t line : window) env_.model.allow_alternative(line, env_.cycle, kNever, dram[line]);
  }
  env_.note("CAR exit in %s mode while the radios stream", kExitNames[car_.exit_mode]);
  const uint64_t start = env_.cycle;
  env_.model.pin(start);
  if (!must_write(env_, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT")) return;
  env_.model.car_end(env_.cycle);
  car_.live = false;
  if (car_.exit_mode == kExitKeep) {
    car_.locked = false;
    env_.model.unpin(start);
    if (env_.apb_read(reg::kStatus) & reg::kStatusCarLive) env_.fault("CAR still live after a keep exit");
    traffic(200);
    return;
  }
  // A flush writes back every window line through one memory port, and requests that need the
  // write-back buffers wait behind it, so the hang limit grows by the time that memory takes
  // to accept those writes at its current back-pressure
  const uint64_t saved_limit = env_.hang_limit;
  const uint64_t per_line = 2 + 200 / static_cast<uint64_t>(100 - env_.ddr.knobs.w_stall);
  if (car_.exit_mode == kExitFlush) env_.hang_limit += window.size() * per_line;
  const uint64_t done = maint_wait(env_, "CAR exit", [this] { top_up(); });
  env_.hang_limit = saved_limit;
  car_.locked = false;
  if (!done) return;
  if (car_.exit_mode == kExitFlush) dram_check_between(env_, window, start, done, "CAR flush exit");
  env_.model.unpin(start);
  expect_reg(env_, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0, "STATUS after CAR exit");
  if (car_.exit_mode == kExitDiscard) {
    if (!quiet()) return;
    for (uint64_t line : window) env_.model.set_line(line, env_.ddr.read_line(line));
    window_read_only_ = false;
  }
  env_.note("CAR exit done after %llu cycles", static_cast<unsigned long long>(done - start));
}

// Maintenance

void MixTest::maintenance(const MaintPick& pick) {
  MaintOp cmd;
  cmd.op = pick.op;
  cmd.scope = pick.scope;
  std::vector<uint64_t> scope;
  std::function<bool(uint64_t)> covers = [](uint64_t) { return true; };
  const bool inval = (pick.op & kOpInval) != 0;
  bool quiet_scope = pick.op == kOpInval || (inval && env_.rng() % 2 == 0);
  bool reads_in_scope = false;

  // Scope
  if (pick.scope == kScopeRange) {
    uint64_t first = 0;
    uint64_t last = 0;
    if (env_.rng() % 3 == 0) {
      // A few dozen lines around a hot line, whose set's destinations the walk visits too.
      // Two hot lines would span 512 lines or more, and the walk would take every set.
      const uint64_t hot = hot_[env_.rng() % hot_.size()];
      first = hot - env_.rng() % 48;
      last = hot + env_.rng() % 48;
    } else {
      const uint64_t region = kRegionBase / kLineBytes;
      first = region + env_.rng() % (kRegionPages * kPageLines);
      last = std::min(region + kRegionPages * kPageLines - 1, first + env_.rng() % 160);
    }
    cmd.first = first * kLineBytes + env_.rng() % kLineBytes;
    cmd.last = last * kLineBytes + env_.rng() % kLineBytes;
    covers = [first, last](uint64_t line) { return line >= first && line <= last; };
  } else if (pick.scope == kScopePart) {
    const int part = static_cast<int>(env_.rng() % 8);
    cmd.part = part;
    covers = [this, part](uint64_t line) { return part_of(line) == part; };
  } else if (pick.scope == kScopeAll) {
    // Nothing would be left to access with the whole cache quiet: an invalidate of everything
    // runs beside reads only
    quiet_scope = false;
    reads_in_scope = pick.op == kOpInval;
  }

  // Set/way: a held line of an unlocked way, its slice kept quiet so the way keeps it
  if (pick.scope == kScopeSetWay) {
    if (!quiet()) return;
    HeldLine h;
    if (!pick_held(&h, true)) {
      env_.note("set/way: no line held outside the locked ways");
      return;
    }
    cmd.slice = h.slice;
    cmd.set = h.set;
    cmd.way = h.way;
    const uint64_t target = h.line;
    covers = [target](uint64_t line) { return line == target; };
    quiet_slice_ = h.slice;
    quiet_scope = true;
    env_.note("set/way target: slice %d set %d way %d holds %s%s line %09llx", h.slice, h.set, h.way,
              h.dirty ? "dirty" : "clean", h.retained ? " retained" : "",
              static_cast<unsigned long long>(h.line));
  }

  // Locked ways are skipped while CAR is live
  if (car_.live) {
    covers = [this, covers](uint64_t line) { return covers(line) && !car_.contains(line); };
  }
  for (uint64_t line : accessed_) {
    if (covers(line)) scope.push_back(line);
  }

  // An invalidate drops data: its scope is quiet, or only read, from the start
  std::map<uint64_t, LineData> before;
  if (pick.op == kOpInval || quiet_scope) {
    if (!quiet()) return;
    for (uint64_t line : scope) before[line] = env_.ddr.read_line(line);
    if (quiet_scope && pick.scope != kScopeSetWay) quiet_scope_ = covers;
    reads_only_ = reads_in_scope;
  }
  top_up();
  traffic(100 + env_.rng() % 300);
  if (reads_in_scope) {
    for (uint64_t line : scope) env_.model.allow_alternative(line, env_.cycle, kNever, before[line]);
  }
  char where[80] = "";
  if (pick.scope == kScopeRange) {
    snprintf(where, sizeof(where), " (%010llx to %010llx)", static_cast<unsigned long long>(cmd.first),
             static_cast<unsigned long long>(cmd.last));
  }
  if (pick.scope == kScopePart) snprintf(where, sizeof(where), " (partition %d)", cmd.part);
  env_.note("%s by %s%s over %zu lines%s under traffic", kOpNames[pick.op], kScopeNames[pick.scope],
            where, scope.size(), quiet_scope ? " kept quiet" : reads_in_scope ? " only read" : "");
  touched_during_.clear();
  track_during_ = true;
  const uint64_t start = maint_begin(env_, cmd);
  if (pick.op == kOpClean) cleans_.emplace_back(start, kNever);
  if (inval) {
    for (Poison& p : poison_) {
      if (covers(p.line)) p.uncertain_from = std::min(p.uncertain_from, start);
    }
  }
  const uint64_t done = maint_wait(env_, kOpNames[pick.op], [this] { top_up(); });
  track_during_ = false;
  if (!done) return;
  if (pick.op == kOpClean) cleans_.back().second = done;
  maint_done_++;
  scope_done_[pick.scope]++;
  op_done_[pick.op]++;

  // The done guarantee
  const std::set<uint64_t>& written = env_.model.touched_lines();
  std::vector<uint64_t> check;
  for (uint64_t line : scope) {
    if (written.count(line)) check.push_back(line);
  }
  if (pick.op & kOpClean) dram_check_between(env_, check, start, done, kOpNames[pick.op]);
  if (pick.op == kOpInval) {
    int bad = 0;
    for (uint64_t line : check) {
      const LineData now = env_.ddr.read_line(line);
      for (int i = 0; i < kLineBytes; i++) {
        if (now[i] == before[line][i]) continue;
        if (env_.model.legal_between(line * kLineBytes + i, start, start).count(now[i])) continue;
        if (bad++ < 4) {
          char buf[200];
          snprintf(buf, sizeof(buf), "invalidate: DRAM byte %010llx is %02x, neither its value %02x "
                   "at the start nor the cached one",
                   static_cast<unsigned long long>(line * kLineBytes + i), now[i], before[line][i]);
          env_.fault(buf);
        }
      }
    }
  }
  env_.model.unpin(start);
  quiet_scope_ = nullptr;
  quiet_slice_ = -1;
  reads_only_ = false;
  if (!inval) {
    env_.note("%s done after %llu cycles", kOpNames[pick.op],
              static_cast<unsigned long long>(done - start));
    return;
  }

  // No line of the scope stays, unless traffic brought it back during the command
  if (!quiet()) return;
  if (quiet_scope || reads_in_scope) {
    int stays = 0;
    for (const HeldLine& h : held_lines(slices_log2_)) {
      if (!covers(h.line) || touched_during_.count(h.line)) continue;
      if (stays++ < 4) {
        char buf[200];
        snprintf(buf, sizeof(buf), "%s by %s: line %09llx stays in slice %d set %d way %d%s",
                 kOpNames[pick.op], kScopeNames[pick.scope], static_cast<unsigned long long>(h.line),
                 h.slice, h.set, h.way, h.retained ? " (retained)" : "");
        env_.fault(buf);
      }
    }
  }
  if (pick.op == kOpInval) {
    for (uint64_t line : check) env_.model.set_line(line, env_.ddr.read_line(line));
  }
  for (Poison& p : poison_) {
    if (covers(p.line)) p.closed_at = std::min(p.closed_at, done);
  }
  int touched = 0;
  for (uint64_t line : touched_during_) touched += covers(line) ? 1 : 0;
  env_.note("%s done after %llu cycles, %d lines of the scope read meanwhile", kOpNames[pick.op],
            static_cast<unsigned long long>(done - start), touched);
}

// Injections, each at a quiet point so that the flipped row or entry is known

// A held line outside the window and the locked ways, preferably a hot one that traffic
// keeps reading
bool MixTest::pick_held(HeldLine* out, bool dirty_first, bool retained_first) {
  const std::set<uint64_t> hot(hot_.begin(), hot_.end());
  std::vector<HeldLine> best;
  std::vector<HeldLine> good;
  std::vector<HeldLine> any;
  for (const HeldLine& h : held_lines(slices_log2_)) {
    if (car_.contains(h.line) || (car_.locked && h.way < car_.ways)) continue;
    if (fill_lines_.count(h.line)) continue;
    bool poisoned = false;
    for (const Poison& p : poison_) poisoned = poisoned || p.line == h.line;
    if (poisoned) continue;
    any.push_back(h);
    if (!hot.count(h.line)) continue;
    good.push_back(h);
    if ((h.dirty || !dirty_first) && (h.retained || !retained_first)) best.push_back(h);
  }
  const std::vector<HeldLine>& pick = !best.empty() ? best : !good.empty() ? good : any;
  if (pick.empty()) return false;
  *out = pick[env_.rng() % pick.size()];
  return true;
}

bool MixTest::free_way(int* slice, int* set, int* way) {
  std::map<std::pair<int, int>, uint32_t> used;
  for (const HeldLine& h : held_lines(slices_log2_)) used[{h.slice, h.set}] |= 1u << h.way;
  const int first_way = car_.locked ? car_.ways : 0;
  for (int attempt = 0; attempt < 64; attempt++) {
    const int s = static_cast<int>(env_.rng() % (1u << slices_log2_));
    const int t = static_cast<int>(env_.rng() % kScSets);
    const uint32_t taken = used[{s, t}];
    for (int w = first_way; w < kScWays; w++) {
      if ((taken >> w) & 1) continue;
      *slice = s;
      *set = t;
      *way = w;
      return true;
    }
  }
  return false;
}

uint64_t MixTest::fresh_line(int slice, int set) {
  const uint64_t line = line_in(slices_log2_, slice, set, fresh_tag_);
  fresh_tag_ = (line >> 9) + 1;
  return line;
}

// A double error in the check bits of a dirty line's word, stored by a partial write hit
void MixTest::inject_dirty() {
  if (!quiet()) return;
  HeldLine h;
  if (!pick_held(&h, false, env_.rng() % 2 == 0)) return;
  const int word = static_cast<int>(env_.rng() % 4);
  const int bit_a = static_cast<int>(env_.rng() % 8);
  const int bit_b = (bit_a + 1 + static_cast<int>(env_.rng() % 7)) % 8;
  env_.note("double error in word %d of %s line %09llx (slice %d set %d way %d)", word,
            h.retained ? "retained" : "home", static_cast<unsigned long long>(h.line), h.slice,
            h.set, h.way);
  clear_err_log(env_);
  arm_injection(env_, h.slice, false, row_bit(word, 64 + bit_a), row_bit(word, 64 + bit_b), true);

  // The write stays in the high half; the hit rewrites both rows, the low one first
  TxnPtr w = env_.write(static_cast<int>(env_.rng() % kNumPorts),
                        h.line * kLineBytes + 32 + 16 * (env_.rng() % 2), 0, 4, kBurstIncr, -1,
                        static_cast<uint8_t>(part_of(h.line)), false);
  w->wstrb[0] |= 1;
  if (!quiet()) return;
  if (!injection_done(env_, 16)) {
    env_.fault("ERR_INJ.ARM still set 16 cycles after the partial write hit went idle");
    disarm_injection(env_);
    return;
  }
  injections_++;
  inject_kinds_[0]++;
  env_.ddr.poison_ok.insert(h.line);
  const uint32_t base = env_.apb_read(reg::kErrCount) >> 16;

  // The poisoned beat answers SLVERR, the others the line's data
  TxnPtr rd = env_.read(static_cast<int>(env_.rng() % kNumPorts), h.line * kLineBytes, 3, 4,
                        kBurstIncr, -1, static_cast<uint8_t>(part_of(h.line)));
  rd->expect_beats.assign(4, kRespOkay);
  rd->expect_beats[word / 2] = kRespSlverr;
  if (!quiet()) return;
  expect_log("poisoned dirty line", kKindData, h.slice, h.set, h.way, h.line,
             static_cast<int>(base) + 1);
  expect_irq_err(env_, true, "poisoned dirty line");
  clear_err_log(env_);
  Poison p;
  p.line = h.line;
  p.word = word;
  p.t0 = env_.cycle;
  poison_.push_back(p);
}

// A double error in a line installed clean by a read miss: the first read that finds it gets
// SLVERR and drops the line, and the next read fetches it again
void MixTest::inject_clean() {
  if (!quiet()) return;
  int slice = 0;
  int set = 0;
  int way = 0;
  if (!free_way(&slice, &set, &way)) return;
  const uint64_t line = fresh_line(slice, set);
  const int part = part_of(line);
  const uint32_t saved = masks_[part];
  const int word = static_cast<int>(env_.rng() % 4);
  const int bit = static_cast<int>(env_.rng() % 64);
  env_.note("double error in word %d of clean line %09llx installed in slice %d set %d way %d", word,
            static_cast<unsigned long long>(line), slice, set, way);
  mask(part, 1u << way);
  clear_err_log(env_);
  arm_injection(env_, slice, false, row_bit(word, bit), row_bit(word, 64 + bit % 8), true);
  TxnPtr fill = env_.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  // The read that brought the line in may take its data from the fill or from the array
  fill->expect_beats.assign(4, kRespOkay);
  fill->expect_beats[word / 2] = kEither;
  auto either = allow_either(env_);
  either->insert(line);
  if (!quiet()) return;
  mask(part, saved);
  if (!injection_done(env_, 16)) {
    env_.fault("ERR_INJ.ARM still set 16 cycles after the fill went idle");
    disarm_injection(env_);
    either->clear();
    return;
  }
  injections_++;
  inject_kinds_[1]++;
  bool found = fill->rresp[word / 2] == kRespSlverr;
  if (!found) {
    TxnPtr rd = env_.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
    rd->expect_beats.assign(4, kRespOkay);
    rd->expect_beats[word / 2] = kRespSlverr;
    if (!quiet()) return;
  }
  either->clear();
  expect_log("poisoned clean line", kKindData, slice, set, way, line, 1);
  const uint64_t reads = reads_of(env_, line);
  TxnPtr again = env_.read(2, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  again->expect_resp = kRespOkay;
  if (!quiet()) return;
  if (reads_of(env_, line) != reads + 1) {
    env_.fault("a read after the SLVERR of a poisoned clean line did not fetch it again");
  }
  clear_err_log(env_);
}

// A single error anywhere in a word: corrected on every read and counted once a read
void MixTest::inject_single() {
  if (!quiet()) return;
  HeldLine h;
  if (!pick_held(&h, false)) return;
  const int word = static_cast<int>(env_.rng() % 4);
  const int bit = static_cast<int>(env_.rng() % 72);
  env_.note("single error at bit %d of word %d of line %09llx", bit, word,
            static_cast<unsigned long long>(h.line));
  clear_err_log(env_);
  arm_injection(env_, h.slice, false, row_bit(word, bit), 0, false);
  TxnPtr w = env_.write(3, h.line * kLineBytes + 48, 0, 4, kBurstIncr, -1,
                        static_cast<uint8_t>(part_of(h.line)), false);
  w->wstrb[0] |= 2;
  if (!quiet()) return;
  if (!injection_done(env_, 16)) {
    env_.fault("ERR_INJ.ARM still set 16 cycles after the partial write hit went idle");
    disarm_injection(env_);
    return;
  }
  injections_++;
  inject_kinds_[2]++;
  const uint32_t base = env_.apb_read(reg::kErrCount);
  TxnPtr rd = env_.read(4, h.line * kLineBytes, 3, 4, kBurstIncr, -1,
                        static_cast<uint8_t>(part_of(h.line)));
  rd->expect_resp = kRespOkay;
  if (!quiet()) return;
  expect_err_counts(env_, "single error read once", (base & 0xFFFF) + 1, base >> 16);
  expect_reg(env_, reg::kErrStatus, 1, 0, "ERR_STATUS after a corrected error");
  clear_err_log(env_);
}

// A tag error on a line installed into a known free way: the way misses, the line is dropped
// without write-back, and the error is logged at the entry
void MixTest::inject_tag() {
  if (!quiet()) return;
  int slice = 0;
  int set = 0;
  int way = 0;
  if (!free_way(&slice, &set, &way)) return;
  const uint64_t line = fresh_line(slice, set);
  const int part = part_of(line);
  const uint32_t saved = masks_[part];
  const bool dirty = env_.rng() % 2 == 0;
  const int kind = static_cast<int>(env_.rng() % 4);
  int bit_a = 0;
  int bit_b = 0;
  bool both = false;
  bool error = true;
  uint64_t logged = line;
  const char* name = "";
  if (kind == 0) {
    bit_a = kTagBit0 + static_cast<int>(env_.rng() % 25);
    logged = line ^ (1ULL << (9 + bit_a - kTagBit0));
    name = "a tag bit";
  } else if (kind == 1) {
    bit_a = 20;
    name = "the tag parity bit";
  } else if (kind == 2) {
    bit_a = static_cast<int>(env_.rng() % 20);
    bit_b = (bit_a + 1 + static_cast<int>(env_.rng() % 19)) % 20;
    both = true;
    name = "two meta bits";
  } else {
    bit_a = static_cast<int>(env_.rng() % 20);
    error = false;
    name = "one meta bit";
  }
  env_.note("tag injection (%s) on %s line %09llx in slice %d set %d way %d", name,
            dirty ? "dirty" : "clean", static_cast<unsigned long long>(line), slice, set, way);
  mask(part, 1u << way);
  clear_err_log(env_);
  arm_injection(env_, slice, true, bit_a, bit_b, both);
  if (dirty) {
    env_.write(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  } else {
    env_.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  }
  if (!quiet()) return;
  mask(part, saved);
  if (!injection_done(env_, 16)) {
    env_.fault("ERR_INJ.ARM still set 16 cycles after the install went idle");
    disarm_injection(env_);
    return;
  }
  injections_++;
  inject_kinds_[3]++;
  const LineData old = env_.ddr.read_line(line);
  const uint64_t reads = reads_of(env_, line);
  const size_t log_from = env_.ddr.write_log.size();
  if (error) env_.model.set_line(line, old);
  TxnPtr rd = env_.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  rd->expect_resp = kRespOkay;
  if (!quiet()) return;
  const bool fetched = reads_of(env_, line) != reads;
  if (fetched != error) {
    char buf[160];
    snprintf(buf, sizeof(buf), "tag injection (%s): the way %s", name,
             error ? "still hit" : "missed after a corrected meta error");
    env_.fault(buf);
  }
  if (!error) {
    expect_reg(env_, reg::kErrStatus, 1, 0, "ERR_STATUS after a corrected meta error");
    clear_err_log(env_);
    return;
  }
  // The refetch may evict another line, but neither the line nor the one its broken tag names
  // may reach DRAM
  if (writes_of(env_, line, log_from) || writes_of(env_, logged, log_from)) {
    env_.fault("a line with a tag error was written back");
  }
  expect_log(name, kKindTag, slice, set, way, logged, 1);
  const int syndrome = read_err_log(env_).syndrome();
  if (((syndrome & 1) != 0) != (kind < 2) || (kind == 2 && (syndrome >> 1) == 0)) {
    char buf[120];
    snprintf(buf, sizeof(buf), "tag injection (%s): SYNDROME %02x", name, syndrome);
    env_.fault(buf);
  }
  expect_irq_err(env_, true, "tag error");
  clear_err_log(env_);
}

// Memory read errors on a few lines for a while, under traffic
void MixTest::fill_errors() {
  std::vector<uint64_t> lines;
  for (int i = 0; i < 1 + static_cast<int>(env_.rng() % 3); i++) {
    const uint64_t line = env_.rng() % 2 ? hot_[env_.rng() % hot_.size()]
                                         : pages_[env_.rng() % pages_.size()] + env_.rng() % kPageLines;
    bool poisoned = false;
    for (const Poison& p : poison_) poisoned = poisoned || p.line == line;
    if (poisoned || fill_lines_.count(line)) continue;
    lines.push_back(line);
  }
  for (uint64_t line : lines) {
    const int beats = 1 + static_cast<int>(env_.rng() % 3);
    env_.ddr.set_error(line, true, env_.cycle, beats);
    fill_off_.emplace_back(line, env_.cycle + 300 + env_.rng() % 1500);
    fill_lines_.insert(line);
    fill_error_lines_++;
    env_.note("memory read errors on line %09llx (beats %d) for a while",
              static_cast<unsigned long long>(line), beats);
  }
}

// A mask shrinks to one way while its partition has many misses open
void MixTest::shrink_pending() {
  const int part = static_cast<int>(env_.rng() % 4);
  const int way = static_cast<int>(env_.rng() % kScWays);
  const int saved = depth_;
  const DdrKnobs ddr = env_.ddr.knobs;
  std::array<PortKnobs, kNumPorts> knobs;
  for (int p = 0; p < kNumPorts; p++) {
    knobs[p] = env_.port[p]->knobs;
    env_.port[p]->knobs.ar_gap = env_.port[p]->knobs.aw_gap = 0;
    env_.port[p]->knobs.r_stall = env_.port[p]->knobs.b_stall = 0;
  }
  focus_pct_ = 70;
  depth_ = 12;
  env_.ddr.knobs.lat_min = env_.ddr.knobs.lat_max = 400;
  note_latency();

  // Wait for the misses, and if they stay short, wait once more on fresh lines with the memory
  // side's back-pressure off. Stalled write-backs can hold the misses back for the whole wait.
  uint64_t open = 0;
  for (int attempt = 0; attempt < 2 && open < 32 && !env_.hung; attempt++) {
    if (attempt > 0) {
      env_.note("%llu memory reads open after 4000 cycles, so the memory side's stalls go off",
                static_cast<unsigned long long>(open));
      env_.ddr.knobs.ar_stall = env_.ddr.knobs.aw_stall = env_.ddr.knobs.w_stall = 0;
      env_.ddr.knobs.b_lat_min = env_.ddr.knobs.b_lat_max = 0;
      focus_.clear();
    }
    for (int i = 0; i < 4000 && focus_.size() < 64; i++) {
      const uint64_t hot = hot_[env_.rng() % hot_.size()];
      const uint64_t line = fresh_line(slice_of(hot, slices_log2_), static_cast<int>(hot % kScSets));
      if (part_of(line) == part) focus_.push_back(line);
    }
    const uint64_t begin = env_.cycle;
    while (env_.cycle - begin < 4000 && !env_.hung) {
      top_up();
      tick(4);
      open = memory_reads_open();
      if (open >= 32) break;
    }
  }
  env_.note("PART_MASK%d shrinks to way %d with %llu memory reads open", part, way,
            static_cast<unsigned long long>(open));
  mask(part, 1u << way);
  shrink_pending_ = std::max(shrink_pending_, static_cast<int>(open));
  traffic(600);

  // From an audit on, the partition's new lines, home or retained, may use only the one way
  audit("after a mask shrank to one way");
  top_up();
  traffic(800);
  audit("with a mask of one way");
  focus_.clear();
  for (int p = 0; p < kNumPorts; p++) env_.port[p]->knobs = knobs[p];
  depth_ = saved;
  env_.ddr.knobs = ddr;
}

// Two sets of one slice, forty lines in all, narrow masks, parallel probes and write-backs slow
// enough to fill the write-back buffers: retained copies in the few destination sets are
// displaced, and their read-outs wait, while their lines are wanted again
void MixTest::tight() {
  const int slice = static_cast<int>(env_.rng() % (1u << slices_log2_));
  const int set = 40 + static_cast<int>(env_.rng() % 400);
  const int other = set + 1 + static_cast<int>(env_.rng() % 8);
  const uint64_t tag = kHotTag + 0x800 + static_cast<uint64_t>(segment_) * 0x100;
  focus_ = slice_set_lines(slices_log2_, slice, set, 20, tag);
  for (uint64_t line : slice_set_lines(slices_log2_, slice, other, 20, tag)) focus_.push_back(line);
  focus_pct_ = 90;
  const std::array<uint32_t, 8> masks = masks_;
  for (int part = 0; part < 4; part++) {
    uint32_t narrow = 0;
    while (__builtin_popcount(narrow) < 2 + static_cast<int>(env_.rng() % 3)) {
      narrow |= 1u << (env_.rng() % kScWays);
    }
    mask(part, narrow);
  }
  std::array<PortKnobs, kNumPorts> knobs;
  for (int p = 0; p < kNumPorts; p++) {
    knobs[p] = env_.port[p]->knobs;
    env_.port[p]->knobs.ar_gap = env_.port[p]->knobs.aw_gap = 0;
    env_.port[p]->knobs.r_stall = env_.port[p]->knobs.b_stall = static_cast<int>(env_.rng() % 20);
  }
  const DdrKnobs ddr = env_.ddr.knobs;
  env_.ddr.knobs.lat_min = 60;
  env_.ddr.knobs.lat_max = 60 + static_cast<int>(env_.rng() % 150);
  env_.ddr.knobs.ar_stall = 30;
  env_.ddr.knobs.aw_stall = env_.ddr.knobs.w_stall = 70;
  env_.ddr.knobs.b_lat_min = 200;
  env_.ddr.knobs.b_lat_max = 400;
  note_latency();
  const int depth = depth_;
  depth_ = 8;
  const bool parallel = parallel_;
  parallel_ = true;
  write_ctrl();
  env_.note("tight phase: sets %d and %d of slice %d, narrow masks, parallel probes, slow write-backs",
            set, other, slice);
  traffic(3000 + env_.rng() % 3000);
  focus_.clear();
  for (int part = 0; part < 4; part++) mask(part, masks[part]);
  for (int p = 0; p < kNumPorts; p++) env_.port[p]->knobs = knobs[p];
  env_.ddr.knobs = ddr;
  depth_ = depth;
  parallel_ = parallel;
  write_ctrl();
}

void test_mix_rand(Env& env) {
  MixTest test(env);
  test.run();
}

TestRegistrar reg_mix_rand("mix_rand", test_mix_rand);

}  // namespace
