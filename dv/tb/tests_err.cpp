// Error handling tests at the top level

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

constexpr int kSets = 512;
constexpr int kWordsPerLine = 8;
constexpr int kWordsPerRow = 4;
constexpr int kScIdle = 140;
constexpr int kScLatency = 200;

// Error log

// The log must hold a data error of this line; set < 0 or way < 0 leaves that field unchecked
void want_log(Env& env, const char* what, int kind, int slice, int set, int way, uint64_t line,
              bool overflow) {
  const ErrLog log = read_err_log(env);
  bool bad = !log.valid() || log.overflow() != overflow || log.kind() != kind;
  bad = bad || log.slice() != slice || log.addr != line * kLineBytes;
  bad = bad || (set >= 0 && log.set() != set) || (way >= 0 && log.way() != way);
  if (kind == kKindData && log.syndrome() == 0) bad = true;
  if (!bad) return;
  char buf[400];
  snprintf(buf, sizeof(buf),
           "%s: log holds %s; expected KIND %d OVERFLOW %d slice %d set %d way %d address "
           "%010llx, syndrome not zero",
           what, describe(log).c_str(), kind, overflow, slice, set, way,
           static_cast<unsigned long long>(line * kLineBytes));
  env.fault(buf);
}

void want_counts(Env& env, const char* what, uint32_t corrected, uint32_t uncorrectable) {
  const uint32_t count = env.apb_read(reg::kErrCount);
  env.note("%s: ERR_COUNT %u corrected, %u uncorrectable (expected %u, %u)", what, count & 0xFFFF,
           count >> 16, corrected, uncorrectable);
  if ((count & 0xFFFF) == corrected && (count >> 16) == uncorrectable) return;
  char buf[200];
  snprintf(buf, sizeof(buf), "%s: ERR_COUNT reads %u corrected, %u uncorrectable; expected %u, %u",
           what, count & 0xFFFF, count >> 16, corrected, uncorrectable);
  env.fault(buf);
}

// Error planting

struct Flip {
  int bit_a = 0;
  int bit_b = 0;
  bool twice = false;
};

// Arms an injection and returns once the cause has written its row
bool inject(Env& env, int slice, const Flip& flip, const std::function<void()>& cause) {
  must_write(env, reg::kErrInjBits,
      static_cast<uint32_t>(flip.bit_a) | (static_cast<uint32_t>(flip.bit_b) << 16),
      "ERR_INJ_BITS");
  must_write(env, reg::kErrInj,
      kInjArm | (static_cast<uint32_t>(slice) << 2) | (flip.twice ? kInjDouble : 0u), "ERR_INJ");
  cause();
  env.drain();

  // Give ARM a few cycles after STATUS.IDLE to clear
  const uint64_t idle = env.cycle;
  while (env.cycle - idle < 16 && (env.apb_read(reg::kErrInj) & kInjArm)) env.run(1);
  if ((env.apb_read(reg::kErrInj) & kInjArm) == 0) {
    if (env.cycle - idle > 4) {
      env.note("ERR_INJ.ARM cleared %llu cycles after STATUS.IDLE", static_cast<unsigned long long>(env.cycle - idle));
    }
    return true;
  }
  env.fault("ERR_INJ.ARM still set after the write it was armed for");
  must_write(env, reg::kErrInj, 0, "ERR_INJ disarm");
  return false;
}

// A cached line with planted errors; words are numbered 0 to 7 across the line
struct ErrLine {
  uint64_t line = 0;
  int slice = 0;
  int set = 0;
  uint8_t part = 0;
  bool dirty = false;
  int ue = -1;
  std::vector<int> se;
  const char* name = "";

  bool clean_ue() const { return ue >= 0 && !dirty; }
  std::vector<int> words() const {
    std::vector<int> all = se;
    if (ue >= 0) all.push_back(ue);
    return all;
  }
  // Words of one row holding an error
  int in_row(int row) const {
    int count = 0;
    for (int w : words()) count += w / kWordsPerRow == row;
    return count;
  }
};

// Flip for the errors of one row of the line
Flip flip_for(Env& env, const ErrLine& e, int row) {
  Flip flip;
  std::vector<int> se;
  for (int w : e.se) {
    if (w / kWordsPerRow == row) se.push_back(w % kWordsPerRow);
  }
  if (e.ue >= 0 && e.ue / kWordsPerRow == row) {
    const int word = e.ue % kWordsPerRow;
    const int a = static_cast<int>(env.rng() % 72);
    const int b = (a + 1 + static_cast<int>(env.rng() % 71)) % 72;
    flip.bit_a = row_bit(word, a);
    flip.bit_b = row_bit(word, b);
    flip.twice = true;
  } else if (se.size() == 2) {
    flip.bit_a = row_bit(se[0], static_cast<int>(env.rng() % 72));
    flip.bit_b = row_bit(se[1], static_cast<int>(env.rng() % 72));
    flip.twice = true;
  } else {
    flip.bit_a = row_bit(se.at(0), static_cast<int>(env.rng() % 72));
  }
  return flip;
}

// Brings the line in with its errors, all in the low row, which an install writes first: a
// clean line by a read of its high half, a dirty line by a full-line write. Errors stay out of
// the high row because a partial write hit may rewrite both rows, low first.
bool plant(Env& env, const ErrLine& e) {
  const uint64_t base = e.line * kLineBytes;
  if (e.in_row(1) != 0) env.fault("test setup: errors can be planted in the low row only");
  auto install = [&] {
    if (e.dirty) {
      env.write(0, base, 3, 4, kBurstIncr, -1, e.part, true);
    } else {
      env.read(0, base + 32, 1, 4, kBurstIncr, -1, e.part);
    }
  };
  if (e.in_row(0) != 0) return inject(env, e.slice, flip_for(env, e, 0), install);
  install();
  return env.drain();
}

// Read shapes

// Line words covered by each beat of a burst inside one line
std::vector<std::pair<int, int>> beat_words(const AxiTxn& t) {
  std::vector<std::pair<int, int>> out;
  for (const BeatLanes& b : burst_beats(t.addr, t.len, t.size, t.burst)) {
    const int bus = static_cast<int>((b.addr & 63) & ~static_cast<uint64_t>(kSubBytes - 1));
    out.emplace_back((bus + b.lower) / 8, (bus + b.upper) / 8);
  }
  return out;
}

// Expected response of each beat: SLVERR on the poisoned word of a dirty line, either on a
// clean one, OKAY elsewhere
void expect_for(const TxnPtr& t, const ErrLine& e) {
  t->expect_beats.clear();
  for (const auto& [low, high] : beat_words(*t)) {
    int resp = kRespOkay;
    if (e.ue >= low && e.ue <= high) resp = e.dirty ? kRespSlverr : -1;
    t->expect_beats.push_back(resp);
  }
}

bool has_error_beat(const AxiTxn& t) {
  for (uint8_t r : t.rresp) {
    if (r != kRespOkay) return true;
  }
  return false;
}

// A read of the line that covers every error word, in one of several shapes
TxnPtr read_covering(Env& env, int p, const ErrLine& e, int id = -1, const char** shape = nullptr) {
  const uint64_t base = e.line * kLineBytes;
  const std::vector<int> words = e.words();
  int low = kWordsPerLine;
  int high = -1;
  for (int w : words) {
    low = std::min(low, w);
    high = std::max(high, w);
  }
  struct Option {
    const char* name;
    uint64_t addr;
    int len;
    int size;
    int burst;
  };
  std::vector<Option> options;
  options.push_back({"full line", base, 3, 4, kBurstIncr});
  options.push_back({"wrapping line", base + 16 * (env.rng() % 4), 3, 4, kBurstWrap});
  if (high < 0) {
    options.push_back({"beat", base + 16 * (env.rng() % 4), 0, 4, kBurstIncr});
  } else if (low / kWordsPerRow == high / kWordsPerRow) {
    options.push_back({"half", base + 32 * static_cast<uint64_t>(low / kWordsPerRow), 1, 4, kBurstIncr});
    if (low / 2 == high / 2) options.push_back({"beat", base + 16 * static_cast<uint64_t>(low / 2), 0, 4, kBurstIncr});
    if (low == high) {
      options.push_back({"word", base + 8 * static_cast<uint64_t>(low), 0, 3, kBurstIncr});
      options.push_back({"narrow word", base + 8 * static_cast<uint64_t>(low), 1, 2, kBurstIncr});
    }
  }
  const Option& o = options[env.rng() % options.size()];
  if (shape) *shape = o.name;
  TxnPtr t = env.read(p, o.addr, o.len, o.size, o.burst, id, e.part);
  expect_for(t, e);
  return t;
}

// Maintenance

// Runs one maintenance command to its MAINT_DONE; returns its start and done cycles
std::pair<uint64_t, uint64_t> maintain(Env& env, int op, int scope, uint64_t line,
                                       const char* what) {
  if (scope == kScopeRange) {
    const uint64_t addr = line * kLineBytes;
    must_write(env, reg::kMaintStartLo, static_cast<uint32_t>(addr), what);
    must_write(env, reg::kMaintStartHi, static_cast<uint32_t>(addr >> 32) & 0xFF, what);
    must_write(env, reg::kMaintEndLo, static_cast<uint32_t>(addr), what);
    must_write(env, reg::kMaintEndHi, static_cast<uint32_t>(addr >> 32) & 0xFF, what);
  }
  const uint64_t start = env.cycle;
  env.model.pin(start);
  const uint32_t value = static_cast<uint32_t>(op) | (static_cast<uint32_t>(scope) << 4) | reg::kMaintStart;
  if (!env.apb_write(reg::kMaintCmd, value)) {
    env.fault(std::string(what) + ": legal MAINT_CMD start refused");
    env.hung = true;
  }
  const uint64_t done = maint_wait(env, what);
  env.model.unpin(start);
  return {start, done};
}

// DRAM bytes of a line against the model, leaving out the listed words
int check_dram_line(Env& env, uint64_t line, const std::set<int>& skip_words, uint64_t from,
                    uint64_t to, const char* what) {
  const LineData data = env.ddr.read_line(line);
  int bad = 0;
  for (int i = 0; i < kLineBytes; i++) {
    if (skip_words.count(i / 8)) continue;
    const auto legal = env.model.legal_between(line * kLineBytes + i, from, to);
    if (legal.count(data[i])) continue;
    if (bad++ < 4) {
      char buf[200];
      snprintf(buf, sizeof(buf), "%s: DRAM byte %010llx is %02x, expected %02x", what,
               static_cast<unsigned long long>(line * kLineBytes + i), data[i], *legal.begin());
      env.fault(buf);
    }
  }
  return bad;
}

// After a poisoned write-back, reads that fetch the line may return DRAM's bytes of that word
void accept_dram_copy(Env& env, uint64_t line) {
  env.model.allow_alternative(line, env.cycle, kLater, env.ddr.read_line(line));
}

// Clean and invalidate everything; DRAM must then hold every byte but the poisoned words
void flush_all(Env& env, const std::map<uint64_t, std::set<int>>& poisoned) {
  if (!env.drain()) return;
  env.note("final clean-and-invalidate of the whole cache");
  const auto [start, done] = maintain(env, kOpCleanInval, kScopeAll, 0, "final clean-and-invalidate");
  if (!done || !env.drain()) return;
  int bad = 0;
  for (uint64_t line : env.model.touched_lines()) {
    auto it = poisoned.find(line);
    bad += check_dram_line(env, line, it == poisoned.end() ? std::set<int>{} : it->second, env.cycle,
                           env.cycle, "after the final clean-and-invalidate");
  }
  for (int part = 0; part < 8; part++) {
    const uint32_t occupancy = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
    if (occupancy != 0) {
      char buf[96];
      snprintf(buf, sizeof(buf), "CNT_OCCUPANCY%d reads %u after the final flush", part, occupancy);
      env.fault(buf);
    }
  }
  if (!(env.apb_read(reg::kStatus) & reg::kStatusEmpty)) env.fault("STATUS.EMPTY clear after the final flush");
  env.note("DRAM checked: %zu lines, %d bad bytes", env.model.touched_lines().size(), bad);
}

int random_port_except(Env& env, int other) {
  int p = static_cast<int>(env.rng() % (kNumPorts - 1));
  return p >= other ? p + 1 : p;
}

uint32_t occupancy_of(Env& env, int part) {
  return env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
}

// Corrected and uncorrectable word counts of reads, from their responses
struct Tally {
  uint32_t corrected = 0;
  uint32_t uncorrectable = 0;
};

// Each read covers every error word of its line once: its corrected words always count, and
// its poisoned word counts when it answered SLVERR
void tally_read(Tally& tally, const AxiTxn& t, const ErrLine& e) {
  tally.corrected += static_cast<uint32_t>(e.se.size());
  if (has_error_beat(t)) tally.uncorrectable++;
}

// Counts and log under bursts of reads, merges and victims

void test_err_burst_counts(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  auto either = allow_either(env);
  std::map<uint64_t, std::set<int>> poisoned;

  // Plant nine lines per slice, one per set
  struct Kind {
    const char* name;
    bool dirty;
    int ue;
    std::vector<int> se;
  };
  const std::vector<Kind> kinds = {
      {"corrected clean", false, -1, {1}},
      {"corrected dirty", true, -1, {2}},
      {"two corrected clean", false, -1, {0, 3}},
      {"two corrected dirty", true, -1, {0, 1}},
      {"poisoned dirty", true, 1, {}},
      {"poisoned clean", false, 2, {}},
      {"corrected dirty, word 3", true, -1, {3}},
      {"poisoned dirty, word 0", true, 0, {}},
      {"no error", false, -1, {}},
  };
  std::vector<ErrLine> lines;
  for (int slice = 0; slice < 4; slice++) {
    std::vector<int> order(kinds.size());
    for (size_t i = 0; i < order.size(); i++) order[i] = static_cast<int>(i);
    std::shuffle(order.begin(), order.end(), env.rng);
    for (size_t i = 0; i < order.size(); i++) {
      const Kind& k = kinds[order[i]];
      ErrLine e;
      e.set = 11 + static_cast<int>(i) * 53 + slice;
      e.slice = slice;
      e.line = line_in(2, slice, e.set, 0x100 + env.rng() % 0x1000);
      e.dirty = k.dirty;
      e.ue = k.ue;
      e.se = k.se;
      e.name = k.name;
      lines.push_back(e);
    }
  }
  env.note("planting errors in %zu lines of four slices", lines.size());
  for (ErrLine& e : lines) {
    if (e.ue >= 0 && e.dirty) {
      env.ddr.poison_ok.insert(e.line);
      poisoned[e.line].insert(e.ue);
    }
    env.note("line %09llx slice %d set %d: %s", static_cast<unsigned long long>(e.line), e.slice, e.set, e.name);
    if (!plant(env, e)) return;
  }
  clear_err_log(env);
  const uint32_t occupancy = occupancy_of(env, 0);
  if (occupancy != lines.size()) {
    char buf[96];
    snprintf(buf, sizeof(buf), "CNT_OCCUPANCY0 reads %u after planting %zu lines", occupancy, lines.size());
    env.fault(buf);
  }

  // A corrected word alone is counted and not logged
  const ErrLine* first_se = nullptr;
  const ErrLine* first_ue = nullptr;
  for (const ErrLine& e : lines) {
    if (!first_se && e.ue < 0 && e.se.size() == 1) first_se = &e;
    if (!first_ue && e.ue >= 0 && e.dirty) first_ue = &e;
  }
  TxnPtr t = env.read(1, first_se->line * kLineBytes, 3, 4, kBurstIncr);
  expect_for(t, *first_se);
  env.drain();
  want_counts(env, "one read of a line with a corrected word", 1, 0);
  if (read_err_log(env).valid()) env.fault("a corrected word was logged");
  expect_irq_err(env, false, "a corrected word");

  // The first uncorrectable word is logged
  t = env.read(2, first_ue->line * kLineBytes, 3, 4, kBurstIncr);
  expect_for(t, *first_ue);
  env.drain();
  want_log(env, "first uncorrectable word", kKindData, first_ue->slice, first_ue->set, 0,
           first_ue->line, false);
  want_counts(env, "first uncorrectable word", 1, 1);
  expect_irq_err(env, true, "first uncorrectable word");
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  want_counts(env, "after clearing ERR_COUNT", 0, 0);

  // Reads back to back from five ports over every line
  std::vector<uint64_t> fetched_before;
  for (const ErrLine& e : lines) {
    if (e.clean_ue()) either->insert(e.line);
    fetched_before.push_back(reads_of(env, e.line));
  }
  const int per_line = 6;
  std::vector<std::pair<TxnPtr, size_t>> reads;
  for (int round = 0; round < per_line; round++) {
    std::vector<size_t> order(lines.size());
    for (size_t i = 0; i < order.size(); i++) order[i] = i;
    std::shuffle(order.begin(), order.end(), env.rng);
    for (size_t i : order) {
      const int p = static_cast<int>(env.rng() % kNumPorts);
      reads.emplace_back(read_covering(env, p, lines[i]), i);
    }
  }
  env.note("%zu reads from five ports", reads.size());
  if (!env.drain()) return;
  Tally tally;
  std::map<size_t, uint64_t> first_error_done;
  for (const auto& [rd, i] : reads) {
    tally_read(tally, *rd, lines[i]);
    if (has_error_beat(*rd)) {
      auto it = first_error_done.find(i);
      if (it == first_error_done.end() || rd->t_done < it->second) first_error_done[i] = rd->t_done;
    }
  }
  want_counts(env, "burst of reads", tally.corrected, tally.uncorrectable);
  want_log(env, "log after the burst", kKindData, first_ue->slice, first_ue->set, 0, first_ue->line, true);
  expect_irq_err(env, true, "after the burst");

  // A clean line is dropped by the read that finds its poisoned word
  int after_drop = 0;
  for (size_t i = 0; i < lines.size(); i++) {
    const ErrLine& e = lines[i];
    if (!e.clean_ue()) continue;
    auto found = first_error_done.find(i);
    if (found == first_error_done.end()) {
      env.fault(std::string("no read of a poisoned clean line (") + e.name + ") answered SLVERR");
      continue;
    }
    for (const auto& [rd, j] : reads) {
      if (j != i || rd->t_issue <= found->second) continue;
      after_drop++;
      if (has_error_beat(*rd)) {
        char buf[200];
        snprintf(buf, sizeof(buf),
                 "line %09llx: a read issued at %llu, after an SLVERR read of the clean line ended "
                 "at %llu, answered SLVERR again",
                 static_cast<unsigned long long>(e.line), static_cast<unsigned long long>(rd->t_issue),
                 static_cast<unsigned long long>(found->second));
        env.fault(buf);
      }
    }
  }
  env.note("%d reads of dropped clean lines issued after their SLVERR", after_drop);
  for (size_t i = 0; i < lines.size(); i++) {
    const ErrLine& e = lines[i];
    if (!e.clean_ue() && reads_of(env, e.line) != fetched_before[i]) {
      char buf[120];
      snprintf(buf, sizeof(buf), "line %09llx (%s) fetched from memory again during the burst",
               static_cast<unsigned long long>(e.line), e.name);
      env.fault(buf);
    }
  }
  must_write(env, reg::kIrqStatus, reg::kIrqErr, "IRQ_STATUS clear ERR");
  expect_irq_err(env, false, "after clearing IRQ_STATUS.ERR");

  // Dropped clean lines come back from DRAM without error
  either->clear();
  std::vector<size_t> dropped;
  for (size_t i = 0; i < lines.size(); i++) {
    ErrLine& e = lines[i];
    if (!e.clean_ue()) continue;
    env.read(3, e.line * kLineBytes, 3, 4, kBurstIncr)->expect_resp = kRespOkay;
    e.ue = -1;
    dropped.push_back(i);
  }
  env.drain();
  for (size_t i : dropped) {
    if (reads_of(env, lines[i].line) > fetched_before[i]) continue;
    char buf[120];
    snprintf(buf, sizeof(buf), "poisoned clean line %09llx not fetched again after the error",
             static_cast<unsigned long long>(lines[i].line));
    env.fault(buf);
  }
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  if (occupancy_of(env, 0) != lines.size()) env.fault("CNT_OCCUPANCY0 wrong after the dropped lines came back");

  // Short reads spread over the slices, each finding two corrected words or a poisoned one, with
  // the log empty
  clear_err_log(env);
  std::array<std::vector<size_t>, 4> dense;
  for (size_t i = 0; i < lines.size(); i++) {
    const ErrLine& e = lines[i];
    if (e.se.size() == 2 || (e.ue >= 0 && e.dirty)) dense[e.slice].push_back(i);
  }
  std::vector<std::pair<TxnPtr, size_t>> dense_reads;
  for (int k = 0; k < 48; k++) {
    for (int p = 0; p < kNumPorts; p++) {
      const int slice = (k * kNumPorts + p) % 4;
      const size_t i = dense[slice][(k + p) % dense[slice].size()];
      // Read the beat that holds every error word, or else the low half
      int high = 0;
      for (int w : lines[i].words()) high = std::max(high, w);
      TxnPtr rd = env.read(p, lines[i].line * kLineBytes, high < 2 ? 0 : 1, 4, kBurstIncr);
      expect_for(rd, lines[i]);
      dense_reads.emplace_back(rd, i);
    }
  }
  env.note("%zu short reads back to back", dense_reads.size());
  env.drain();
  Tally dense_tally;
  std::set<size_t> logged_ok;
  for (const auto& [rd, i] : dense_reads) {
    tally_read(dense_tally, *rd, lines[i]);
    if (has_error_beat(*rd)) logged_ok.insert(i);
  }
  want_counts(env, "short reads back to back", dense_tally.corrected, dense_tally.uncorrectable);
  const ErrLog dense_log = read_err_log(env);
  {
    // Take whichever error the log holds, as long as it is one of those found
    const ErrLog& log = dense_log;
    bool known = false;
    for (size_t i : logged_ok) {
      const ErrLine& e = lines[i];
      known = known || (log.addr == e.line * kLineBytes && log.slice() == e.slice && log.set() == e.set && log.way() == 0);
    }
    env.note("log after the short reads: %s", describe(log).c_str());
    if (!known || !log.valid() || !log.overflow() || log.kind() != kKindData || log.syndrome() == 0) {
      env.fault("log after the short reads holds no error they found: " + describe(log));
    }
  }
  expect_irq_err(env, true, "short reads back to back");

  // Interrupt output follows IRQ_ENABLE.ERR
  must_write(env, reg::kIrqEnable, 0, "IRQ_ENABLE clear");
  env.run(2);
  if (env.pins.irq_err) env.fault("o_irq_err high with IRQ_ENABLE.ERR clear");
  if (!(env.apb_read(reg::kIrqStatus) & reg::kIrqErr)) env.fault("IRQ_STATUS.ERR cleared by an IRQ_ENABLE write");
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  env.run(2);
  if (!env.pins.irq_err) env.fault("o_irq_err low with IRQ_STATUS.ERR and IRQ_ENABLE.ERR set");
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");

  // Partial-write hits into the half that holds the errors, beside the error words; each reads
  // both rows, so it counts every error word of the line
  std::vector<size_t> merged;
  Tally merges;
  for (size_t i = 0; i < lines.size(); i++) {
    const ErrLine& e = lines[i];
    if (e.words().empty() || env.rng() % 3 == 0) continue;
    const int row = e.words()[0] / kWordsPerRow;
    std::vector<int> free_words;
    for (int w = row * kWordsPerRow; w < (row + 1) * kWordsPerRow; w++) {
      const auto all = e.words();
      if (std::find(all.begin(), all.end(), w) == all.end()) free_words.push_back(w);
    }
    const int w = free_words[env.rng() % free_words.size()];
    const int bytes = 1 + static_cast<int>(env.rng() % 7);
    env.write(static_cast<int>(env.rng() % kNumPorts), e.line * kLineBytes + 8 * w, bytes - 1, 0,
              kBurstIncr, -1, 0, true);
    merges.corrected += static_cast<uint32_t>(e.se.size());
    if (e.ue >= 0) merges.uncorrectable++;
    merged.push_back(i);
  }
  env.note("%zu partial writes merged into halves with errors", merged.size());
  env.drain();
  want_counts(env, "partial-write merges", merges.corrected, merges.uncorrectable);
  for (size_t i : merged) lines[i].dirty = true;

  // Dirty victims not merged: each is read once for its write-back
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  must_write(env, reg::kPartMask0 + 4 * 7, 1, "PART_MASK7");
  Tally victims;
  std::vector<size_t> evicted;
  const size_t poison_before = env.ddr.poison_log.size();
  for (size_t i = 0; i < lines.size(); i++) {
    const ErrLine& e = lines[i];
    if (!e.dirty || std::find(merged.begin(), merged.end(), i) != merged.end()) continue;
    const uint64_t other = line_in(2, e.slice, e.set, (e.line >> 9) + 0x3000);
    env.read(static_cast<int>(env.rng() % kNumPorts), other * kLineBytes, 3, 4, kBurstIncr, -1, 7);
    victims.corrected += static_cast<uint32_t>(e.se.size());
    if (e.ue >= 0) victims.uncorrectable++;
    evicted.push_back(i);
  }
  env.note("%zu dirty lines with errors evicted", evicted.size());
  env.drain();
  must_write(env, reg::kPartMask0 + 4 * 7, 0xFFFF, "PART_MASK7");
  want_counts(env, "dirty victims", victims.corrected, victims.uncorrectable);
  for (size_t i : evicted) {
    const ErrLine& e = lines[i];
    const size_t marked = poisoned_writes_of(env, e.line, poison_before);
    if ((e.ue >= 0) != (marked == 1)) {
      char buf[160];
      snprintf(buf, sizeof(buf), "evicted line %09llx (%s): %zu write-backs with AWUSER[0]",
               static_cast<unsigned long long>(e.line), e.name, marked);
      env.fault(buf);
    }
    std::set<int> skip;
    if (e.ue >= 0) skip.insert(e.ue);
    check_dram_line(env, e.line, skip, env.cycle, env.cycle, "evicted line with errors");
    if (e.ue >= 0) accept_dram_copy(env, e.line);
  }
  const ErrLog end_log = read_err_log(env);
  if (end_log.status != dense_log.status || end_log.loc != dense_log.loc || end_log.addr != dense_log.addr) {
    env.fault("the log changed while VALID was set: " + describe(end_log));
  }
  flush_all(env, poisoned);
}

// Reads after the SLVERR of a poisoned clean line miss and see DRAM

void test_err_clean_reread(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  const uint8_t part = 3;
  std::vector<ErrLine> lines;
  for (int i = 0; i < 8; i++) {
    ErrLine e;
    e.slice = i % 4;
    e.set = 40 + 61 * i;
    e.line = line_in(2, e.slice, e.set, 0x200 + env.rng() % 0x2000);
    e.part = part;
    e.ue = static_cast<int>(env.rng() % kWordsPerRow);
    e.name = "poisoned clean";
    lines.push_back(e);
    if (!plant(env, e)) return;
  }
  clear_err_log(env);
  uint32_t occupancy = occupancy_of(env, part);
  if (occupancy != lines.size()) env.fault("CNT_OCCUPANCY3 does not count the planted lines");

  for (size_t i = 0; i < lines.size() && !env.hung; i++) {
    ErrLine e = lines[i];
    e.dirty = true;  // the first read must see the poisoned word: SLVERR on its beat
    const uint32_t hits = env.apb_read(reg::kCntHits0 + reg::kCntStride * part);
    const uint32_t misses = env.apb_read(reg::kCntMisses0 + reg::kCntStride * part);
    const uint64_t fetched = reads_of(env, e.line);
    const int p0 = static_cast<int>(env.rng() % kNumPorts);
    const int id = static_cast<int>(env.rng() % 64);
    const char* shape = "";
    TxnPtr first = read_covering(env, p0, e, id, &shape);
    size_t bad_beat = 0;
    while (bad_beat < first->expect_beats.size() && first->expect_beats[bad_beat] != kRespSlverr) bad_beat++;
    int later = 0;
    const bool alone = i % 2 == 0;
    env.note("line %09llx slice %d: %s read on port %d, poisoned word %d, %s", static_cast<unsigned long long>(e.line),
             e.slice, shape, p0, e.ue, alone ? "then reads one at a time" : "other ports read right after the SLVERR beat");
    if (alone) {
      if (!env.wait_done(first) || !env.drain()) return;
      const uint32_t now = occupancy_of(env, part);
      if (now != occupancy - 1) {
        char buf[120];
        snprintf(buf, sizeof(buf), "CNT_OCCUPANCY3 reads %u after the clean line was dropped, expected %u", now,
                 occupancy - 1);
        env.fault(buf);
      }
    } else {
      while (!env.hung && first->rresp.size() <= bad_beat && !first->done) env.step();
      for (int p = 0; p < kNumPorts; p++) {
        if (p == p0) continue;
        ErrLine plain = e;
        plain.ue = -1;
        TxnPtr t = read_covering(env, p, plain, p == (p0 + 1) % kNumPorts ? id : -1);
        t->expect_beats.clear();
        t->expect_resp = kRespOkay;
        later++;
      }
    }
    for (int k = 0; k < 3; k++) {
      TxnPtr t = env.read(static_cast<int>(env.rng() % kNumPorts), e.line * kLineBytes + 16 * (env.rng() % 4), 1, 4,
                          kBurstWrap, -1, part);
      t->expect_resp = kRespOkay;
      later++;
      if (!env.wait_done(t)) return;
    }
    if (!env.drain()) return;
    const uint64_t refetched = reads_of(env, e.line) - fetched;
    const uint64_t settled = reads_of(env, e.line);
    TxnPtr last = env.read(static_cast<int>(env.rng() % kNumPorts), e.line * kLineBytes, 3, 4, kBurstIncr, -1, part);
    last->expect_resp = kRespOkay;
    later++;
    if (!env.drain()) return;
    env.note("%d later reads, %llu memory reads of the line", later, static_cast<unsigned long long>(refetched));
    if (refetched < 1) env.fault("the later reads did not fetch the line from DRAM");
    if (reads_of(env, e.line) != settled) env.fault("the line was not kept after it came back");

    // Counters: every read is one line request; the line is back
    const uint32_t dh = env.apb_read(reg::kCntHits0 + reg::kCntStride * part) - hits;
    const uint32_t dm = env.apb_read(reg::kCntMisses0 + reg::kCntStride * part) - misses;
    if (dh + dm != static_cast<uint32_t>(later + 1) || dm < 1 || dh < 2) {
      char buf[160];
      snprintf(buf, sizeof(buf), "CNT_HITS3 up %u and CNT_MISSES3 up %u for %d reads (one miss or more)",
               dh, dm, later + 1);
      env.fault(buf);
    }
    const uint32_t now = occupancy_of(env, part);
    if (now != occupancy) {
      char buf[120];
      snprintf(buf, sizeof(buf), "CNT_OCCUPANCY3 reads %u after the line came back, expected %u", now, occupancy);
      env.fault(buf);
    }
    want_log(env, "poisoned clean line", kKindData, lines[0].slice, lines[0].set, 0, lines[0].line, i > 0);
    want_counts(env, "poisoned clean lines so far", 0, static_cast<uint32_t>(i + 1));
    expect_irq_err(env, true, "poisoned clean line");
  }
  flush_all(env, {});
}

// A poisoned dirty line stays, takes writes, and leaves poisoned

void test_err_dirty_keep(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  std::map<uint64_t, std::set<int>> poisoned;
  const int slice = static_cast<int>(env.seed % 4);
  ErrLine d;
  d.slice = slice;
  d.set = 40 + static_cast<int>(env.rng() % 400);
  d.line = line_in(2, slice, d.set, 0x300 + env.rng() % 0x1000);
  d.dirty = true;
  d.ue = static_cast<int>(env.rng() % kWordsPerRow);
  d.name = "poisoned dirty";
  env.ddr.poison_ok.insert(d.line);
  env.note("line %09llx slice %d set %d: poisoned word %d", static_cast<unsigned long long>(d.line), slice, d.set, d.ue);
  if (!plant(env, d)) return;
  clear_err_log(env);

  // Reads from every port: SLVERR on the beat of the word, the line stays
  const uint64_t fetched = reads_of(env, d.line);
  uint32_t ue = 0;
  TxnPtr t = read_covering(env, 0, d);
  env.drain();
  ue++;
  want_log(env, "poisoned dirty line", kKindData, slice, d.set, 0, d.line, false);
  want_counts(env, "poisoned dirty line, one read", 0, ue);
  expect_irq_err(env, true, "poisoned dirty line");
  for (int p = 1; p < kNumPorts; p++) {
    read_covering(env, p, d, static_cast<int>(env.rng() % 64));
    ue++;
  }
  env.drain();
  want_counts(env, "poisoned dirty line, five reads", 0, ue);
  want_log(env, "log after five reads", kKindData, slice, d.set, 0, d.line, true);
  if (reads_of(env, d.line) != fetched) env.fault("the poisoned dirty line was fetched again");

  // Writes into part of the word keep it poisoned; its merge reads the word
  const uint64_t word_addr = d.line * kLineBytes + 8 * static_cast<uint64_t>(d.ue);
  env.write(1, word_addr + 1 + env.rng() % 3, 0, 0, kBurstIncr);
  env.write(2, word_addr + 4, 1, 1, kBurstIncr);
  env.drain();
  ue += 2;
  want_counts(env, "two writes into part of the poisoned word", 0, ue);
  read_covering(env, 3, d);
  ue++;
  env.drain();
  want_counts(env, "a read after the writes", 0, ue);
  // Write into the other half: its merge reads both rows, so it counts the poisoned word
  env.write(4, d.line * kLineBytes + 32 + env.rng() % 16, 3, 0, kBurstIncr);
  env.drain();
  ue++;
  read_covering(env, 0, d);
  ue++;
  env.drain();
  want_counts(env, "a write into the other half and a read", 0, ue);
  if (reads_of(env, d.line) != fetched) env.fault("the poisoned dirty line was dropped by a partial write");

  // A write of the whole word clears the poison, and its merge still counts the word
  env.write(1, word_addr, 0, 3, kBurstIncr);
  env.drain();
  ue++;
  want_counts(env, "whole-word write", 0, ue);
  const uint32_t after_repair = env.apb_read(reg::kErrCount) >> 16;
  ErrLine repaired = d;
  repaired.ue = -1;
  read_covering(env, 2, repaired)->expect_resp = kRespOkay;
  env.drain();
  if ((env.apb_read(reg::kErrCount) >> 16) != after_repair) env.fault("a read of the repaired word counted an error");

  // Poison another word of the low half by a write into it, then clean: written back with AWUSER[0]
  d.ue = static_cast<int>(env.rng() % kWordsPerRow);
  env.note("poisoning word %d by a partial write, then cleaning the line", d.ue);
  {
    const int row = d.ue / kWordsPerRow;
    const uint64_t byte = d.line * kLineBytes + 32 * static_cast<uint64_t>(row) + env.rng() % 32;
    if (!inject(env, slice, flip_for(env, d, row), [&] { env.write(3, byte, 0, 0, kBurstIncr); })) return;
  }
  read_covering(env, 4, d);
  env.drain();
  const size_t poison_before = env.ddr.poison_log.size();
  const auto [start, done] = maintain(env, kOpClean, kScopeRange, d.line, "clean of the poisoned line");
  if (poisoned_writes_of(env, d.line, poison_before) != 1) env.fault("clean: the poisoned line was not written back with AWUSER[0]");
  check_dram_line(env, d.line, {d.ue}, start, done, "clean of the poisoned line");
  accept_dram_copy(env, d.line);
  poisoned[d.line].insert(d.ue);

  // Now clean with a poisoned word: the next read drops it, the one after fetches DRAM's copy
  ErrLine clean = d;
  clean.dirty = false;
  t = read_covering(env, 0, clean);
  t->expect_beats = std::vector<int>(t->expect_beats.size(), kRespOkay);
  for (size_t n = 0; n < t->expect_beats.size(); n++) {
    const auto words = beat_words(*t)[n];
    if (d.ue >= words.first && d.ue <= words.second) t->expect_beats[n] = kRespSlverr;
  }
  env.drain();
  const uint64_t before_reread = reads_of(env, d.line);
  env.read(1, d.line * kLineBytes, 3, 4, kBurstIncr)->expect_resp = kRespOkay;
  env.drain();
  if (reads_of(env, d.line) != before_reread + 1) env.fault("the cleaned poisoned line was not dropped by the read that found its word");
  if (poisoned_writes_of(env, d.line, poison_before) != 1) env.fault("the cleaned poisoned line was written back again");

  // A poisoned dirty victim leaves with AWUSER[0]
  ErrLine e;
  e.slice = slice;
  e.set = (d.set + 100) % kSets;
  e.line = line_in(2, slice, e.set, 0x400 + env.rng() % 0x1000);
  e.dirty = true;
  e.ue = static_cast<int>(env.rng() % kWordsPerRow);
  env.ddr.poison_ok.insert(e.line);
  if (!plant(env, e)) return;
  read_covering(env, 2, e);
  env.drain();
  must_write(env, reg::kPartMask0 + 4 * 7, 1, "PART_MASK7");
  const size_t victim_before = env.ddr.poison_log.size();
  env.read(3, line_in(2, slice, e.set, (e.line >> 9) + 0x2000) * kLineBytes, 3, 4, kBurstIncr, -1, 7);
  env.drain();
  must_write(env, reg::kPartMask0 + 4 * 7, 0xFFFF, "PART_MASK7");
  if (poisoned_writes_of(env, e.line, victim_before) != 1) env.fault("the poisoned victim was not written back with AWUSER[0]");
  check_dram_line(env, e.line, {e.ue}, env.cycle, env.cycle, "poisoned victim");
  accept_dram_copy(env, e.line);
  poisoned[e.line].insert(e.ue);
  const uint64_t before_victim_read = reads_of(env, e.line);
  env.read(4, e.line * kLineBytes, 3, 4, kBurstIncr)->expect_resp = kRespOkay;
  env.drain();
  if (reads_of(env, e.line) != before_victim_read + 1) env.fault("the evicted line was not fetched again");
  want_log(env, "log at the end", kKindData, slice, d.set, 0, d.line, true);
  flush_all(env, poisoned);
}

// Double-bit errors on retained lines, one slice

struct ScStepper {
  Env& env;
  ScModel model;

  explicit ScStepper(Env& e) : env(e) {
    model.ret_en = true;
    env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kScLatency;
  }

  // One access alone, then idle so a sweep sees the pressure change
  ScPrediction step(uint64_t line, int part, bool write, bool full, const std::function<TxnPtr()>& issue) {
    ScPrediction pred;
    TxnPtr t = issue();
    if (!env.wait_done(t) || !env.drain()) return pred;
    env.run(kScIdle);
    return model.access(line, part, write, full);
  }
  ScPrediction read(uint64_t line, int part) {
    return step(line, part, false, false,
                [&] { return env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part)); });
  }
  ScPrediction write_full(uint64_t line, int part) {
    return step(line, part, true, true,
                [&] { return env.write(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part)); });
  }
  void set_mask(int part, uint32_t mask) {
    must_write(env, reg::kPartMask0 + 4 * part, mask, "PART_MASK");
    model.masks[part] = mask;
  }
};

bool sc_start(Env& env) {
  end_check_options().audit_required = true;
  if (!bring_up(env, true, 0)) return false;
  must_write(env, reg::kCtrl, reg::kCtrlEnable | reg::kCtrlRetEn, "CTRL");
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  if (!backdoor_present()) {
    env.fault("the retained-line checks need the backdoor");
    return false;
  }
  env.run(100);
  return true;
}

// Way of a retained copy of the line in set `dest`, or -1
int retained_way(uint64_t line, int home, int dest) {
  for (int way = 0; way < kScWays; way++) {
    const AuditTag tag = audit_tag(0, dest, way);
    if (tag.valid && tag.retained && static_cast<int>(tag.src_set) == home && entry_line(tag.tag, home) == line) return way;
  }
  return -1;
}

void test_err_retained(Env& env) {
  std::map<uint64_t, std::set<int>> poisoned;
  for (int variant = 0; variant < 3 && !env.hung; variant++) {
    if (!sc_start(env)) return;
    ScStepper sc(env);
    sc.set_mask(1, 0x0001);
    const int home = 100 + 50 * variant + static_cast<int>(env.rng() % 40);
    const auto pair = slice_set_lines(0, 0, home, 2, 0x40 + env.rng() % 0x400);
    const uint64_t a = pair[0];
    const uint64_t b = pair[1];
    ErrLine ea;
    ea.line = a;
    ea.set = home;
    ea.part = 1;
    ea.ue = static_cast<int>(env.rng() % kWordsPerRow);
    env.ddr.poison_ok.insert(a);
    ScPrediction pred;

    if (variant == 2) {
      // Clean A pushed out by B with an injection armed: the first row written is B's or A's
      env.note("variant %d: clean A retained while an injection is armed", variant);
      sc.read(a, 1);
      must_write(env, reg::kErrInjBits, static_cast<uint32_t>(row_bit(ea.ue, 3)) | (static_cast<uint32_t>(row_bit(ea.ue, 66)) << 16),
          "ERR_INJ_BITS");
      must_write(env, reg::kErrInj, kInjArm | kInjDouble, "ERR_INJ");
      pred = sc.read(b, 1);
      if (!pred.retained || pred.victim_line != a) {
        env.fault("setup: the model did not retain A: " + pred.describe());
        return;
      }
      if (env.apb_read(reg::kErrInj) & kInjArm) env.fault("ERR_INJ.ARM still set after the retention");
      const int way = retained_way(a, home, pred.dest);
      env.note("A retained in set %d way %d", pred.dest, way);
      if (way < 0) env.fault("A is not retained where the model put it");
      must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
      auto either = allow_either(env);
      either->insert(a);
      either->insert(b);
      // The row may be either half of either line: any beat may answer SLVERR
      TxnPtr ra = env.read(0, a * kLineBytes, 3, 4, kBurstIncr, -1, 1);
      ra->expect_beats.assign(4, -1);
      if (!env.wait_done(ra)) return;
      TxnPtr rb = env.read(0, b * kLineBytes, 3, 4, kBurstIncr, -1, 1);
      rb->expect_beats.assign(4, -1);
      env.drain();
      either->clear();
      const bool hit_a = has_error_beat(*ra);
      const bool hit_b = has_error_beat(*rb);
      env.note("the injected row was %s", hit_a ? "A's retained copy" : hit_b ? "B's" : "neither line's");
      if (hit_a == hit_b) {
        env.fault("exactly one of A and B must hold the injected double error");
        return;
      }
      want_counts(env, "double error found by one read", 0, 1);
      want_log(env, "clean line with a double error", kKindData, 0, -1, -1, hit_a ? a : b, false);
      if (hit_a && retained_way(a, home, pred.dest) >= 0) env.fault("the clean retained copy of A was not dropped");
      const uint64_t line = hit_a ? a : b;
      const uint64_t fetched = reads_of(env, line);
      env.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, 1)->expect_resp = kRespOkay;
      env.drain();
      if (reads_of(env, line) != fetched + 1) env.fault("the dropped clean line was not fetched from DRAM");
      audit_invariants(env, "after the clean line was dropped");
      continue;
    }

    // Dirty A retained, then poisoned in place by a partial write
    env.note("variant %d: dirty A retained, then poisoned in place", variant);
    sc.write_full(a, 1);
    pred = sc.read(b, 1);
    if (!pred.retained || pred.victim_line != a) {
      env.fault("setup: the model did not retain A: " + pred.describe());
      return;
    }
    const int dest = pred.dest;
    int way = retained_way(a, home, dest);
    env.note("A retained in set %d way %d", dest, way);
    if (way < 0) {
      env.fault("A is not retained where the model put it");
      return;
    }
    ea.dirty = true;
    const uint64_t byte = a * kLineBytes + env.rng() % 32;
    if (!inject(env, 0, flip_for(env, ea, 0), [&] { env.write(2, byte, 0, 0, kBurstIncr, -1, 1); })) return;
    sc.model.access(a, 1, true);
    if (retained_way(a, home, dest) != way || !audit_tag(0, dest, way).dirty) {
      env.fault("the write into retained A moved it or left it clean");
      for (int w = 0; w < kScWays; w++) {
        const AuditTag at = audit_tag(0, home, w);
        if (at.valid) env.note("home set %d way %d: tag %07x retained %d dirty %d", home, w, at.tag, at.retained, at.dirty);
        const AuditTag dt = audit_tag(0, dest, w);
        if (dt.valid) env.note("destination set %d way %d: tag %07x retained %d source %u dirty %d", dest, w, dt.tag, dt.retained, dt.src_set, dt.dirty);
      }
    }
    clear_err_log(env);
    const uint64_t fetched = reads_of(env, a);
    read_covering(env, 3, ea);
    env.drain();
    read_covering(env, 4, ea);
    env.drain();
    want_counts(env, "two reads of poisoned retained A", 0, 2);
    // A retained copy is logged at its destination set and way
    const ErrLog log = read_err_log(env);
    if (!log.valid() || log.kind() != kKindData || log.slice() != 0 || log.addr != a * kLineBytes ||
        log.set() != dest || log.way() != way) {
      env.fault("poisoned retained A: log holds " + describe(log));
    }
    env.note("log of retained A: %s (home %d, destination %d way %d)", describe(log).c_str(), home, dest, way);
    expect_irq_err(env, true, "poisoned retained A");
    if (reads_of(env, a) != fetched) env.fault("poisoned dirty retained A was fetched again");
    if (retained_way(a, home, dest) != way) env.fault("poisoned dirty retained A left its destination");
    audit_invariants(env, "with poisoned dirty A retained");

    const size_t poison_before = env.ddr.poison_log.size();
    if (variant == 0) {
      // Clean: written back poisoned, kept clean; the next read drops it
      const auto [start, done] = maintain(env, kOpClean, kScopeRange, a, "clean of retained A");
      if (poisoned_writes_of(env, a, poison_before) != 1) env.fault("retained A not written back with AWUSER[0]");
      check_dram_line(env, a, {ea.ue}, start, done, "clean of retained A");
      accept_dram_copy(env, a);
      poisoned[a].insert(ea.ue);
      const AuditTag kept = audit_tag(0, dest, way);
      if (retained_way(a, home, dest) != way || kept.dirty) env.fault("retained A not kept clean after the clean");
      must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
      ErrLine now_clean = ea;
      read_covering(env, 0, now_clean);
      env.drain();
      want_counts(env, "read of cleaned poisoned retained A", 0, 1);
      if (retained_way(a, home, dest) >= 0) env.fault("the clean retained copy of A with a poisoned word was not dropped");
      audit_invariants(env, "after clean retained A was dropped");
      const uint64_t before = reads_of(env, a);
      env.read(1, a * kLineBytes, 3, 4, kBurstIncr, -1, 1)->expect_resp = kRespOkay;
      env.drain();
      if (reads_of(env, a) != before + 1) env.fault("A was not fetched from DRAM after its copy was dropped");
      if (poisoned_writes_of(env, a, poison_before) != 1) env.fault("dropped clean A was written back again");
    } else {
      // A miss in the destination through partition 1 evicts A, poisoned
      const uint64_t c = slice_set_lines(0, 0, dest, 1, 0x900 + env.rng() % 0x100)[0];
      const ScPrediction evict = sc.read(c, 1);
      if (evict.victim_line != a || evict.retained) env.fault("setup: the model does not evict A: " + evict.describe());
      if (poisoned_writes_of(env, a, poison_before) != 1) env.fault("evicted retained A not written back with AWUSER[0]");
      check_dram_line(env, a, {ea.ue}, env.cycle, env.cycle, "eviction of retained A");
      accept_dram_copy(env, a);
      poisoned[a].insert(ea.ue);
      audit_invariants(env, "after poisoned A was evicted");
    }
  }
  flush_all(env, poisoned);
}

// A poisoned read of a clean line races a partial write from another port

void test_err_race(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  auto either = allow_either(env);
  std::map<uint64_t, std::set<int>> poisoned;
  static const char* const kWriteKinds[] = {"inside the poisoned word", "beside it in its half", "in the other half",
                                            "over the whole word"};
  int after_end = 0;
  int outcomes[2] = {0, 0};
  const int cases = 28;
  for (int i = 0; i < cases && !env.hung; i++) {
    const int offset = -6 + static_cast<int>(env.rng() % 29);
    const int kind = i % 4;
    ErrLine e;
    e.slice = static_cast<int>(env.rng() % 4);
    e.set = 20 + 17 * i;
    e.line = line_in(2, e.slice, e.set, 0x500 + env.rng() % 0x1000);
    e.ue = static_cast<int>(env.rng() % kWordsPerRow);
    env.ddr.poison_ok.insert(e.line);
    if (!plant(env, e)) return;
    clear_err_log(env);

    // Place the write
    const uint64_t word = e.line * kLineBytes + 8 * static_cast<uint64_t>(e.ue);
    uint64_t waddr = word + 1 + env.rng() % 5;
    int wsize = 0;
    int wlen = 1;
    if (kind == 1) waddr = e.line * kLineBytes + 8 * static_cast<uint64_t>((e.ue + 1 + env.rng() % 3) % 4) + env.rng() % 6;
    if (kind == 2) waddr = e.line * kLineBytes + 32 + env.rng() % 30;
    if (kind == 3) {
      waddr = word;
      wsize = 3;
      wlen = 0;
    }
    const int rp = static_cast<int>(env.rng() % kNumPorts);
    const int wp = random_port_except(env, rp);
    either->insert(e.line);
    const uint64_t fetched = reads_of(env, e.line);
    TxnPtr rd;
    TxnPtr wr;
    if (offset >= 0) {
      rd = read_covering(env, rp, e);
      env.run(static_cast<uint64_t>(offset));
      wr = env.write(wp, waddr, wlen, wsize, kBurstIncr);
    } else {
      wr = env.write(wp, waddr, wlen, wsize, kBurstIncr);
      env.run(static_cast<uint64_t>(-offset));
      rd = read_covering(env, rp, e);
    }
    wr->expect_resp = kRespOkay;
    if (!env.drain()) return;
    // A write that missed fetched the line after its invalidation; one that hit read the
    // poisoned word with both rows
    const bool write_hit = reads_of(env, e.line) == fetched;

    // Two reads after: the line is either whole or poisoned, and stays so
    TxnPtr p1 = read_covering(env, random_port_except(env, rp), e);
    env.drain();
    TxnPtr p2 = read_covering(env, rp, e);
    env.drain();
    either->erase(e.line);
    const bool read_bad = has_error_beat(*rd);
    const bool still = has_error_beat(*p1);
    char buf[300];
    snprintf(buf, sizeof(buf), "case %d, write %s %d cycles after the read (ports %d and %d), line %09llx word %d",
             i, kWriteKinds[kind], offset, rp, wp, static_cast<unsigned long long>(e.line), e.ue);
    env.note("%s: read %s, line %s afterwards", buf, read_bad ? "SLVERR" : "OKAY", still ? "poisoned" : "whole");
    outcomes[still]++;
    after_end += wr->t_issue > rd->t_done;
    if (still != has_error_beat(*p2)) env.fault(std::string(buf) + ": two reads after the race disagree");
    if (still && !read_bad) env.fault(std::string(buf) + ": the read was OKAY, yet the line is poisoned afterwards");
    if (still && kind == 3) env.fault(std::string(buf) + ": the whole-word write did not clear the poison");
    // A write issued after the read ended comes after it, so it finds the line dropped
    if (still && wr->t_issue > rd->t_done) env.fault(std::string(buf) + ": the write came after the SLVERR read, yet the line is poisoned");
    const int slverr_reads = read_bad + still + has_error_beat(*p2);
    const uint32_t count = env.apb_read(reg::kErrCount) >> 16;
    const uint32_t want = static_cast<uint32_t>(slverr_reads) + (write_hit ? 1u : 0u);
    if (count != want) {
      env.fault(std::string(buf) + ": ERR_COUNT.UNCORRECTABLE " + std::to_string(count) + " for " +
                std::to_string(slverr_reads) + " SLVERR reads and a write that " +
                (write_hit ? "hit" : "missed"));
    }
    if (count > 0) want_log(env, buf, kKindData, e.slice, e.set, -1, e.line, count > 1);
    if (count > 0) expect_irq_err(env, true, buf);

    // Clean: a poisoned line leaves with AWUSER[0], a whole one without
    const size_t poison_before = env.ddr.poison_log.size();
    const auto [start, done] = maintain(env, kOpClean, kScopeRange, e.line, "clean after the race");
    const size_t marked = poisoned_writes_of(env, e.line, poison_before);
    if (marked != (still ? 1u : 0u)) env.fault(std::string(buf) + ": " + std::to_string(marked) + " write-backs with AWUSER[0]");
    std::set<int> skip;
    if (still) skip.insert(e.ue);
    check_dram_line(env, e.line, skip, start, done, buf);
    if (still) {
      poisoned[e.line].insert(e.ue);
      accept_dram_copy(env, e.line);
    }
  }
  env.note("%d races left the line whole, %d left it poisoned; %d writes issued after the read ended", outcomes[0],
           outcomes[1], after_end);
  flush_all(env, poisoned);
}

// Errors of several slices in one cycle

void test_err_same_cycle(Env& env) {
  if (!bring_up(env, true, 2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE.ERR");
  std::map<uint64_t, std::set<int>> poisoned;
  const int set = 64 + static_cast<int>(env.rng() % 256);

  // Poisoned dirty lines and lines with two corrected words, one of each per slice
  std::array<ErrLine, 4> bad;
  std::array<ErrLine, 4> soft;
  for (int h = 0; h < 4; h++) {
    bad[h].slice = soft[h].slice = h;
    bad[h].set = set;
    soft[h].set = set + 1;
    bad[h].line = line_in(2, h, set, 0x600);
    soft[h].line = line_in(2, h, set + 1, 0x600);
    bad[h].dirty = soft[h].dirty = true;
    bad[h].ue = static_cast<int>(env.rng() % kWordsPerRow);
    soft[h].se = {0, 3};
    env.ddr.poison_ok.insert(bad[h].line);
    poisoned[bad[h].line].insert(bad[h].ue);
    if (!plant(env, bad[h]) || !plant(env, soft[h])) return;
  }

  // Full-line reads from ports 0 to 3 in one cycle, port h to slice h
  auto together = [&](const std::vector<int>& slices, bool use_bad, std::vector<TxnPtr>* out) {
    for (int h : slices) {
      const ErrLine& e = use_bad ? bad[h] : soft[h];
      TxnPtr t = env.read(h, e.line * kLineBytes, 3, 4, kBurstIncr, 5, 0);
      expect_for(t, e);
      out->push_back(t);
    }
    env.drain();
  };
  auto same_timing = [](const std::vector<TxnPtr>& reads) {
    for (const TxnPtr& t : reads) {
      if (t->t_accept != reads[0]->t_accept || t->t_first != reads[0]->t_first) return false;
    }
    return true;
  };

  // Corrected words of four slices together: all counted, nothing logged
  clear_err_log(env);
  std::vector<TxnPtr> reads;
  together({0, 1, 2, 3}, false, &reads);
  want_counts(env, "corrected words of four slices together", 8, 0);
  if (read_err_log(env).valid()) env.fault("corrected words were logged");
  expect_irq_err(env, false, "corrected words of four slices together");

  // Poisoned words of four slices together: the lowest slice is logged
  clear_err_log(env);
  reads.clear();
  together({0, 1, 2, 3}, true, &reads);
  want_counts(env, "poisoned words of four slices together", 0, 4);
  {
    const ErrLog log = read_err_log(env);
    const bool tie = same_timing(reads);
    env.note("four slices together, reads %s: %s", tie ? "in step" : "not in step", describe(log).c_str());
    const int want = tie ? 0 : log.slice();
    want_log(env, "poisoned words of four slices together", kKindData, want, set, 0, bad[want].line, true);
  }
  expect_irq_err(env, true, "poisoned words of four slices together");

  // Mixed: corrected in slices 0 and 2, poisoned in 1 and 3, with the log already full
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  const ErrLog full = read_err_log(env);
  reads.clear();
  for (int h = 0; h < 4; h++) {
    const ErrLine& e = h % 2 ? bad[h] : soft[h];
    TxnPtr t = env.read(h, e.line * kLineBytes, 3, 4, kBurstIncr, 9, 0);
    expect_for(t, e);
  }
  env.drain();
  want_counts(env, "mixed errors with the log full", 4, 2);
  const ErrLog after = read_err_log(env);
  if (after.status != full.status || after.loc != full.loc || after.addr != full.addr) {
    env.fault("the log changed while VALID was set: " + describe(after));
  }

  // Two slices swept from three cycles apart to three cycles the other way
  int checked_ties = 0;
  int agree = 0;
  int disagree = 0;
  std::vector<std::pair<int, int>> ties;
  static const int kPairs[][2] = {{0, 3}, {1, 2}, {0, 1}, {2, 3}};
  for (const auto& pair : kPairs) {
    if (env.hung) break;
    const int lo = pair[0];
    const int hi = pair[1];
    for (int d = -3; d <= 3 && !env.hung; d++) {
      clear_err_log(env);
      TxnPtr tl;
      TxnPtr th;
      auto issue = [&](int h) {
        TxnPtr t = env.read(h, bad[h].line * kLineBytes, 3, 4, kBurstIncr, 12, 0);
        expect_for(t, bad[h]);
        return t;
      };
      if (d >= 0) {
        tl = issue(lo);
        env.run(static_cast<uint64_t>(d));
        th = issue(hi);
      } else {
        th = issue(hi);
        env.run(static_cast<uint64_t>(-d));
        tl = issue(lo);
      }
      env.drain();
      const ErrLog log = read_err_log(env);
      char buf[160];
      snprintf(buf, sizeof(buf), "slices %d and %d, %d cycles apart", lo, hi, d);
      if (!log.valid() || !log.overflow() || (log.slice() != lo && log.slice() != hi) ||
          log.uncorrectable() != 2 || log.addr != bad[log.slice()].line * kLineBytes) {
        env.fault(std::string(buf) + ": log holds " + describe(log) + ", count " + std::to_string(log.uncorrectable()));
        continue;
      }
      const int64_t gap = static_cast<int64_t>(tl->t_first) - static_cast<int64_t>(th->t_first);
      if (gap == 0) {
        ties.emplace_back(lo, log.slice());
      } else {
        const int earlier = gap < 0 ? lo : hi;
        (log.slice() == earlier ? agree : disagree)++;
      }
    }
  }
  env.note("separated errors: %d logged the earlier read's slice, %d did not; %zu ties", agree, disagree, ties.size());
  // Read timing stands for detection time only when every separated case agreed with it
  if (disagree == 0) {
    for (const auto& [lo, logged] : ties) {
      checked_ties++;
      if (logged != lo) {
        char buf[160];
        snprintf(buf, sizeof(buf), "errors of slices %d and higher in step: slice %d logged", lo, logged);
        env.fault(buf);
      }
    }
  }
  env.note("%d ties checked against the lowest-slice rule", checked_ties);

  // A memory read error and poisoned words in the same few cycles
  clear_err_log(env);
  const uint64_t missing = line_in(2, 0, set + 2, 0x700);
  env.ddr.set_error(missing, true, env.cycle, 1);
  TxnPtr miss = env.read(4, missing * kLineBytes, 3, 4, kBurstIncr, 1, 0);
  miss->expect_resp = kRespSlverr;
  env.run(static_cast<uint64_t>(env.ddr.knobs.lat_min));
  reads.clear();
  for (int h = 0; h < 4; h++) {
    TxnPtr t = env.read(h, bad[h].line * kLineBytes, 3, 4, kBurstIncr, 13, 0);
    expect_for(t, bad[h]);
  }
  env.drain();
  env.ddr.set_error(missing, false, env.cycle);
  {
    const ErrLog log = read_err_log(env);
    env.note("memory read error beside four poisoned reads: %s", describe(log).c_str());
    if (!log.valid() || !log.overflow() || log.uncorrectable() != 5) {
      env.fault("memory read error beside four poisoned reads: " + describe(log) + ", count " +
                std::to_string(log.uncorrectable()));
    }
    if (log.valid() && log.kind() == kKindMemRead && log.addr != missing * kLineBytes) env.fault("memory read error logged with a wrong address");
  }
  expect_irq_err(env, true, "memory read error beside poisoned reads");

  // A tag parity error in slice 2 read together with poisoned words of slices 0, 1 and 3
  const uint64_t tagged = line_in(2, 2, set + 3, 0x780);
  const uint32_t tag_parity_bit = 20;
  must_write(env, reg::kErrInjBits, tag_parity_bit, "ERR_INJ_BITS");
  must_write(env, reg::kErrInj, kInjArm | (2u << 2) | 2u, "ERR_INJ tag");
  env.read(0, tagged * kLineBytes + 32, 1, 4, kBurstIncr);
  env.drain();
  if (env.apb_read(reg::kErrInj) & kInjArm) env.fault("tag ERR_INJ.ARM still set after the fill");
  clear_err_log(env);
  const uint64_t fetched = reads_of(env, tagged);
  for (int h = 0; h < 4; h++) {
    if (h == 2) {
      env.read(h, tagged * kLineBytes, 3, 4, kBurstIncr, 14, 0)->expect_resp = kRespOkay;
      continue;
    }
    expect_for(env.read(h, bad[h].line * kLineBytes, 3, 4, kBurstIncr, 14, 0), bad[h]);
  }
  env.drain();
  {
    const ErrLog log = read_err_log(env);
    env.note("tag error beside three poisoned reads: %s", describe(log).c_str());
    const bool tag_ok = log.kind() == 1 && log.slice() == 2 && log.set() == set + 3 && log.addr == tagged * kLineBytes &&
                        (log.syndrome() & 1);
    const bool data_ok = log.kind() == kKindData && log.slice() != 2 && log.set() == set && log.addr == bad[log.slice()].line * kLineBytes;
    if (!log.valid() || !log.overflow() || log.uncorrectable() != 4 || !(tag_ok || data_ok)) {
      env.fault("tag error beside three poisoned reads: " + describe(log) + ", count " + std::to_string(log.uncorrectable()));
    }
  }
  if (reads_of(env, tagged) != fetched + 1) env.fault("the line with a tag error was not fetched again");
  expect_irq_err(env, true, "tag error beside poisoned reads");
  flush_all(env, poisoned);
}

// Counts run exactly up to 0xFFFF and stay there

void test_err_saturate(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::map<uint64_t, std::set<int>> poisoned;
  std::array<ErrLine, 4> soft;
  std::array<ErrLine, 4> bad;
  for (int h = 0; h < 4; h++) {
    soft[h].slice = bad[h].slice = h;
    soft[h].set = 200 + h;
    bad[h].set = 300 + h;
    soft[h].line = line_in(2, h, soft[h].set, 0x800 + env.rng() % 0x1000);
    bad[h].line = line_in(2, h, bad[h].set, 0x800 + env.rng() % 0x1000);
    soft[h].dirty = bad[h].dirty = true;
    soft[h].se = {0, 1};
    bad[h].ue = 0;
    env.ddr.poison_ok.insert(bad[h].line);
    poisoned[bad[h].line] = {0, 1};
    if (!plant(env, soft[h]) || !plant(env, bad[h])) return;

    // Poison word 1 as well, by a write into word 2 or 3 that rewrites the low row
    Flip second;
    second.bit_a = row_bit(1, static_cast<int>(env.rng() % 36));
    second.bit_b = row_bit(1, 36 + static_cast<int>(env.rng() % 36));
    second.twice = true;
    const uint64_t byte = bad[h].line * kLineBytes + 16 + env.rng() % 16;
    if (!inject(env, h, second, [&] { env.write(0, byte, 0, 0, kBurstIncr); })) return;
  }
  clear_err_log(env);

  // Reads of beat 0, each finding two error words, in chunks from five ports, the count checked
  // after each chunk
  auto run_up = [&](const std::array<ErrLine, 4>& lines, bool corrected) {
    const uint32_t per_read = 2;
    uint64_t total = 0;
    int chunk = 0;
    while (total < 0xFFFF + 64 && !env.hung) {
      for (int k = 0; k < 400; k++) {
        for (int p = 0; p < kNumPorts; p++) {
          const ErrLine& e = lines[(k + p) % 4];
          expect_for(env.read(p, e.line * kLineBytes, 0, 4, kBurstIncr), e);
          total += per_read;
        }
      }
      if (!env.drain()) return;
      const uint32_t count = env.apb_read(reg::kErrCount);
      const uint32_t want = static_cast<uint32_t>(std::min<uint64_t>(total, 0xFFFF));
      const uint32_t got = corrected ? count & 0xFFFF : count >> 16;
      const uint32_t other = corrected ? count >> 16 : count & 0xFFFF;
      if (chunk++ % 8 == 0 || got != want) {
        env.note("%s count %u after %llu words", corrected ? "corrected" : "uncorrectable", got,
                 static_cast<unsigned long long>(total));
      }
      if (got != want || other != 0) {
        char buf[200];
        snprintf(buf, sizeof(buf), "ERR_COUNT %08x after %llu %s words, expected %u in that field and 0 in the other",
                 count, static_cast<unsigned long long>(total), corrected ? "corrected" : "uncorrectable", want);
        env.fault(buf);
        return;
      }
    }
  };
  env.note("corrected words up to saturation");
  run_up(soft, true);
  if (read_err_log(env).valid()) env.fault("corrected words were logged");
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  env.note("uncorrectable words up to saturation");
  run_up(bad, false);
  const ErrLog log = read_err_log(env);
  if (!log.valid() || !log.overflow() || log.kind() != kKindData) env.fault("log after the uncorrectable words: " + describe(log));
  must_write(env, reg::kErrCount, 0, "ERR_COUNT clear");
  want_counts(env, "after clearing saturated counts", 0, 0);
  flush_all(env, poisoned);
}

TestRegistrar reg_err_saturate("err_saturate", test_err_saturate);
TestRegistrar reg_err_burst_counts("err_burst_counts", test_err_burst_counts);
TestRegistrar reg_err_clean_reread("err_clean_reread", test_err_clean_reread);
TestRegistrar reg_err_dirty_keep("err_dirty_keep", test_err_dirty_keep);
TestRegistrar reg_err_retained("err_retained", test_err_retained);
TestRegistrar reg_err_race("err_race", test_err_race);
TestRegistrar reg_err_same_cycle("err_same_cycle", test_err_same_cycle);

}  // namespace
