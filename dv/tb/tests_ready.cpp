// Memory-ready at the handshake and register effects

#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSets = 512;
constexpr uint64_t kPageLines = 64;
constexpr int kCarPart = 2;
// Partition whose mask holds only the locked ways, so its misses take the no-allocate path
constexpr int kLockedPart = 5;
// Cycles a burst of the live window may take while memory stays not ready
constexpr uint64_t kBurstBound = 2000;
// Cycles the block needs to see a change of memory-ready through its synchronizer
constexpr uint64_t kReadySettle = 8;

std::string responses(const AxiTxn& t) {
  if (t.write) return "BRESP " + std::to_string(t.bresp);
  std::string text = "RRESP";
  for (uint8_t resp : t.rresp) text += " " + std::to_string(resp);
  return text;
}

bool every_beat_is(const AxiTxn& t, uint8_t resp) {
  if (t.write) return t.bresp == resp;
  return std::all_of(t.rresp.begin(), t.rresp.end(), [resp](uint8_t r) { return r == resp; });
}

int occupancy(Env& env) {
  int lines = 0;
  for (int p = 0; p < kParts; p++) lines += env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * p);
  return lines;
}

// Register write whose access cycle is `access`; false when refused or not completed then
bool write_at(Env& env, uint64_t access, uint16_t addr, uint32_t data) {
  char buf[160];
  while (env.cycle + 1 < access && !env.hung) env.step();
  if (env.cycle + 1 != access || !env.apb.idle()) {
    snprintf(buf, sizeof(buf), "register write of %03x due in cycle %llu could not start in time",
             addr, static_cast<unsigned long long>(access));
    env.fault(buf);
    return false;
  }

  // Set up now, access in the next cycle
  ApbOp op;
  op.write = true;
  op.addr = addr;
  op.wdata = data;
  env.apb.push(&op);
  for (int i = 0; i < 64 && !op.done; i++) env.step();
  if (!op.done || op.t_done != access) {
    snprintf(buf, sizeof(buf), "register write of %03x did not complete in cycle %llu", addr,
             static_cast<unsigned long long>(access));
    env.fault(buf);
    if (!op.done) env.apb.reset();
    return false;
  }
  return !op.slverr;
}

// Steps until the burst's address is accepted; a fault after `limit` cycles
bool wait_accept(Env& env, const TxnPtr& t, uint64_t limit = 2000) {
  const uint64_t from = env.cycle;
  while (!t->accepted && !env.hung && env.cycle - from < limit) env.step();
  if (t->accepted) return true;
  if (!env.hung) {
    env.fault("burst address not accepted within " + std::to_string(limit) + " cycles");
  }
  env.hung = true;
  return false;
}

// Drives memory-ready and waits until STATUS shows it
bool settle_ready(Env& env, bool on) {
  env.set_mem_ready(on);
  env.run(kReadySettle);
  const bool seen = (env.apb_read(reg::kStatus) & reg::kStatusMemReady) != 0;
  if (seen == on) return true;
  env.fault(std::string("STATUS.MEM_READY does not follow memory-ready ") + (on ? "high" : "low"));
  return false;
}

// Tests

// A lost window line accessed while memory is not ready, with memory-ready rising 1 to 6
// cycles after the handshake: reads, full-line writes and partial writes all get SLVERR,
// cause no memory traffic and allocate nothing
void test_lost_line_rise(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2, false)) return;
  const int slice = static_cast<int>(env.seed % (1u << slices_log2));
  const CarWindow w = car_window(slices_log2, 1, kCarPart, 0x20000000ULL + (env.seed << 22));
  const uint64_t lost = car_losing_line(env, w, slices_log2, slice);
  if (!lost) return;
  auto either = allow_either(env);
  either->insert(lost);

  static const char* const kKinds[] = {"read", "full-line write", "partial write"};
  int held = occupancy(env);
  int wrong = 0;
  for (int kind = 0; kind < 3 && !env.hung; kind++) {
    for (uint64_t rise = 1; rise <= 6 && !env.hung; rise++) {
      if (!settle_ready(env, false)) return;
      const int p = static_cast<int>((rise + static_cast<uint64_t>(kind)) % kNumPorts);
      const uint64_t reads = reads_of(env, lost);
      const size_t writes_from = env.ddr.write_log.size();

      // Read beats may answer either way to the model; the check below decides
      TxnPtr t;
      if (kind == 0) {
        t = env.read(p, lost * kLineBytes, 3, 4, kBurstIncr);
        t->expect_beats.assign(4, -1);
      } else if (kind == 1) {
        t = env.write(p, lost * kLineBytes, 3, 4, kBurstIncr);
        t->expect_resp = kRespSlverr;
      } else {
        t = env.write(p, lost * kLineBytes + 16 * (rise % 4), 0, 4, kBurstIncr);
        t->expect_resp = kRespSlverr;
      }

      // Raise memory-ready `rise` cycles after the handshake
      if (!wait_accept(env, t)) return;
      env.run(rise - 1);
      env.set_mem_ready(true);
      if (!env.wait_done(t, kBurstBound) || !env.drain()) return;

      const uint64_t memory_reads = reads_of(env, lost) - reads;
      const int memory_writes = writes_of(env, lost, writes_from);
      const bool cached = home_way(slice, lost) >= 0;
      const int now_held = occupancy(env);
      env.note(
          "%s of the lost line accepted in cycle %llu, memory-ready raised %llu cycles later: "
          "%s, %llu memory reads, %d memory writes, %s",
          kKinds[kind], static_cast<unsigned long long>(t->t_accept),
          static_cast<unsigned long long>(rise), responses(*t).c_str(),
          static_cast<unsigned long long>(memory_reads), memory_writes,
          cached ? "allocated" : "not allocated");
      if (every_beat_is(*t, kRespSlverr) && !memory_reads && !memory_writes && !cached &&
          now_held == held) {
        continue;
      }
      if (wrong++ < 4) {
        env.fault(std::string(kKinds[kind]) + " of lost window line " + hex(lost * kLineBytes) +
                  " accepted with memory not ready, memory-ready raised " + std::to_string(rise) +
                  " cycles after the handshake: " + responses(*t) + ", " +
                  std::to_string(memory_reads) + " memory reads, " + std::to_string(memory_writes) +
                  " memory writes, occupancy " + std::to_string(held) + " to " +
                  std::to_string(now_held) +
                  "; a miss in the live window is judged at its handshake and gets SLVERR with "
                  "no memory traffic and no allocation");
      }

      // Invalidate a line allocated against the rule, so the next point starts from a lost line
      if (cached) {
        MaintOp drop;
        drop.op = kOpInval;
        drop.scope = kScopeRange;
        drop.first = drop.last = lost * kLineBytes;
        if (!maint_run(env, drop, "invalidate of the lost line").second || !env.drain()) return;
        env.model.set_line(lost, env.ddr.read_line(lost));
        held = occupancy(env);
      }
    }
  }
  env.note("%d of 18 accesses of the lost line judged by a later memory-ready", wrong);
  either->clear();

  // Memory ready: the lost line is an ordinary miss
  if (!settle_ready(env, true)) return;
  TxnPtr t = env.read(0, lost * kLineBytes, 3, 4, kBurstIncr);
  t->expect_resp = kRespOkay;
  env.drain();
}

// A read of the lines from the start of a page up to a lost window line, accepted while memory
// is not ready, with a keep CAR_CMD.EXIT 0 to 5 cycles after its handshake: every line but the
// lost one answers OKAY with its data, the lost one SLVERR, and the burst completes while
// memory stays not ready
void test_lost_line_exit(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2, false)) return;
  static const int kLastIndex[] = {46, 63, 21, 46};
  const int last_index = kLastIndex[(env.seed - 1) % 4];
  const uint64_t first_delay = 2 * ((env.seed - 1) % 3);
  CarWindow w = car_window(slices_log2, 1, kCarPart, 0x40000000ULL + (env.seed << 22));

  for (int round = 0; round < 2 && !env.hung; round++) {
    const uint64_t delay = first_delay + static_cast<uint64_t>(round);
    const int slice =
        static_cast<int>((env.seed + static_cast<uint64_t>(round)) % (1u << slices_log2));

    // Lose a line late in a page; each round's preset has a partition of its own
    w.part = kCarPart + round;
    const uint64_t lost = car_losing_line(env, w, slices_log2, slice, kSets / 2 + last_index - 1);
    if (!lost) return;
    const uint64_t index = lost % kPageLines;
    if (index == 0) {
      env.fault("the lost line starts its page, so no burst can end on it: the test lost its aim");
      return;
    }

    // Boot data in every other line of the burst
    const uint64_t page_first = lost - index;
    std::vector<uint64_t> boot;
    for (uint64_t line = page_first; line < lost; line++) boot.push_back(line);
    if (!boot_writes(env, boot)) return;

    // Offer the read in cycle `offer` on an idle port and write the keep exit `delay` cycles
    // after it; the model checks the other lines, the test the lost one
    const int lines = static_cast<int>(index) + 1;
    auto either = allow_either(env);
    either->insert(lost);
    const int p = static_cast<int>(env.rng() % kNumPorts);
    const uint64_t offer = env.cycle + 4;
    const uint64_t exit_at = offer + delay;
    ApbOp exit_op;
    exit_op.write = true;
    exit_op.addr = reg::kCarCmd;
    exit_op.wdata = reg::kCarExit;
    TxnPtr t;
    while (!env.hung && !exit_op.done && env.cycle <= exit_at + 64) {
      if (env.cycle + 1 == exit_at) env.apb.push(&exit_op);
      if (env.cycle == offer) {
        t = env.read(p, page_first * kLineBytes, 4 * lines - 1, 4, kBurstIncr, 6);
        t->expect_beats.assign(static_cast<size_t>(4 * lines), -1);
      }
      env.step();
    }
    if (!exit_op.done || exit_op.slverr || exit_op.t_done != exit_at) {
      env.fault("keep CAR_CMD.EXIT refused or not completed in its planned cycle");
      env.apb.reset();
      env.hung = true;
      return;
    }
    env.model.car_end(exit_at + 1);
    if (!wait_accept(env, t)) return;
    env.note("%d-line read of %s accepted in cycle %llu on port %d, keep exit in cycle %llu", lines,
             hex(page_first * kLineBytes).c_str(), static_cast<unsigned long long>(t->t_accept), p,
             static_cast<unsigned long long>(exit_at));
    if (t->t_accept != offer) {
      env.fault("the read was not accepted in the cycle it was offered: the test lost its aim");
      env.hung = true;
      return;
    }

    // The burst must finish while memory stays not ready
    while (!t->done && !env.hung && env.cycle < t->t_accept + kBurstBound) env.step();
    if (!t->done) {
      env.fault(std::to_string(lines) + "-line read ending on lost window line " +
                hex(lost * kLineBytes) + ", accepted with memory not ready and the window live, " +
                "a keep exit written " + std::to_string(delay) +
                " cycles after its handshake: " + std::to_string(t->rresp.size()) + " of " +
                std::to_string(4 * lines) + " beats returned in " + std::to_string(kBurstBound) +
                " cycles; the burst sees the window of its handshake and its lost line gets "
                "SLVERR without memory");
      env.hung = true;
      return;
    }
    std::vector<uint8_t> last(t->rresp.end() - 4, t->rresp.end());
    const bool refused =
        std::all_of(last.begin(), last.end(), [](uint8_t r) { return r == kRespSlverr; });
    env.note("burst done in cycle %llu, lost line answered %d %d %d %d",
             static_cast<unsigned long long>(t->t_done), last[0], last[1], last[2], last[3]);
    if (!refused) {
      env.fault("lost window line " + hex(lost * kLineBytes) + " at the end of a burst accepted " +
                "with memory not ready and the window live answered RRESP " +
                std::to_string(last[0]) + " " + std::to_string(last[1]) + " " +
                std::to_string(last[2]) + " " + std::to_string(last[3]) +
                ", expected SLVERR on every beat");
    }
    either->clear();
    if (!env.drain()) return;
    if (env.ddr.reads || env.ddr.writes) env.fault("memory traffic before memory-ready");
    expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
               "STATUS after the keep exit");
  }

  // Memory ready: the kept lines hold the boot data
  if (!settle_ready(env, true)) return;
  env.readback();
}

// A lost window line accessed while memory is ready, with memory-ready falling 1 to 8 cycles
// after the handshake and rising again later: the access waits and completes with OKAY
void test_window_fall(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2, true)) return;
  const int slice = static_cast<int>((env.seed + 1) % (1u << slices_log2));
  const CarWindow w = car_window(slices_log2, 1, kCarPart, 0x60000000ULL + (env.seed << 22));
  const uint64_t lost = car_losing_line(env, w, slices_log2, slice);
  if (!lost) return;

  // Keep the line lost: its misses take the no-allocate path
  set_mask(env, kLockedPart, (1u << w.ways) - 1);

  static const char* const kKinds[] = {"read", "partial write"};
  int wrong = 0;
  int points = 0;
  for (uint64_t fall = 1; fall <= 8 && !env.hung; fall++) {
    for (int kind = 0; kind < 2 && !env.hung; kind++) {
      const int p = static_cast<int>((fall + static_cast<uint64_t>(kind)) % kNumPorts);
      const uint64_t reads = reads_of(env, lost);
      auto either = allow_either(env);
      either->insert(lost);

      TxnPtr t;
      if (kind == 0) {
        t = env.read(p, lost * kLineBytes, 3, 4, kBurstIncr, -1, kLockedPart);
        t->expect_beats.assign(4, -1);
      } else {
        t = env.write(p, lost * kLineBytes + 8 * (fall % 8), 0, 3, kBurstIncr, -1, kLockedPart);
      }

      // Drop memory-ready `fall` cycles after the handshake, raise it again later
      if (!wait_accept(env, t)) return;
      env.run(fall - 1);
      env.set_mem_ready(false);
      const uint64_t low = 150 + env.rng() % 150;
      env.run(low);
      const bool early = t->done;
      env.set_mem_ready(true);
      if (!env.wait_done(t, kBurstBound) || !env.drain()) return;
      either->clear();
      points++;

      env.note(
          "%s accepted in cycle %llu, memory-ready low from %llu cycles later for %llu: "
          "%s%s, %llu memory reads",
          kKinds[kind], static_cast<unsigned long long>(t->t_accept),
          static_cast<unsigned long long>(fall), static_cast<unsigned long long>(low),
          responses(*t).c_str(), early ? " before the rise" : "",
          static_cast<unsigned long long>(reads_of(env, lost) - reads));
      if (every_beat_is(*t, kRespOkay)) continue;
      if (wrong++ < 4) {
        env.fault(std::string(kKinds[kind]) + " of lost window line " + hex(lost * kLineBytes) +
                  " accepted with memory ready, memory-ready falling " + std::to_string(fall) +
                  " cycles after the handshake: " + responses(*t) +
                  "; a transfer already accepted waits until memory-ready rises and completes "
                  "with OKAY");
      }
    }
  }
  env.note("%d of %d accesses refused after they were accepted", wrong, points);

  // An allocating read now brings the line back
  if (!settle_ready(env, true)) return;
  TxnPtr t = env.read(0, lost * kLineBytes, 3, 4, kBurstIncr);
  t->expect_resp = kRespOkay;
  env.drain();
}

// Tag entry bit of the tag parity
constexpr int kTagParityBit = 20;
// Tag entry bits of the meta fields and their code lie below the parity bit
constexpr int kTagMetaTop = 19;
// Lowest address bit of the tag
constexpr int kTagAddrBit0 = 15;

// What a lookup finds in a tag entry stored with some bits flipped
struct TagFlip {
  bool parity = false;
  bool meta = false;
  uint64_t addr_flips = 0;
  bool error() const { return parity || meta; }
};

TagFlip tag_flip(int bit_a, int bit_b, bool both) {
  TagFlip flip;
  int parity_flips = 0;
  int meta_flips = 0;
  for (int bit : {bit_a, bit_b}) {
    if (bit >= kTagBit0) {
      parity_flips++;
      flip.addr_flips ^= 1ULL << (bit - kTagBit0 + kTagAddrBit0);
    } else if (bit == kTagParityBit) {
      parity_flips++;
    } else if (bit <= kTagMetaTop) {
      meta_flips++;
    }
    if (!both) break;
  }
  flip.parity = parity_flips % 2 != 0;
  flip.meta = meta_flips > 1;
  return flip;
}

std::string flip_text(const TagFlip& flip, uint64_t line) {
  if (!flip.error()) return "a corrected flip, nothing logged and a hit";
  return std::string(flip.parity ? "a tag parity error" : "an uncorrectable meta code") +
         " logged at " + hex(line * kLineBytes ^ flip.addr_flips);
}

// ERR_INJ_BITS rewritten after a tag injection is armed: the entry installed by a read miss
// takes the armed bits, as the log and the next read of the line show
void tag_bits_pending(Env& env, int slices_log2) {
  end_check_options().tag_errors = true;
  struct Round {
    int bit_a;
    int bit_b;
    bool both;
    int other_a;
    int other_b;
    // Access cycle of the ERR_INJ_BITS rewrite after the one of ERR_INJ, 0 for none
    uint64_t rewrite;
  };

  // Each rewrite would change what the read finds: another logged address, a corrected
  // flip instead of an error or the other way round, or another syndrome
  static const Round kRounds[] = {
      {kTagBit0 + 4, 0, false, 0, 0, 0},
      {kTagBit0 + 3, 0, false, kTagBit0 + 7, 0, 2},
      {kTagParityBit, 0, false, kTagPartBit0 + 1, 0, 4},
      {kTagPartBit0, 0, false, kTagBit0 + 5, 0, 7},
      {9, 12, true, kTagBit0 + 2, kTagMetaTop, 9},
  };
  int wrong = 0;
  std::string first_wrong;
  int round_number = 0;
  for (const Round& round : kRounds) {
    const int slice = round_number % (1 << slices_log2);
    const int set = 300 + round_number;
    const uint64_t line = line_in(slices_log2, slice, set, 0x900 + env.seed);
    const TagFlip armed_flip = tag_flip(round.bit_a, round.bit_b, round.both);
    const TagFlip other_flip = tag_flip(round.other_a, round.other_b, round.both);
    round_number++;
    clear_err_log(env);

    // Arm the tag flip, then point the bits elsewhere
    must_write(env, reg::kErrInjBits,
               static_cast<uint32_t>(round.bit_a) | (static_cast<uint32_t>(round.bit_b) << 16),
               "ERR_INJ_BITS");
    const uint64_t armed = env.cycle + 2;
    const uint32_t arm = kInjArm | kInjTag | (static_cast<uint32_t>(slice) << 2) |
                         (round.both ? kInjDouble : 0u);
    if (!write_at(env, armed, reg::kErrInj, arm)) {
      env.fault("ERR_INJ tag arming refused");
      return;
    }
    if (round.rewrite) {
      const uint32_t other =
          static_cast<uint32_t>(round.other_a) | (static_cast<uint32_t>(round.other_b) << 16);
      if (!write_at(env, armed + round.rewrite, reg::kErrInjBits, other)) {
        env.fault("ERR_INJ_BITS rewrite refused");
        return;
      }
    }

    // Install the line with a read miss once the arming holds
    env.run(armed + 12 > env.cycle ? armed + 12 - env.cycle : 0);
    TxnPtr fill = env.read(round_number % kNumPorts, line * kLineBytes, 3, 4, kBurstIncr);
    fill->expect_resp = kRespOkay;
    if (!env.wait_done(fill) || !env.drain()) return;
    if (!injection_done(env, 64)) {
      env.fault("the armed tag injection found no entry in the install of a read miss");
      disarm_injection(env);
      return;
    }

    // Read the line again and see what its lookup found
    const uint64_t reads = reads_of(env, line);
    TxnPtr again = env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
    again->expect_resp = kRespOkay;
    if (!env.wait_done(again) || !env.drain()) return;
    const bool fetched = reads_of(env, line) != reads;
    const ErrLog log = read_err_log(env);
    bool right = fetched == armed_flip.error();
    if (armed_flip.error()) {
      const uint64_t addr = line * kLineBytes ^ armed_flip.addr_flips;
      const bool meta_syndrome = ((log.syndrome() >> 1) & 0x3F) != 0;
      right = right && log.valid() && !log.overflow() && log.kind() == kKindTag &&
              log.slice() == slice && log.set() == set && log.way() == 0 && log.addr == addr &&
              (log.syndrome() & 1) == (armed_flip.parity ? 1 : 0) &&
              meta_syndrome == armed_flip.meta && log.uncorrectable() == 1 &&
              log.corrected() == 0;
    } else {
      right = right && !log.valid() && log.count == 0;
    }
    const std::string rewrite =
        round.rewrite ? "rewritten " + std::to_string(round.rewrite) + " cycles later for " +
                            flip_text(other_flip, line)
                      : "not rewritten";
    const std::string bits = round.both ? "tag bits " + std::to_string(round.bit_a) + " and " +
                                              std::to_string(round.bit_b)
                                        : "tag bit " + std::to_string(round.bit_a);
    env.note("%s armed, %s: read %s, log %s", bits.c_str(), rewrite.c_str(),
             fetched ? "missed" : "hit", describe(log).c_str());
    if (right) continue;
    const std::string seen = std::string("the read ") + (fetched ? "missed" : "hit") +
                             " and the log read " + describe(log);
    if (!round.rewrite) {
      env.fault("the tag injection without a rewrite of ERR_INJ_BITS did not give " +
                flip_text(armed_flip, line) + " (" + seen + "): the test lost its aim");
      return;
    }
    if (wrong++ == 0) {
      first_wrong = "ERR_INJ_BITS rewritten " + std::to_string(round.rewrite) +
                    " cycles after ERR_INJ was armed for a tag flip changed the armed injection: " +
                    "line " + hex(line * kLineBytes) + " expected " +
                    flip_text(armed_flip, line) + ", " + seen;
    }
  }
  if (wrong) {
    env.fault(first_wrong + "; a write of ERR_INJ_BITS takes effect for the next arming of " +
              "ERR_INJ (" + std::to_string(wrong) + " of 4 tag rewrites)");
  }
}

// ERR_INJ_BITS rewritten after ERR_INJ is armed: the armed injection keeps the bits it was
// armed with, so a full-line write is poisoned in the first word's 16-byte slot only
void test_inj_bits_pending(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  struct Round {
    int first_word;
    int second_word;
    // Access cycle of the ERR_INJ_BITS rewrite after the one of ERR_INJ, 0 for none
    uint64_t rewrite;
  };
  static const Round kRounds[] = {
      {0, 2, 0}, {0, 3, 2}, {3, 1, 4}, {1, 2, 7}, {2, 0, 9},
  };
  int wrong = 0;
  std::string first_wrong;
  int round_number = 0;
  for (const Round& round : kRounds) {
    const int slice = round_number % (1 << slices_log2);
    const uint64_t line = line_in(slices_log2, slice, 100 + round_number, 0x700 + env.seed);
    const int position = static_cast<int>(env.rng() % 71);
    const int bit_a = row_bit(round.first_word, position);
    const int bit_b = row_bit(round.first_word, position + 1);
    const int bad_beat = round.first_word / 2;
    round_number++;

    // Arm for the first word, then point the bits at the second
    must_write(env, reg::kErrInjBits,
               static_cast<uint32_t>(bit_a) | (static_cast<uint32_t>(bit_b) << 16), "ERR_INJ_BITS");
    const uint64_t armed = env.cycle + 2;
    if (!write_at(env, armed, reg::kErrInj,
                  kInjArm | kInjDouble | (static_cast<uint32_t>(slice) << 2))) {
      env.fault("ERR_INJ arming refused");
      return;
    }
    if (round.rewrite) {
      const uint32_t other =
          static_cast<uint32_t>(row_bit(round.second_word, position)) |
          (static_cast<uint32_t>(row_bit(round.second_word, position + 1)) << 16);
      if (!write_at(env, armed + round.rewrite, reg::kErrInjBits, other)) {
        env.fault("ERR_INJ_BITS rewrite refused");
        return;
      }
    }

    // Write the line once the arming holds, then read it
    env.run(armed + 12 > env.cycle ? armed + 12 - env.cycle : 0);
    env.ddr.poison_ok.insert(line);
    TxnPtr wr = env.write(round_number % kNumPorts, line * kLineBytes, 3, 4, kBurstIncr);
    wr->expect_resp = kRespOkay;
    if (!env.wait_done(wr) || !env.drain()) return;
    if (!injection_done(env, 64)) {
      env.fault("the armed data injection found no row in the full-line write");
      disarm_injection(env);
      return;
    }
    auto either = allow_either(env);
    either->insert(line);
    TxnPtr rd = env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
    rd->expect_beats.assign(4, -1);
    if (!env.wait_done(rd) || !env.drain()) return;
    either->clear();

    std::vector<uint8_t> expect(4, kRespOkay);
    expect[static_cast<size_t>(bad_beat)] = kRespSlverr;
    const bool right = rd->rresp == expect;
    const std::string rewrite = round.rewrite
                                    ? "word " + std::to_string(round.second_word) + " written " +
                                          std::to_string(round.rewrite) + " cycles later"
                                    : "not rewritten";
    env.note("bits of word %d armed, %s: read %s, SLVERR expected on beat %d", round.first_word,
             rewrite.c_str(), responses(*rd).c_str(), bad_beat);
    if (right) continue;
    if (!round.rewrite) {
      env.fault("the injection without a rewrite of ERR_INJ_BITS did not poison word " +
                std::to_string(round.first_word) + " alone: the test lost its aim");
      return;
    }
    if (wrong++ == 0) {
      first_wrong = "ERR_INJ_BITS rewritten " + std::to_string(round.rewrite) +
                    " cycles after ERR_INJ was armed for word " + std::to_string(round.first_word) +
                    " changed the armed injection: line " + hex(line * kLineBytes) + " read " +
                    responses(*rd) + ", expected SLVERR on beat " + std::to_string(bad_beat) +
                    " only";
    }
  }
  if (wrong) {
    env.fault(first_wrong + "; a write of ERR_INJ_BITS takes effect for the next arming of " +
              "ERR_INJ (" + std::to_string(wrong) + " of 4 rewrites)");
  }
  if (!env.hung) tag_bits_pending(env, slices_log2);
}

// Maintenance across a keep exit

const char* const kOpNames[] = {"", "clean", "invalidate", "clean-and-invalidate"};
const char* const kScopeNames[] = {"an address range", "the CAR partition", "a set and way",
                                   "the whole cache"};

// One command started before a keep exit: the slice count, the command and the access cycle
// of the exit after the one of MAINT_CMD
struct KeepExitRound {
  int slices_log2;
  int op;
  int scope;
  uint64_t gap;
};

// Seeds 1 to 12 take every operation with every scope once. A set/way command inspects its
// one way soon after its start, so its exit follows 2 or 3 cycles after the start.
const KeepExitRound kKeepExitRounds[] = {
    {0, kOpClean, kScopeAll, 2},        {1, kOpInval, kScopeAll, 3},
    {2, kOpCleanInval, kScopeAll, 6},   {0, kOpClean, kScopePart, 4},
    {1, kOpInval, kScopePart, 2},       {2, kOpCleanInval, kScopePart, 5},
    {0, kOpInval, kScopeRange, 4},      {1, kOpCleanInval, kScopeRange, 2},
    {2, kOpClean, kScopeRange, 3},      {0, kOpCleanInval, kScopeSetWay, 3},
    {1, kOpClean, kScopeSetWay, 2},     {2, kOpInval, kScopeSetWay, 3},
};

LineData read_data(const AxiTxn& t) {
  LineData data{};
  for (size_t beat = 0; beat < t.rdata.size() && beat < 4; beat++) {
    for (int lane = 0; lane < kSubBytes; lane++) {
      data[beat * kSubBytes + static_cast<size_t>(lane)] = t.rdata[beat][static_cast<size_t>(lane)];
    }
  }
  return data;
}

// Writes the range or selection registers of a command, leaving MAINT_CMD to the caller
void maint_operands(Env& env, const MaintOp& op) {
  if (op.scope == kScopeRange) {
    write_addr(env, reg::kMaintStartLo, op.first, "MAINT_START");
    write_addr(env, reg::kMaintEndLo, op.last, "MAINT_END");
  }
  const uint32_t sel = static_cast<uint32_t>(op.part) | (static_cast<uint32_t>(op.set) << 4) |
                       (static_cast<uint32_t>(op.way) << 16) |
                       (static_cast<uint32_t>(op.slice) << 20);
  must_write(env, reg::kMaintSel, sel, "MAINT_SEL");
}

// Drops a window line that an invalidate left behind, so the cache holds what the model
// expects for the rest of the run
bool drop_line(Env& env, uint64_t line) {
  MaintOp drop;
  drop.op = kOpInval;
  drop.scope = kScopeRange;
  drop.first = drop.last = line * kLineBytes;
  if (!maint_run(env, drop, "invalidate of a line left in the cache").second) return false;
  env.model.set_line(line, env.ddr.read_line(line));
  return env.drain();
}

// CAR entry, dirty window lines, the command and a keep exit `gap` cycles after it. Returns
// false once the run cannot go on, and the written lines in `lines`.
bool keep_exit_round(Env& env, const KeepExitRound& round, std::vector<uint64_t>* lines) {
  const int slices_log2 = round.slices_log2;
  const std::string what = std::string(kOpNames[round.op]) + " of " + kScopeNames[round.scope];
  const CarWindow w = car_window(slices_log2, 2, kCarPart, 0x30000000ULL + (env.seed << 23));
  const uint64_t entry = car_start(env, w, kExitKeep);
  if (!entry || !car_live(env, w, entry)) return false;

  // Dirty window lines away from the first sets
  std::vector<uint64_t> written;
  for (int i = 0; i < 8; i++) {
    written.push_back(car_window_line(w, slices_log2, i % (1 << slices_log2), 128 + 48 * i));
  }
  env.note("full-line writes of %zu window lines", written.size());
  if (!boot_writes(env, written)) return false;
  *lines = written;

  // Name the command's scope; a set/way command takes the first written line's way
  MaintOp m;
  m.op = round.op;
  m.scope = round.scope;
  std::vector<uint64_t> covered = written;
  if (round.scope == kScopeRange) {
    m.first = w.base;
    m.last = w.base + w.size - kLineBytes;
  } else if (round.scope == kScopePart) {
    m.part = w.part;
  } else if (round.scope == kScopeSetWay) {
    if (!backdoor_present()) {
      env.fault("the backdoor is needed to find the way of a window line");
      return false;
    }
    const uint64_t line = written[0];
    m.slice = slice_of(line, slices_log2);
    m.set = static_cast<int>(line % kSets);
    m.way = home_way(m.slice, line);
    if (m.way < 0 || m.way >= w.ways) {
      env.fault("window line " + hex(line * kLineBytes) + " is not held in a window way: " +
                "the test lost its aim");
      return false;
    }
    covered = {line};
    env.note("set/way target: slice %d set %d way %d holds %s", m.slice, m.set, m.way,
             hex(line * kLineBytes).c_str());
  }

  // Keep DRAM's data and the written data of each covered line
  std::vector<LineData> old_data;
  std::vector<LineData> new_data;
  for (uint64_t line : covered) {
    old_data.push_back(env.ddr.read_line(line));
    new_data.push_back(line_now(env, line));
    if (old_data.back() == new_data.back()) {
      env.fault("window line " + hex(line * kLineBytes) + " was written with DRAM's own data: " +
                "the test lost its aim");
      return false;
    }
  }

  // Start the command, then exit in keep mode `gap` cycles later
  maint_operands(env, m);
  if (!env.drain()) return false;
  const size_t writes_from = env.ddr.write_log.size();
  const uint64_t start = env.cycle + 2;
  env.model.pin(start);
  const uint32_t command = static_cast<uint32_t>(m.op) | (static_cast<uint32_t>(m.scope) << 4) |
                           reg::kMaintStart;
  if (!write_at(env, start, reg::kMaintCmd, command)) {
    env.fault("MAINT_CMD " + what + " refused");
    env.hung = true;
    return false;
  }
  if (!write_at(env, start + round.gap, reg::kCarCmd, reg::kCarExit)) {
    env.fault("keep CAR_CMD.EXIT refused while maintenance runs, though CAR is live and not busy");
    env.hung = true;
    return false;
  }
  env.model.car_end(start + round.gap + 1);
  env.note("%s started in cycle %llu, keep exit in cycle %llu", what.c_str(),
           static_cast<unsigned long long>(start),
           static_cast<unsigned long long>(start + round.gap));
  const uint64_t done = maint_wait(env, what.c_str());
  if (!done) return false;
  env.note("MAINT_DONE seen %llu cycles after the start",
           static_cast<unsigned long long>(done - start));

  // Clean: every covered line in DRAM with its data
  int missing = 0;
  std::string first_missing;
  if (m.op & kOpClean) {
    for (uint64_t line : covered) {
      const LineData data = env.ddr.read_line(line);
      bool right = true;
      for (int i = 0; i < kLineBytes && right; i++) {
        right = env.model.legal_between(line * kLineBytes + i, start, done).count(data[i]) != 0;
      }
      if (right) continue;
      if (missing++ == 0) first_missing = hex(line * kLineBytes);
    }
  }

  // Invalidate alone: nothing of the scope written back
  int written_back = 0;
  if (m.op == kOpInval) {
    for (uint64_t line : covered) written_back += writes_of(env, line, writes_from) ? 1 : 0;
  }
  env.model.unpin(start);

  // Invalidate of the partition or the whole cache: no line of it left
  std::string occupancy_text;
  if ((m.op & kOpInval) && (m.scope == kScopePart || m.scope == kScopeAll)) {
    for (int part = 0; part < kParts; part++) {
      if (m.scope == kScopePart && part != w.part) continue;
      const uint32_t lines = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
      if (lines) {
        occupancy_text += (occupancy_text.empty() ? "" : ", ") + std::string("CNT_OCCUPANCY") +
                          std::to_string(part) + " " + std::to_string(lines);
      }
    }
  }

  // Invalidate: a read of each covered line misses and returns DRAM's data
  int held = 0;
  std::string first_held;
  if (m.op & kOpInval) {
    if (!env.drain()) return false;
    for (size_t i = 0; i < covered.size() && !env.hung; i++) {
      const uint64_t line = covered[i];
      const LineData dram = env.ddr.read_line(line);
      if (m.op == kOpInval) {
        env.model.set_line(line, dram);
        env.model.allow_alternative(line, env.cycle, kLater, new_data[i]);
      }
      const uint64_t reads = reads_of(env, line);
      TxnPtr rd = env.read(static_cast<int>(i % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
      rd->expect_resp = kRespOkay;
      if (!env.wait_done(rd) || !env.drain()) return false;
      const bool fetched = reads_of(env, line) != reads;
      const bool from_dram = read_data(*rd) == dram;
      if (m.op == kOpInval) env.model.set_line(line, dram);
      if (fetched && from_dram) continue;
      if (held++ == 0) {
        first_held = hex(line * kLineBytes) + (fetched ? "" : ", read without a memory read") +
                     (from_dram ? "" : ", data not DRAM's");
      }
      if (m.op == kOpInval && !drop_line(env, line)) return false;
    }
  }
  env.note("%s across the keep exit: %d of %zu covered lines missing from DRAM, %d written back, "
           "%d still cached%s%s",
           what.c_str(), missing, covered.size(), written_back, held,
           occupancy_text.empty() ? "" : ", ", occupancy_text.c_str());

  // Report each broken rule of the done guarantee
  const std::string context = what + " started with " + std::to_string(covered.size()) +
                              " dirty window lines in scope, keep CAR_CMD.EXIT " +
                              std::to_string(round.gap) + " cycles after the start";
  if (missing) {
    env.fault("MAINT_DONE of the " + context + ": " + std::to_string(missing) + " of " +
              std::to_string(covered.size()) + " lines not in DRAM (first " + first_missing +
              "); a clean covers every write acknowledged before its start, and a keep exit " +
              "makes the locked lines ordinary dirty lines");
  }
  if (written_back) {
    env.fault("the " + context + ": " + std::to_string(written_back) +
              " lines written back; an invalidate drops lines without write-back");
  }
  if (held) {
    env.fault("after MAINT_DONE of the " + context + ": " + std::to_string(held) + " of " +
              std::to_string(covered.size()) + " lines still cached (first " + first_held +
              "); no line of the scope acknowledged before the start may remain");
  }
  if (!occupancy_text.empty()) {
    env.fault("after MAINT_DONE of the " + context + ": " + occupancy_text +
              ", expected 0 with every line of the scope invalidated");
  }
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, 0,
             "STATUS after the keep exit");
  return env.drain();
}

// A clean, invalidate or clean-and-invalidate started with dirty lines in the live window, and
// a keep CAR_CMD.EXIT a few cycles later, before the walk reaches the window's sets: the done
// guarantee covers the unlocked window lines
void test_maint_keep_exit(Env& env) {
  const KeepExitRound& round = kKeepExitRounds[(env.seed - 1) % 12];
  if (!bring_up(env, true, round.slices_log2)) return;
  env.note("%s of %s with %d slices, keep exit %llu cycles after the start", kOpNames[round.op],
           kScopeNames[round.scope], 1 << round.slices_log2,
           static_cast<unsigned long long>(round.gap));
  std::vector<uint64_t> written;
  if (!keep_exit_round(env, round, &written)) return;

  // Read the written lines back, then flush them to DRAM and check them there
  for (size_t i = 0; i < written.size(); i++) {
    env.read(static_cast<int>(i % kNumPorts), written[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  flush_lines(env, written, "the written window lines after the round");
}

TestRegistrar reg_lost_line_rise("ready_lost_line_rise", test_lost_line_rise);
TestRegistrar reg_lost_line_exit("ready_lost_line_exit", test_lost_line_exit);
TestRegistrar reg_window_fall("ready_window_fall", test_window_fall);
TestRegistrar reg_inj_bits_pending("regs_inj_bits_pending", test_inj_bits_pending);
TestRegistrar reg_maint_keep_exit("maint_keep_exit", test_maint_keep_exit);

}  // namespace
