// Maintenance across a flush or discard CAR exit

#include <algorithm>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kCarPart = 2;
constexpr int kCarWays = 2;
// Cycles the block may take to show a finished command in STATUS after its MAINT_DONE
constexpr int kStatusLag = 32;
constexpr uint64_t kWalkTimeout = 400000;

const char* const kOperationNames[] = {"", "clean", "invalidate", "clean-and-invalidate"};
const char* const kScopeNames[] = {"a range over the window", "", "", "the whole cache"};
const char* const kExitNames[] = {"keep", "flush", "discard"};

// One seed: the slice count, the exit mode, the command and the access cycle of the exit
// after the one of MAINT_CMD
struct ExitRound {
  int slices_log2;
  int exit_mode;
  int op;
  int scope;
  uint64_t gap;
};

// Seeds 1 to 8 take each operation with both exit modes and both scopes of each mode
const ExitRound kExitRounds[] = {
    {0, kExitFlush, kOpClean, kScopeAll, 2},
    {1, kExitDiscard, kOpClean, kScopeRange, 4},
    {2, kExitFlush, kOpInval, kScopeRange, 6},
    {0, kExitDiscard, kOpInval, kScopeAll, 3},
    {1, kExitFlush, kOpCleanInval, kScopeAll, 5},
    {2, kExitDiscard, kOpCleanInval, kScopeRange, 2},
    {1, kExitDiscard, kOpClean, kScopeAll, 6},
    {0, kExitFlush, kOpCleanInval, kScopeRange, 3},
};

// Every DRAM byte of the line is one a read over [from, to] could return
bool dram_holds_write(Env& env, uint64_t line, uint64_t from, uint64_t to) {
  const LineData data = env.ddr.read_line(line);
  for (int i = 0; i < kLineBytes; i++) {
    if (!env.model.legal_between(line * kLineBytes + i, from, to).count(data[i])) return false;
  }
  return true;
}

// Cycles at which each command was seen done, 0 while it runs
struct DoneCycles {
  uint64_t command = 0;
  uint64_t exit = 0;
};

// Both commands raise the one MAINT_DONE bit. At each MAINT_DONE the busy bits of STATUS tell
// whose it is, and one MAINT_DONE stands for both when they finish together. Calls
// `on_command` once, in the cycle the maintenance command is seen done.
bool wait_both(Env& env, DoneCycles* done, const std::function<void()>& on_command) {
  const uint64_t begin = env.cycle;
  int raised_count = 0;
  while (!env.hung && (!done->command || !done->exit)) {
    if (env.cycle - begin > kWalkTimeout) {
      const char* late = done->command ? "CAR exit" : "maintenance command";
      env.fault(std::string("MAINT_DONE of the ") + late + " not raised within " +
                std::to_string(kWalkTimeout) + " cycles");
      env.hung = true;
      return false;
    }

    // Poll MAINT_DONE, then STATUS
    bool raised = (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) != 0;
    uint64_t seen = env.cycle;
    if (raised) must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
    uint32_t status = env.apb_read(reg::kStatus);
    auto finished = [&](uint32_t s) {
      return (!done->command && !(s & reg::kStatusMaintBusy)) ||
             (!done->exit && !(s & reg::kStatusCarBusy));
    };

    // Give STATUS its lag after a MAINT_DONE
    for (int waited = 0; raised && !finished(status) && waited < kStatusLag; waited += 4) {
      env.run(4);
      status = env.apb_read(reg::kStatus);
    }
    if (raised) raised_count++;
    if (raised && !finished(status)) {
      env.fault("MAINT_DONE raised in cycle " + std::to_string(seen) +
                " while STATUS shows both the maintenance command and the CAR exit running");
    }

    // A command shown done between polls must raise MAINT_DONE, unless its MAINT_DONE was
    // cleared together with the other's
    if (!raised && finished(status)) {
      for (int waited = 0; waited < kStatusLag && !raised; waited += 4) {
        env.run(4);
        raised = (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) != 0;
      }
      seen = env.cycle;
      if (raised) {
        must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
        raised_count++;
      } else if (raised_count == 0) {
        env.fault("STATUS shows a command done in cycle " + std::to_string(seen) +
                  " with no MAINT_DONE raised");
      } else {
        env.note("a MAINT_DONE stands for both commands");
      }
    }

    if (!done->command && !(status & reg::kStatusMaintBusy)) {
      done->command = seen;
      env.note("MAINT_DONE of the maintenance command seen in cycle %llu, STATUS %02x",
               static_cast<unsigned long long>(seen), status);
      on_command();
    }
    if (!done->exit && !(status & reg::kStatusCarBusy)) {
      done->exit = seen;
      env.note("MAINT_DONE of the CAR exit seen in cycle %llu, STATUS %02x",
               static_cast<unsigned long long>(seen), status);
    }
    if (!done->command || !done->exit) env.run(16);
  }
  return !env.hung;
}

// A clean, invalidate or clean-and-invalidate of the whole cache or of a range, started with
// eight dirty lines in the live window, and a flush or discard CAR_CMD.EXIT a few cycles
// later, before the walk reaches the lines' sets. CAR is not live from the exit on, so the
// command no longer skips the locked ways when it meets the written lines.
void test_maint_exit_walk(Env& env) {
  const ExitRound& round = kExitRounds[(env.seed - 1) % 8];
  const int slices_log2 = round.slices_log2;
  const bool cleans = (round.op & kOpClean) != 0;
  const bool invalidates = (round.op & kOpInval) != 0;
  const bool flush = round.exit_mode == kExitFlush;
  const std::string what =
      std::string(kOperationNames[round.op]) + " of " + kScopeNames[round.scope];
  if (!bring_up(env, true, slices_log2)) return;
  env.note("%s with %d slices, %s exit %llu cycles after the start", what.c_str(),
           1 << slices_log2, kExitNames[round.exit_mode],
           static_cast<unsigned long long>(round.gap));
  if (invalidates && !backdoor_present()) {
    env.fault("the backdoor is needed to see whether the invalidated lines are cached");
    return;
  }

  // Enter CAR
  const CarWindow w =
      car_window(slices_log2, kCarWays, kCarPart, 0x50000000ULL + (env.seed << 23));
  const uint64_t entry = car_start(env, w, round.exit_mode);
  if (!entry || !car_live(env, w, entry)) return;

  // Dirty window lines well past the first sets
  std::vector<uint64_t> written;
  for (int i = 0; i < 8; i++) {
    written.push_back(car_window_line(w, slices_log2, i % (1 << slices_log2), 128 + 48 * i));
  }
  env.note("full-line writes of %zu window lines in sets 128 to 464", written.size());
  if (!boot_writes(env, written)) return;

  // Keep DRAM's data of the window and the written data
  std::vector<LineData> old_data;
  for (uint64_t line = w.first(); line < w.end(); line++) {
    old_data.push_back(env.ddr.read_line(line));
  }
  std::vector<LineData> new_data;
  for (uint64_t line : written) {
    new_data.push_back(line_now(env, line));
    if (new_data.back() == old_data[line - w.first()]) {
      env.fault("window line " + hex(line * kLineBytes) + " was written with DRAM's own data: " +
                "the test lost its aim");
      return;
    }
  }

  // Range over the whole window
  if (round.scope == kScopeRange) {
    write_addr(env, reg::kMaintStartLo, w.base, "MAINT_START");
    write_addr(env, reg::kMaintEndLo, w.base + w.size - kLineBytes, "MAINT_END");
  }

  // Start the command, then the exit `gap` cycles later
  if (!env.drain()) return;
  const size_t writes_from = env.ddr.write_log.size();
  const uint64_t start = env.cycle + 2;
  const uint64_t exit_at = start + round.gap;
  env.model.pin(start);
  const uint32_t command = static_cast<uint32_t>(round.op) |
                           (static_cast<uint32_t>(round.scope) << 4) | reg::kMaintStart;
  if (!env.apb_write_at(start, reg::kMaintCmd, command)) {
    env.fault("MAINT_CMD " + what + " refused");
    env.hung = true;
    return;
  }
  if (!env.apb_write_at(exit_at, reg::kCarCmd, reg::kCarExit)) {
    env.fault(std::string(kExitNames[round.exit_mode]) +
              " CAR_CMD.EXIT refused while maintenance runs, though CAR is live and not busy");
    env.hung = true;
    return;
  }
  env.model.car_end(exit_at + 1);
  env.note("%s started in cycle %llu, %s exit in cycle %llu", what.c_str(),
           static_cast<unsigned long long>(start), kExitNames[round.exit_mode],
           static_cast<unsigned long long>(exit_at));
  expect_reg(env, reg::kStatus,
             reg::kStatusCarLive | reg::kStatusCarBusy | reg::kStatusMaintBusy,
             reg::kStatusCarBusy | reg::kStatusMaintBusy, "STATUS after the exit");

  const std::string context = what + " started with " + std::to_string(written.size()) +
                              " dirty window lines, " + kExitNames[round.exit_mode] +
                              " CAR_CMD.EXIT " + std::to_string(round.gap) +
                              " cycles after the start";

  // At the command's MAINT_DONE: cleaned lines in DRAM, invalidated lines gone
  DoneCycles done;
  auto check_command = [&]() {
    int missing = 0;
    int held = 0;
    std::string first_missing;
    std::string first_held;
    for (uint64_t line : written) {
      if (cleans && !dram_holds_write(env, line, start, done.command)) {
        if (missing++ == 0) first_missing = hex(line * kLineBytes);
      }
      const int slice = slice_of(line, slices_log2);
      int set = 0;
      int way = 0;
      if (invalidates && (home_way(slice, line) >= 0 || find_retained(slice, line, &set, &way))) {
        if (held++ == 0) first_held = hex(line * kLineBytes);
      }
    }
    env.note("at MAINT_DONE of the %s: %d of %zu written lines missing from DRAM, %d cached",
             what.c_str(), missing, written.size(), held);
    if (missing) {
      env.fault("MAINT_DONE of the " + context + ": " + std::to_string(missing) + " of " +
                std::to_string(written.size()) + " lines not in DRAM (first " + first_missing +
                "); a clean covers every write acknowledged before its start, and the locked " +
                "ways are not skipped once CAR is not live");
    }
    if (held) {
      env.fault("MAINT_DONE of the " + context + ": " + std::to_string(held) + " of " +
                std::to_string(written.size()) + " lines still cached (first " + first_held +
                "); no line of the scope acknowledged before the start may remain");
    }
  };
  if (!wait_both(env, &done, check_command)) return;
  env.model.unpin(start);
  if (!env.drain()) return;

  // Both done: the exit leaves no line cached and no window live
  expect_reg(env, reg::kStatus,
             reg::kStatusEmpty | reg::kStatusCarLive | reg::kStatusCarBusy |
                 reg::kStatusMaintBusy,
             reg::kStatusEmpty, "STATUS after both commands");
  const uint32_t held = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * kCarPart);
  if (held) {
    env.fault("after the " + context + ": CNT_OCCUPANCY" + std::to_string(kCarPart) + " reads " +
              std::to_string(held) + ", expected 0 once the exit has invalidated every locked way");
  }

  // DRAM of each window line by the exit mode. A clean writes back every line it meets once
  // CAR is not live, a flush every line still held, and neither a discard nor an invalidate
  // writes back.
  int wrong = 0;
  int written_back = 0;
  std::string first_wrong;
  for (uint64_t line = w.first(); line < w.end(); line++) {
    const LineData dram = env.ddr.read_line(line);
    const LineData& old = old_data[line - w.first()];
    LineData held_data{};
    bool boot_line = false;
    for (size_t i = 0; i < written.size(); i++) {
      if (written[i] != line) continue;
      held_data = new_data[i];
      boot_line = true;
    }
    std::string expected = "its cached data or its old data";
    bool right = dram == held_data || dram == old;
    if (cleans && (boot_line || flush)) {
      expected = "its cached data";
      right = dram == held_data;
    } else if (!cleans && !flush) {
      expected = "its old data";
      right = dram == old;
      written_back += writes_of(env, line, writes_from) ? 1 : 0;
    }
    if (right || wrong++) continue;
    const std::string found = dram == old         ? "its old data"
                              : dram == held_data ? "its cached data"
                                                  : "other data";
    first_wrong = hex(line * kLineBytes) + (boot_line ? ", a written line," : "") + " holds " +
                  found + ", expected " + expected;
  }
  const uint64_t window_lines = w.end() - w.first();
  env.note("after both commands: %d of %llu window lines wrong in DRAM, %d written back", wrong,
           static_cast<unsigned long long>(window_lines), written_back);
  if (wrong) {
    env.fault("after the " + context + ": " + std::to_string(wrong) + " of " +
              std::to_string(window_lines) + " window lines wrong in DRAM (first " +
              first_wrong + ")");
  }
  if (written_back) {
    env.fault("after the " + context + ": " + std::to_string(written_back) +
              " window lines written back; neither an invalidate nor a discard writes back");
  }

  // Reads of the written lines miss and return DRAM's data
  for (uint64_t line = w.first(); line < w.end(); line++) {
    env.model.set_line(line, env.ddr.read_line(line));
  }
  int hits = 0;
  for (size_t i = 0; i < written.size() && !env.hung; i++) {
    const uint64_t reads = reads_of(env, written[i]);
    TxnPtr rd = env.read(static_cast<int>(i % kNumPorts), written[i] * kLineBytes, 3, 4,
                         kBurstIncr);
    rd->expect_resp = kRespOkay;
    if (!env.wait_done(rd)) return;
    hits += reads_of(env, written[i]) == reads ? 1 : 0;
  }
  if (!env.drain()) return;
  env.note("written lines read back, %d served without a memory read", hits);
  if (hits) {
    env.fault("after the " + context + ": " + std::to_string(hits) +
              " written lines read without a memory read, though the cache must be empty");
  }
}

TestRegistrar reg_maint_exit_walk("maint_exit_walk", test_maint_exit_walk);

}  // namespace
