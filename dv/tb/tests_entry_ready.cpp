// CAR entry while memory-ready rises

#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSets = 512;
constexpr int kWritten = 16;
constexpr int kFirstSet = 66;
constexpr int kSetStep = 28;
// The walk decides the lines of these sets within a few hundred cycles of the rise, so
// either outcome is accepted there
constexpr int kUnpinnedSets = 64;
constexpr uint64_t kEntryGap = 20;
constexpr uint64_t kRiseCycle = 10;
constexpr uint64_t kQuiet = 2000;
constexpr uint64_t kEntryTimeout = 200000;
constexpr uint64_t kNearBase = 0x301620000ULL;
constexpr uint64_t kFullStrobes = ~0ULL;
constexpr uint64_t kPageLines = 4096 / kLineBytes;

// Slices, locked ways, CAR partition, and whether the second entry moves the window
struct EntryCase {
  int slices_log2;
  int ways;
  int part;
  bool move_base;
};

const EntryCase kRiseCases[] = {
    {2, 1, 0, false}, {2, 3, 4, false}, {1, 1, 0, false},
    {1, 2, 6, false}, {2, 1, 0, true},  {1, 2, 3, true},
};
const EntryCase kLowCases[] = {{2, 1, 0, false}, {1, 2, 6, false}};

std::string count_text(int got, size_t of) {
  return std::to_string(got) + " of " + std::to_string(of);
}

// Window line of chunk `chunk` and slice position `position` in a set
uint64_t chunk_line(const CarWindow& w, int slices_log2, int chunk, int position, int set) {
  const uint64_t chunk_lines = static_cast<uint64_t>(kSets) << slices_log2;
  return w.first() + static_cast<uint64_t>(chunk) * chunk_lines +
         static_cast<uint64_t>(position) * kSets + static_cast<uint64_t>(set);
}

// Sixteen lines in sets 66 to 486, over every slice and chunk of the window
std::vector<uint64_t> written_lines(const CarWindow& w, int slices_log2) {
  const int slices = 1 << slices_log2;
  std::vector<uint64_t> lines;
  for (int i = 0; i < kWritten; i++) {
    lines.push_back(chunk_line(w, slices_log2, (i / slices) % w.ways, i % slices,
                               kFirstSet + kSetStep * i));
  }
  return lines;
}

// Reads the window in 4 KiB bursts; the model checks the data
bool read_window(Env& env, const CarWindow& w, const char* what) {
  env.note("reading %s, %llu lines", what, static_cast<unsigned long long>(w.end() - w.first()));
  int p = 0;
  for (uint64_t line = w.first(); line < w.end(); line += kPageLines) {
    TxnPtr t = env.read(p, line * kLineBytes, 255, 4, kBurstIncr);
    t->expect_resp = kRespOkay;
    p = (p + 1) % kNumPorts;
  }
  return env.drain();
}

// State of the dirty lines before the second entry
struct Snapshot {
  std::vector<uint64_t> lines;
  std::set<uint64_t> written;
  std::map<uint64_t, LineData> want;
  std::map<uint64_t, LineData> dram;
};

bool take_snapshot(Env& env, const CarWindow& w, const std::vector<uint64_t>& written,
                   Snapshot* snap) {
  snap->written.insert(written.begin(), written.end());
  for (uint64_t line = w.first(); line < w.end(); line++) {
    snap->lines.push_back(line);
    snap->want[line] = line_now(env, line);
    snap->dram[line] = env.ddr.read_line(line);
  }
  for (uint64_t line : written) {
    if (snap->want[line] != snap->dram[line]) continue;
    env.fault("window line " + hex(line * kLineBytes) +
              " was written with DRAM's own data: the test lost its aim");
    return false;
  }
  return true;
}

// Keep exit, then CAR_CMD.ENTER of `w` 20 cycles later; returns the entry's access cycle
uint64_t reenter(Env& env, const CarWindow& old_window, const CarWindow& w, bool rise) {
  const uint64_t exit_at = env.cycle + 2;
  if (!env.apb_write_at(exit_at, reg::kCarCmd, reg::kCarExit)) {
    env.fault("keep CAR_CMD.EXIT refused or late");
    env.hung = true;
    return 0;
  }
  env.model.car_end(exit_at + 1, true);
  env.note("keep exit in cycle %llu", static_cast<unsigned long long>(exit_at));

  // Check the exit, then move the window if asked
  env.run(exit_at + 4 - env.cycle);
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after the keep exit");
  if (w.base != old_window.base) write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");

  // Enter again in cycle 20 after the exit
  const uint64_t entry = exit_at + kEntryGap;
  env.model.pin(entry);
  if (!env.apb_write_at(entry, reg::kCarCmd, reg::kCarEnter)) {
    env.fault("CAR_CMD.ENTER after a keep exit refused or late");
    env.hung = true;
    return 0;
  }
  env.note("CAR_CMD.ENTER of window %s in cycle %llu (cycle 0)", hex(w.base).c_str(),
           static_cast<unsigned long long>(entry));

  // Raise memory-ready in cycle 10
  if (rise) {
    env.run(entry + kRiseCycle - env.cycle);
    env.set_mem_ready(true);
    env.note("memory-ready raised in cycle %llu", static_cast<unsigned long long>(kRiseCycle));
  }
  return entry;
}

// The entry's writes of the old window's dirty lines, against what the rule allows
void check_removal(Env& env, const Snapshot& snap, size_t writes_from, size_t writes_by_done,
                   uint64_t entry, uint64_t done, bool rise, const std::string& context) {
  int written_in_dram = 0;
  int written_sent = 0;
  int others_in_dram = 0;
  int others_sent = 0;
  size_t others = 0;
  int bad_lines = 0;
  std::string first_bad;
  for (uint64_t line : snap.lines) {
    const int writes = writes_of(env, line, writes_from);
    const LineData now = env.ddr.read_line(line);
    const bool kept = now == snap.want.at(line);
    const bool old = now == snap.dram.at(line);
    const bool pinned = static_cast<int>(line % kSets) >= kUnpinnedSets;
    if (snap.written.count(line)) {
      written_in_dram += kept ? 1 : 0;
      written_sent += writes ? 1 : 0;
    } else if (pinned) {
      others++;
      others_in_dram += kept ? 1 : 0;
      others_sent += writes ? 1 : 0;
    }
    bool right = false;
    if (!rise) {
      right = writes == 0 && old;
    } else if (pinned) {
      right = writes == 1 && kept;
    } else {
      right = (writes == 1 && kept) || (writes == 0 && old);
    }
    if (right) continue;
    if (bad_lines++ == 0) {
      first_bad = hex(line * kLineBytes) + " (set " + std::to_string(line % kSets) + ", " +
                  std::to_string(writes) + " writes, DRAM " +
                  (kept ? "holds the dirty copy" : old ? "as before" : "holds other data") + ")";
    }
  }

  // Every manager write is one whole line of the old window
  std::map<uint64_t, int> strays;
  int partial = 0;
  for (size_t i = writes_from; i < env.ddr.write_log.size(); i++) {
    const auto& [line, strobes] = env.ddr.write_log[i];
    if (!snap.want.count(line)) strays[line]++;
    if (strobes != kFullStrobes) partial++;
  }

  // First and last AW of the written lines, from cycle 0
  uint64_t first_aw = 0;
  uint64_t last_aw = 0;
  for (const auto& event : env.ddr.events) {
    if (event.kind != 'W' || event.cycle < entry || !snap.written.count(event.line)) continue;
    if (!first_aw) first_aw = event.cycle - entry;
    last_aw = event.cycle - entry;
  }
  const std::string aw_text =
      written_sent ? "AW from cycle " + std::to_string(first_aw) + " to " + std::to_string(last_aw)
                   : "no AW";
  env.note("%s: MAINT_DONE seen %llu cycles after cycle 0; written lines: %d of %d in DRAM, %d "
           "written back (%s); other dirty lines in sets %d to 511: %d of %zu in DRAM, %d "
           "written back; %zu manager writes, %zu of them with B by MAINT_DONE, %llu memory "
           "reads",
           context.c_str(), static_cast<unsigned long long>(done - entry), written_in_dram,
           kWritten, written_sent, aw_text.c_str(), kUnpinnedSets, others_in_dram, others,
           others_sent, env.ddr.write_log.size() - writes_from, writes_by_done - writes_from,
           static_cast<unsigned long long>(env.ddr.reads));

  // Report each broken rule
  const std::string rule =
      rise ? "; a dirty copy that the entry removes or evicts after memory-ready has risen must be "
             "written back once, as a whole line"
           : "; with memory-ready low through the entry its dirty copies are discarded";
  if (bad_lines) {
    env.fault(context + ": " + std::to_string(bad_lines) + " old window lines wrong (first " +
              first_bad + "); " + count_text(written_in_dram, snap.written.size()) +
              " written lines in DRAM, " + count_text(written_sent, snap.written.size()) +
              " written on the manager port, " + count_text(others_sent, others) +
              " other dirty lines in sets " + std::to_string(kUnpinnedSets) +
              " to 511 written back" + rule);
  }
  if (!strays.empty()) {
    env.fault(context + ": " + std::to_string(strays.size()) + " lines outside the old window " +
              "written, first " + hex(strays.begin()->first * kLineBytes) +
              "; only the old window's lines were cached");
  }
  if (partial) {
    env.fault(context + ": " + std::to_string(partial) +
              " write-backs without every strobe set; a write-back is a whole line");
  }
  if (env.ddr.reads) {
    env.fault(context + ": " + std::to_string(env.ddr.reads) +
              " memory reads; the entry reads nothing and the ports were quiet");
  }
}

void run_case(Env& env, const EntryCase& c, bool rise) {
  const int slices_log2 = c.slices_log2;
  if (!bring_up(env, true, slices_log2, false)) return;
  const CarWindow first = car_window(slices_log2, c.ways, c.part, kNearBase);
  CarWindow second = first;
  if (c.move_base) second = car_window(slices_log2, c.ways, c.part, first.base + 4 * first.size);
  env.note("%d slices, %d locked %s, partition %d, second entry %s, memory-ready %s",
           1 << slices_log2, c.ways, c.ways == 1 ? "way" : "ways", c.part,
           c.move_base ? "at a new base" : "at the same base",
           rise ? "rising in cycle 10" : "low throughout");

  // First entry before memory-ready, boot writes, quiet ports
  const uint64_t start = car_start(env, first, kExitKeep);
  if (!start || !car_live(env, first, start)) return;
  if (!read_window(env, first, "the first window")) return;
  const std::vector<uint64_t> written = written_lines(first, slices_log2);
  env.note("full-line writes of %d window lines, the lowest %s in set %d", kWritten,
           hex(written.front() * kLineBytes).c_str(), kFirstSet);
  if (!boot_writes(env, written)) return;
  if (env.ddr.reads || env.ddr.writes) {
    env.fault("memory traffic before memory-ready");
    return;
  }
  Snapshot snap;
  if (!take_snapshot(env, first, written, &snap)) return;

  // Keep exit and second entry
  env.ddr.log_events = true;
  const size_t writes_from = env.ddr.write_log.size();
  const uint64_t entry = reenter(env, first, second, rise);
  if (!entry) return;
  const uint64_t done = maint_wait(env, "second CAR entry", kEntryTimeout);
  env.model.unpin(entry);
  if (!done) return;
  const size_t writes_by_done = env.ddr.write_log.size();
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after the second CAR entry");
  const LineData zero{};
  for (uint64_t line = second.first(); line < second.end(); line++) env.model.set_line(line, zero);
  env.model.car_live(second.base, second.size, env.cycle);

  // Quiet period, then the removed lines
  if (!env.drain()) return;
  env.run(kQuiet);
  if (!env.drain()) return;
  const std::string context =
      std::string(c.move_base ? "CAR entry at a new base" : "CAR entry at the same base") +
      " after a keep exit, " + std::to_string(1 << slices_log2) + " slices, " +
      std::to_string(c.ways) + (c.ways == 1 ? " way" : " ways") +
      (rise ? ", memory-ready rising in cycle 10" : ", memory-ready low");
  check_removal(env, snap, writes_from, writes_by_done, entry, done, rise, context);

  // New window reads zeros from the cache
  const uint64_t reads = env.ddr.reads;
  if (!read_window(env, second, "the second window")) return;
  if (env.ddr.reads != reads) {
    env.fault(std::to_string(env.ddr.reads - reads) + " memory reads for the live window");
  }

  // Control: nothing goes out once memory-ready rises
  if (!rise) {
    env.set_mem_ready(true);
    env.note("memory-ready raised after the entry");
    env.run(kQuiet);
    if (!env.drain()) return;
    if (env.ddr.writes || env.ddr.reads) {
      env.fault(std::to_string(env.ddr.writes) + " memory writes and " +
                std::to_string(env.ddr.reads) + " reads after memory-ready rose, with only the " +
                "live window cached; the discarded copies must never be written");
    }
  }

  // Old window read from DRAM, which must hold the written-back copies
  if (c.move_base) {
    for (uint64_t line : snap.lines) {
      if (static_cast<int>(line % kSets) < kUnpinnedSets) {
        env.model.set_line(line, env.ddr.read_line(line));
      }
    }
    if (!read_window(env, first, "the old window")) return;
  }

  if (!env.drain()) return;
  expect_reg(env, reg::kStatus, reg::kStatusIdle, reg::kStatusIdle, "STATUS.IDLE at the end");
}

// Dirty window lines after a keep exit, a second entry, memory-ready rising in its cycle 10
void test_entry_ready_rise(Env& env) {
  const size_t count = sizeof(kRiseCases) / sizeof(kRiseCases[0]);
  run_case(env, kRiseCases[(env.seed - 1) % count], true);
}

// The same with memory-ready low through the entry: the copies are discarded
void test_entry_ready_low(Env& env) {
  const size_t count = sizeof(kLowCases) / sizeof(kLowCases[0]);
  run_case(env, kLowCases[(env.seed - 1) % count], false);
}

TestRegistrar reg_entry_ready_rise("entry_ready_rise", test_entry_ready_rise);
TestRegistrar reg_entry_ready_low("entry_ready_low", test_entry_ready_low);

}  // namespace
