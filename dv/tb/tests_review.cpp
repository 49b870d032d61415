// Tests of the second design review

#include <cstdio>
#include <string>
#include <vector>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

// Idle cycles after an access, so that the next sweep sees its pressure change
constexpr int kIdle = 140;
constexpr int kLatency = 100;
constexpr uint8_t kPart = 1;

// One slice with retention on; partition 1 allocates in `mask` only
bool review_bring_up(Env& env, bool parallel, uint32_t mask) {
  end_check_options().audit_required = true;
  if (!bring_up(env, true, 0)) return false;
  if (!backdoor_present()) {
    env.fault("the review tests need the backdoor audit");
    return false;
  }
  must_write(env, reg::kCtrl, ctrl_word(0, false, true, parallel), "CTRL");
  set_mask(env, kPart, mask);
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  env.run(kIdle);
  return !env.hung;
}

// Runs one access alone, then idles for a sweep
bool alone(Env& env, const TxnPtr& t) {
  if (!env.wait_done(t) || !env.drain()) return false;
  env.run(kIdle);
  return true;
}

bool write_line(Env& env, uint64_t line, int port = 0) {
  return alone(env, env.write(port, line * kLineBytes, 3, 4, kBurstIncr, -1, kPart));
}

bool read_line(Env& env, uint64_t line, int port = 0) {
  return alone(env, env.read(port, line * kLineBytes, 3, 4, kBurstIncr, -1, kPart));
}

// Line L of home set `home` brought in (dirty by a full write, or clean by a read) and pushed
// into a destination by line B of the same set
struct Retained {
  uint64_t line = 0;
  uint64_t pusher = 0;
  int home = 0;
  int dest = -1;
  int way = -1;
};

bool retain(Env& env, int home, uint64_t tag, bool dirty, Retained* r) {
  r->home = home;
  r->line = line_in(0, 0, home, tag);
  r->pusher = line_in(0, 0, home, tag + 1);
  if (!(dirty ? write_line(env, r->line) : read_line(env, r->line))) return false;
  if (!read_line(env, r->pusher)) return false;
  if (!find_retained(0, r->line, &r->dest, &r->way)) {
    env.fault("setup: line L was not retained");
    return false;
  }
  return true;
}

// Reads one line in each listed set through partition 2, raising their pressure to one, so
// that the lowest-pressure sets lie above them
void raise_sets(Env& env, int first, int last) {
  for (int set = first; set <= last; set++) {
    env.read(set % kNumPorts, line_in(0, 0, set, 0x3000) * kLineBytes, 3, 4, kBurstIncr, -1, 2);
  }
  env.drain();
  env.run(kIdle);
}

const char* op_name(int op) {
  static const char* const kNames[] = {"none", "clean", "invalidate", "clean-and-invalidate"};
  return kNames[op & 3];
}

// WR1: a dirty retained line L in set d of home s < d, while a walk has passed s. A read of L
// allocates a probing MSHR, and the select of line X in d picks L as victim and forwards it
// into that MSHR, which installs L in s behind the walker. The test sweeps the read of L from
// 6 to 15 cycles after X's fill is due, with X 40 or 56 cycles after the start (9 to 12 and 56
// only for the slower whole-cache walk).
void test_wr1_walk_forward(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 8);
  const bool parallel = (variant >= 3 && variant < 6) || variant == 7;
  const int op = variant < 6 ? 1 + variant % 3 : kOpCleanInval;
  const int scope = variant < 6 ? kScopeRange : kScopeAll;
  const bool all = scope == kScopeAll;
  env.note("%s of %s, %s probes", op_name(op), scope == kScopeAll ? "the whole cache" : "a range",
           parallel ? "parallel" : "serial");
  int cases = 0;
  int aimed = 0;
  for (int delay : {40, 56}) {
    if (all && delay != 56) continue;
    for (int offset = all ? 9 : 6; offset <= (all ? 12 : 15) && !env.hung; offset++) {
      if (!review_bring_up(env, parallel, 0x0001)) return;
      raise_sets(env, 1, 15);
      Retained r;
      if (!retain(env, 0, 0x100 + static_cast<uint64_t>(cases) * 4, true, &r)) return;
      if (r.dest <= r.home) {
        env.fault("setup: L was retained in set " + std::to_string(r.dest) + ", not above its home");
        return;
      }
      const uint64_t x = line_in(0, 0, r.dest, 0x2000 + static_cast<uint64_t>(cases));
      const LineData old = env.ddr.read_line(r.line);
      LineData written{};
      for (int i = 0; i < kLineBytes; i++) {
        written[i] = *env.model.legal_now(r.line * kLineBytes + i, env.cycle).begin();
      }
      if (op == kOpInval) env.model.allow_alternative(r.line, env.cycle, kLater, old);

      // Start the walk over sets 0 to 31 of L's tag, or the whole cache
      MaintOp m;
      m.op = op;
      m.scope = scope;
      m.first = r.line * kLineBytes;
      m.last = (r.line + 31) * kLineBytes;
      const size_t log_from = env.ddr.write_log.size();
      const uint64_t reads = reads_of(env, r.line);
      const uint64_t start = maint_begin(env, m);
      env.run(static_cast<uint64_t>(delay));
      env.read(2, x * kLineBytes, 3, 4, kBurstIncr, 3, kPart);
      env.run(static_cast<uint64_t>(kLatency + offset));
      TxnPtr rd = env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, 1, kPart);
      if (!env.wait_done(rd)) return;
      const bool written_before = writes_of(env, r.line, log_from) > 0;
      env.run(40);
      const bool home_now = home_way(0, r.line) >= 0;
      const bool fetched = reads_of(env, r.line) != reads;
      const bool hit = home_now && !written_before && (parallel || !fetched);
      aimed += hit;

      const uint64_t done = maint_wait(env, "WR1 walk");
      env.model.unpin(start);
      if (!done) return;
      char what[160];
      snprintf(what, sizeof(what), "delay %d offset %d: at MAINT_DONE of the %s", delay, offset,
               op_name(op));
      if (op != kOpInval) dram_check_between(env, {r.line}, start, done, what);
      if (op != kOpClean) {
        const int way = home_way(0, r.line);
        if (way >= 0 && audit_tag(0, r.home, way).dirty) {
          env.fault(std::string(what) + ": L is still cached dirty in its home set");
        }
        int set = 0;
        int w = 0;
        if (find_retained(0, r.line, &set, &w) && audit_tag(0, set, w).dirty) {
          env.fault(std::string(what) + ": L is still cached dirty in set " + std::to_string(set));
        }
      }
      env.note("delay %d offset %d: L %s, %s before its read ended, walk took %llu cycles", delay,
               offset, home_now ? "back in its home set" : "not in its home set",
               written_before ? "written back" : "not written back",
               static_cast<unsigned long long>(done - start));
      if (!env.drain()) return;
      audit_invariants(env, "after the walk");
      if (op == kOpInval) {
        // An eviction before the walk may have written L back; the invalidate drops it otherwise
        const LineData now = env.ddr.read_line(r.line);
        if (now != old && now != written) env.fault(std::string(what) + ": DRAM holds neither L's old nor its written data");
        env.model.set_line(r.line, now);
        flush_lines(env, {r.line}, "L after the invalidate");
      } else {
        env.readback();
      }
      cases++;
    }
  }
  env.note("%d of %d cases forwarded L into its read's MSHR behind the walker", aimed, cases);
  if (aimed == 0 && !env.hung) env.fault("no case forwarded L behind the walker: the test lost its aim");
}

// Arms a tag injection a swept number of cycles after B's read, until the flip lands on L's
// retained entry in its destination; the other tag writes of the setup are B's install and
// L's first install
bool retain_with_tag_flip(Env& env, bool parallel, bool dirty, bool meta, int home, Retained* r) {
  const int bit_a = meta ? kTagPartBit0 : kTagBit0;
  const int bit_b = meta ? kTagPartBit0 + 1 : 0;
  for (int delay = kLatency; delay <= kLatency + 40 && !env.hung; delay++) {
    if (!review_bring_up(env, parallel, 0x0001)) return false;
    r->home = home;
    // The flipped tag of L must not name B
    r->line = line_in(0, 0, home, 0x182);
    r->pusher = line_in(0, 0, home, 0x185);
    if (!(dirty ? write_line(env, r->line) : read_line(env, r->line))) return false;
    TxnPtr push = env.read(1, r->pusher * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    env.run(static_cast<uint64_t>(delay));
    arm_injection(env, 0, true, bit_a, bit_b, meta);
    if (!env.wait_done(push) || !env.drain()) return false;
    if (!injection_done(env)) {
      disarm_injection(env);
      continue;
    }
    const AuditRow row = audit_sct(0, home);
    if (!row[0].valid) continue;
    const int dest = static_cast<int>(row[0].dest);
    const AuditTag t = audit_tag(0, dest, 0);
    const uint32_t tag = static_cast<uint32_t>(r->line >> 9);
    const bool landed = t.valid && t.retained &&
                        (meta ? (t.meta_error && t.tag == tag) : t.tag == (tag ^ 1u));
    if (!landed) continue;
    r->dest = dest;
    r->way = 0;
    env.note("the flip landed on L's retained entry in set %d way 0 with the arming %d cycles "
             "after B's read",
             dest, delay);
    env.run(kIdle);
    return true;
  }
  if (!env.hung) env.fault("no arming delay flipped L's retained entry: the test lost its aim");
  return false;
}

// Log of one tag error at the entry, and the count
void expect_tag_log(Env& env, const char* what, int set, int way) {
  const ErrLog log = read_err_log(env);
  if (!log.valid() || log.kind() != kKindTag || log.slice() != 0 || log.set() != set ||
      log.way() != way || log.uncorrectable() != 1) {
    char buf[320];
    snprintf(buf, sizeof(buf),
             "%s: log holds %s with %u uncorrectable; expected one tag error at set %d way %d",
             what, describe(log).c_str(), log.uncorrectable(), set, way);
    env.fault(buf);
  }
  if (!(env.apb_read(reg::kIrqStatus) & reg::kIrqErr)) {
    env.fault(std::string(what) + ": IRQ_STATUS.ERR clear after a tag error");
  }
}

// WR2: a maintenance walk meets a tag entry with an error before any lookup does
void test_wr2_walk_tag_error(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 4);
  const bool retained = variant == 1 || variant == 2;
  MaintOp m;
  m.op = variant == 2 ? kOpCleanInval : kOpClean;
  m.scope = variant == 2 ? kScopeRange : variant == 3 ? kScopePart : kScopeAll;
  m.part = kPart;
  Retained r;
  int set = 0;
  int way = 0;
  uint64_t wrong = 0;
  if (retained) {
    // Meta code with two partition bits flipped on a dirty retained line
    env.note("meta double error on a dirty retained line, %s of %s", op_name(m.op),
             m.scope == kScopeRange ? "its line" : "the whole cache");
    if (!retain_with_tag_flip(env, false, true, true, 40, &r)) return;
    set = r.dest;
    way = r.way;
  } else {
    // Tag bit flipped on a dirty home line: its stored tag names another line
    env.note("tag parity error on a dirty home line, %s of %s", op_name(m.op),
             m.scope == kScopePart ? "its partition" : "the whole cache");
    if (!review_bring_up(env, false, 0x0001)) return;
    r.line = line_in(0, 0, 40, 0x180);
    r.home = 40;
    arm_injection(env, 0, true, kTagBit0, 0, false);
    if (!write_line(env, r.line)) return;
    if (!injection_done(env)) {
      env.fault("ERR_INJ.ARM still set after the install");
      return;
    }
    set = r.home;
    wrong = r.line ^ (1ULL << 9);
    if (!audit_tag(0, set, 0).valid || audit_tag(0, set, 0).tag != (wrong >> 9)) {
      env.fault("setup: the flip did not land on L's tag");
      return;
    }
  }
  m.first = m.last = r.line * kLineBytes;
  clear_err_log(env);
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");

  // The written data of L is lost with its entry
  env.model.set_line(r.line, env.ddr.read_line(r.line));
  const size_t log_from = env.ddr.write_log.size();
  const auto [start, done] = maint_run(env, m, "walk over the entry with a tag error");
  if (!done || !env.drain()) return;
  for (size_t i = log_from; i < env.ddr.write_log.size(); i++) {
    char buf[160];
    snprintf(buf, sizeof(buf), "the walk wrote line %09llx to DRAM",
             static_cast<unsigned long long>(env.ddr.write_log[i].first));
    env.fault(buf);
  }
  std::vector<uint64_t> lines = {r.line};
  if (wrong) lines.push_back(wrong);
  dram_check_between(env, lines, start, done, "DRAM after the walk");
  expect_tag_log(env, "walk over the entry", set, way);
  const ErrLog log = read_err_log(env);
  if (wrong && log.addr != wrong * kLineBytes) {
    env.fault("tag error logged at address " + describe(log) + ", not the stored tag's line");
  }
  if (audit_tag(0, set, way).valid) env.fault("the entry with a tag error is still valid after the walk");
  if (retained && live_pointers(0, r.home) != 0) {
    env.fault("the pointer of L's home set was not freed after its only line was invalidated");
  }
  clear_err_log(env);

  // L and the stored tag's line read from DRAM
  env.read(2, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
  if (wrong) env.read(3, wrong * kLineBytes, 3, 4, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
  if (!env.drain()) return;
  audit_invariants(env, "after the walk");
  clean_invalidate_all(env);
}

// WR3: a partial write to line V of set d, swept from 4 cycles before to 24 cycles after the
// fill that starts the retention of L into V's way, so that it lands between the retention
// queue's select of V and its install
void test_wr3_retq_victim_write(Env& env) {
  const bool dirty = env.seed % 2 == 1;
  int cases = 0;
  int hits = 0;
  for (int offset = -4; offset <= 24 && !env.hung; offset++) {
    if (!review_bring_up(env, false, 0x0001)) return;
    const uint64_t v = line_in(0, 0, 0, 0x40 + static_cast<uint64_t>(cases));
    if (!(dirty ? write_line(env, v) : read_line(env, v))) return;
    // A hit brings the set back to the lowest pressure
    if (!read_line(env, v, 1)) return;
    const uint64_t l = line_in(0, 0, 5, 0x200 + static_cast<uint64_t>(cases));
    const uint64_t b = line_in(0, 0, 5, 0x280 + static_cast<uint64_t>(cases));
    if (!write_line(env, l)) return;

    const uint64_t reads = reads_of(env, v);
    env.read(2, b * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    env.run(static_cast<uint64_t>(kLatency + offset));
    TxnPtr wr = env.write(1, v * kLineBytes + 8 + (env.rng() % 24), 0, 2, kBurstIncr, -1, 2);
    if (!env.wait_done(wr) || !env.drain()) return;
    int set = 0;
    int way = 0;
    const bool displaced = find_retained(0, l, &set, &way) && set == 0 && way == 0;
    const bool hit = reads_of(env, v) == reads;
    hits += hit && displaced;
    env.note("offset %d: the write %s V, L %s", offset, hit ? "hit" : "missed",
             displaced ? "displaced V" : "went elsewhere");
    if (!hit && home_way(0, v) < 0) env.fault("the write to V missed and V is not cached");
    env.read(3, v * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    if (!env.drain()) return;
    audit_invariants(env, "after the write to V");
    flush_lines(env, {v, l, b}, "after the write to V");
    cases++;
  }
  env.note("%d of %d writes hit V and V was displaced by L", hits, cases);
  if (hits == 0 && !env.hung) env.fault("no write hit V before it was displaced: the test lost its aim");
}

// WR4: a retained line with a tag error found by a lookup; its pointer is counted down
void retained_tag_error(Env& env, bool meta) {
  const int variant = static_cast<int>((env.seed - 1) % 4);
  const bool by_probe = variant < 2;
  const bool dirty = variant % 2 == 0;
  env.note("%s on a %s retained line, found by %s", meta ? "meta double error" : "tag parity error",
           dirty ? "dirty" : "clean", by_probe ? "a probe of its own line" : "a lookup in its set");
  Retained r;
  if (!retain_with_tag_flip(env, false, dirty, meta, 60, &r)) return;
  // No new retention, so the home row can only lose its pointer
  must_write(env, reg::kCtrl, ctrl_word(0, false, false, false), "CTRL");
  clear_err_log(env);
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
  env.model.set_line(r.line, env.ddr.read_line(r.line));
  const uint32_t ret_hits = env.apb_read(reg::kCntRetHits);

  // The lookup that finds the error
  if (by_probe) {
    env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
  } else {
    env.read(0, line_in(0, 0, r.dest, 0x900) * kLineBytes, 3, 4, kBurstIncr, -1, 2)->expect_resp = kRespOkay;
  }
  if (!env.drain()) return;
  expect_tag_log(env, "lookup of the retained entry", r.dest, r.way);
  const AuditTag entry = audit_tag(0, r.dest, r.way);
  if (entry.valid && entry.retained) env.fault("the retained entry with a tag error is still valid");
  const AuditRow row = audit_sct(0, r.home);
  for (int k = 0; k < 4; k++) {
    if (!row[k].valid) continue;
    char buf[160];
    snprintf(buf, sizeof(buf), "slot %d of home set %d still points to set %u with count %u", k,
             r.home, row[k].dest, row[k].count);
    env.fault(buf);
  }
  clear_err_log(env);

  // Later home misses of the source find nothing in the destination
  const uint64_t flipped = r.line ^ (1ULL << 9);
  for (uint64_t line : {r.line, flipped, line_in(0, 0, r.home, 0x300)}) {
    const uint64_t reads = reads_of(env, line);
    env.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, 2)->expect_resp = kRespOkay;
    if (!env.drain()) return;
    if (reads_of(env, line) == reads && line != r.line) {
      char buf[120];
      snprintf(buf, sizeof(buf), "line %09llx of home set %d was served without a memory read",
               static_cast<unsigned long long>(line), r.home);
      env.fault(buf);
    }
  }
  const uint32_t now = env.apb_read(reg::kCntRetHits);
  if (now != ret_hits) {
    env.fault("CNT_RET_HITS went up by " + std::to_string(now - ret_hits) +
              " after the retained entry was invalidated");
  }
  expect_err_counts(env, "after the later misses", 0, 0);
  audit_invariants(env, "after the tag error");
  clean_invalidate_all(env);
}

// WR5: a read of a clean retained line finds an uncorrectable word, and a write to the line,
// swept from 0 to 16 cycles after the read, allocates a probing miss whose probe hits the copy
// before the line is invalidated. The dirty poisoned line must stay cached, poisoned, with the
// written bytes.
bool retain_with_data_flip(Env& env, int delay, int word, Retained* r) {
  if (!review_bring_up(env, false, 0x0001)) return false;
  r->home = 80;
  r->line = line_in(0, 0, 80, 0x1C0);
  r->pusher = line_in(0, 0, 80, 0x1C1);
  env.ddr.poison_ok.insert(r->line);
  if (!read_line(env, r->line)) return false;
  TxnPtr push = env.read(1, r->pusher * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
  env.run(static_cast<uint64_t>(delay));
  // Both flips in the word's check byte, so the stored data stays right
  arm_injection(env, 0, false, row_bit(word, 66), row_bit(word, 69), true);
  if (!env.wait_done(push) || !env.drain()) return false;
  if (!injection_done(env)) {
    disarm_injection(env);
    return false;
  }
  env.run(kIdle);
  return find_retained(0, r->line, &r->dest, &r->way);
}

void test_wr5_poison_probe_write(Env& env) {
  const int word = static_cast<int>(env.seed % 4);
  auto either = allow_either(env);

  // Find the arming delay that poisons L's retained copy, not B's install
  int delay = -1;
  for (int d = kLatency; d <= kLatency + 40 && !env.hung && delay < 0; d++) {
    Retained r;
    if (!retain_with_data_flip(env, d, word, &r)) continue;
    TxnPtr probe = env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    probe->expect_beats = {0, 0, 0, 0};
    probe->expect_beats[word / 2] = -1;
    either->insert(r.line);
    if (!env.wait_done(probe) || !env.drain()) return;
    bool bad = false;
    for (uint8_t resp : probe->rresp) bad = bad || resp != kRespOkay;
    if (bad) delay = d;
  }
  if (delay < 0) {
    if (!env.hung) env.fault("no arming delay poisoned L's retained copy: the test lost its aim");
    return;
  }
  env.note("arming %d cycles after B's read poisons word %d of L's retained copy", delay, word);

  int cases = 0;
  int probe_writes = 0;
  for (int offset = 0; offset <= 16 && !env.hung; offset++) {
    Retained r;
    if (!retain_with_data_flip(env, delay, word, &r)) {
      env.fault("setup: L was not retained with its poisoned word");
      return;
    }
    either->insert(r.line);
    clear_err_log(env);
    const uint64_t reads = reads_of(env, r.line);
    const size_t log_from = env.ddr.write_log.size();
    TxnPtr rd = env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    rd->expect_beats = {0, 0, 0, 0};
    rd->expect_beats[word / 2] = -1;
    env.run(static_cast<uint64_t>(offset));
    // Bytes of the other half, away from the poisoned word
    env.write(1, r.line * kLineBytes + 40, 0, 3, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
    if (!env.drain()) return;
    bool slverr = false;
    for (uint8_t resp : rd->rresp) slverr = slverr || resp != kRespOkay;
    if (!slverr) {
      env.note("offset %d: the read found no error", offset);
      continue;
    }
    const bool by_probe = reads_of(env, r.line) == reads;
    probe_writes += by_probe;
    cases++;
    char what[120];
    snprintf(what, sizeof(what), "offset %d, write %s", offset,
             by_probe ? "into the retained copy" : "after the invalidation");
    env.note("%s", what);
    either->erase(r.line);

    // A write through the probe leaves the line dirty and poisoned in the cache
    TxnPtr again = env.read(2, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    again->expect_beats = {0, 0, 0, 0};
    again->expect_beats[word / 2] = by_probe ? kRespSlverr : kRespOkay;
    if (!env.drain()) return;
    if (by_probe) {
      int set = 0;
      int way = 0;
      const bool kept = home_way(0, r.line) >= 0 || find_retained(0, r.line, &set, &way);
      if (!kept) env.fault(std::string(what) + ": the dirty poisoned line left the cache");
      if (writes_of(env, r.line, log_from) != 0) {
        env.fault(std::string(what) + ": the dirty poisoned line was written back");
      }
    }
    audit_invariants(env, "after the race");
    flush_lines(env, {r.line, r.pusher}, "after the race");
  }
  env.note("%d reads found the poisoned word; %d of the writes reached the copy through a probe",
           cases, probe_writes);
  if (probe_writes == 0 && !env.hung) env.fault("no write reached the poisoned copy through a probe: the test lost its aim");
}

// CAR entry while a retained copy of window line W sits in a set above W's home set. Every
// cycle of the entry, the slice must hold at most one valid copy of W; the window then reads
// as zeros.
void test_car_retained_copy(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 3);
  const bool dirty = variant != 1;
  const int copy_way = variant == 2 ? 0 : 8;
  const int ways = 4;
  env.note("%s retained copy of a window line in way %d, %d ways locked", dirty ? "dirty" : "clean",
           copy_way, ways);
  if (!review_bring_up(env, false, 1u << copy_way)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  const uint64_t size = static_cast<uint64_t>(ways) * kWay;
  const uint64_t base = 0x4000000ULL;
  const uint64_t w = base / kLineBytes;

  // W and B of set 0; W goes to a destination above it
  Retained r;
  r.home = 0;
  r.line = w;
  r.pusher = line_in(0, 0, 0, 0x5000);
  if (!(dirty ? write_line(env, r.line) : read_line(env, r.line))) return;
  if (!read_line(env, r.pusher)) return;
  if (!find_retained(0, r.line, &r.dest, &r.way)) {
    env.fault("setup: the window line was not retained");
    return;
  }
  env.note("window line %09llx retained in set %d way %d", static_cast<unsigned long long>(w),
           r.dest, r.way);

  // Enter CAR, counting W's copies every cycle
  must_write(env, reg::kIrqEnable, reg::kIrqMaintDone, "IRQ_ENABLE");
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(ways) | (1u << 8) | (5u << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, base, "CAR_BASE");
  const uint64_t start = env.cycle;
  env.model.pin(start);
  if (!env.apb_write(reg::kCarCmd, reg::kCarEnter)) {
    env.fault("legal CAR_CMD.ENTER refused");
    return;
  }
  int worst = 0;
  uint64_t first_bad = 0;
  while (!env.pins.irq_maint && env.cycle - start < 200000 && !env.hung) {
    env.step();
    const int copies = copies_of(0, w, {r.dest});
    if (copies > 1 && !first_bad) first_bad = env.cycle;
    if (copies > worst) worst = copies;
  }
  const uint64_t done = env.cycle;
  env.model.unpin(start);
  if (!env.pins.irq_maint) {
    env.fault("CAR entry did not raise MAINT_DONE");
    return;
  }
  must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
  env.note("entry took %llu cycles; at most %d copies of the window line",
           static_cast<unsigned long long>(done - start), worst);
  if (first_bad) {
    char buf[160];
    snprintf(buf, sizeof(buf), "%d valid copies of window line %09llx, first %llu cycles after ENTER",
             worst, static_cast<unsigned long long>(w),
             static_cast<unsigned long long>(first_bad - start));
    env.fault(buf);
  }
  if (dirty) dram_check_between(env, {w}, start, done, "dirty window line at the end of the entry");
  const LineData zero{};
  for (uint64_t line = w; line < w + size / kLineBytes; line++) env.model.set_line(line, zero);
  env.model.car_live(base, size, env.cycle);

  // The window reads as zeros, with no memory traffic
  const uint64_t reads = env.ddr.reads;
  env.read(0, w * kLineBytes, 3, 4, kBurstIncr);
  for (int i = 0; i < 32; i++) {
    env.read(1 + i % 4, (w + env.rng() % (size / kLineBytes)) * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;
  if (env.ddr.reads != reads) env.fault("a read of the live window reached memory");
  if (copies_of(0, w, {r.dest}) != 1) env.fault("the window line is not held exactly once after the entry");
  audit_invariants(env, "with the window live");

  // Flush exit, then the window's zeros are in DRAM
  const uint64_t exit_start = env.cycle;
  env.model.pin(exit_start);
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  const uint64_t exit_done = maint_wait(env, "CAR flush exit");
  env.model.unpin(exit_start);
  if (!exit_done) return;
  std::vector<uint64_t> window;
  for (uint64_t line = w; line < w + size / kLineBytes; line += 97) window.push_back(line);
  window.push_back(w);
  dram_check_between(env, window, exit_start, exit_done, "window after the flush exit");
  clean_invalidate_all(env);
}


// Rows read and rewritten by writes, and what their errors count

// Installs the line dirty by a full-line write, with an injection in its low row
bool plant_low_row(Env& env, int slice, uint64_t line, int bit_a, int bit_b, bool both) {
  arm_injection(env, slice, false, bit_a, bit_b, both);
  env.write(0, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  if (!env.drain()) return false;
  if (injection_done(env)) return true;
  env.fault("ERR_INJ.ARM still set 16 cycles after the install went idle");
  disarm_injection(env);
  return false;
}

TxnPtr read_beats(Env& env, int port, uint64_t line, int bad_beat) {
  TxnPtr t = env.read(port, line * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  t->expect_beats.assign(4, kRespOkay);
  if (bad_beat >= 0) t->expect_beats[bad_beat] = kRespSlverr;
  return t;
}

void expect_data_log(Env& env, const char* what, int slice, int set, uint64_t line) {
  const ErrLog log = read_err_log(env);
  if (log.valid() && !log.overflow() && log.kind() == kKindData && log.slice() == slice &&
      log.set() == set && log.addr == line * kLineBytes && log.syndrome() != 0) {
    return;
  }
  char buf[320];
  snprintf(buf, sizeof(buf), "%s: log holds %s; expected one data error of line %09llx in set %d",
           what, describe(log).c_str(), static_cast<unsigned long long>(line), set);
  env.fault(buf);
}

void test_err_rows(Env& env) {
  const int slices_log2 = static_cast<int>((env.seed + 2) % 3);
  if (!bring_up(env, true, slices_log2)) return;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
  const int slice = static_cast<int>(env.seed % (1u << slices_log2));
  uint64_t tag = 0x400;
  auto fresh = [&](int set) {
    const uint64_t line = line_in(slices_log2, slice, set, tag);
    tag = (line >> 9) + 1;
    env.ddr.poison_ok.insert(line);
    return line;
  };

  // An armed injection lands on the low row of a partial write hit into the high half
  env.note("injection armed before a partial write hit of the high half");
  const uint64_t a = fresh(100);
  env.write(0, a * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  if (!env.drain()) return;
  arm_injection(env, slice, false, row_bit(1, 66), row_bit(1, 69), true);
  env.write(1, a * kLineBytes + 48, 0, 2, kBurstIncr, -1, 0);
  if (!env.drain()) return;
  if (!injection_done(env)) {
    env.fault("ERR_INJ.ARM still set 16 cycles after the partial write went idle");
    disarm_injection(env);
  }
  clear_err_log(env);
  read_beats(env, 2, a, 0);
  if (!env.drain()) return;
  expect_err_counts(env, "read after the injected partial write", 0, 1);
  expect_data_log(env, "read after the injected partial write", slice, 100, a);

  // A partial write hit of the high half reads the low row too, counts its corrected word
  // and writes it back corrected
  env.note("partial write hit of the high half over a corrected word in the low row");
  const uint64_t b = fresh(110);
  if (!plant_low_row(env, slice, b, row_bit(2, 5), 0, false)) return;
  clear_err_log(env);
  env.write(3, b * kLineBytes + 36, 0, 2, kBurstIncr, -1, 0);
  if (!env.drain()) return;
  expect_err_counts(env, "partial write hit of the high half", 1, 0);
  read_beats(env, 4, b, -1);
  if (!env.drain()) return;
  expect_err_counts(env, "read after the partial write hit", 1, 0);

  // A write of a whole poisoned word counts and logs it, and clears the poison
  env.note("partial write covering a whole poisoned word");
  const uint64_t c = fresh(120);
  if (!plant_low_row(env, slice, c, row_bit(0, 65), row_bit(0, 70), true)) return;
  clear_err_log(env);
  env.write(0, c * kLineBytes, 0, 3, kBurstIncr, -1, 0)->expect_resp = kRespOkay;
  if (!env.drain()) return;
  expect_err_counts(env, "write over the whole poisoned word", 0, 1);
  expect_data_log(env, "write over the whole poisoned word", slice, 120, c);
  if (!(env.apb_read(reg::kIrqStatus) & reg::kIrqErr)) env.fault("IRQ_STATUS.ERR clear after the poisoned word was read by a write");
  read_beats(env, 1, c, -1);
  if (!env.drain()) return;
  expect_err_counts(env, "read after the whole-word write", 0, 1);

  // A whole-line write reads nothing and counts nothing
  env.note("whole-line write over a poisoned line");
  const uint64_t d = fresh(130);
  if (!plant_low_row(env, slice, d, row_bit(1, 64), row_bit(1, 71), true)) return;
  clear_err_log(env);
  env.write(2, d * kLineBytes, 3, 4, kBurstIncr, -1, 0);
  if (!env.drain()) return;
  expect_err_counts(env, "whole-line write over the poisoned line", 0, 0);
  if (env.apb_read(reg::kErrStatus) & 1) env.fault("a whole-line write over a poisoned line was logged");
  read_beats(env, 3, d, -1);
  if (!env.drain()) return;
  expect_err_counts(env, "read after the whole-line write", 0, 0);

  // An arming stays while no row is written, and a write of zero disarms it
  env.note("arming with read hits only");
  arm_injection(env, slice, false, row_bit(2, 66), row_bit(2, 69), true);
  for (int i = 0; i < 6; i++) read_beats(env, i % kNumPorts, d, -1);
  if (!env.drain()) return;
  env.run(100);
  if (!(env.apb_read(reg::kErrInj) & kInjArm)) env.fault("ERR_INJ.ARM cleared with no row written");
  disarm_injection(env);
  if (env.apb_read(reg::kErrInj) & kInjArm) env.fault("ERR_INJ.ARM still set after a write of zero");
  env.write(4, d * kLineBytes + 20, 0, 2, kBurstIncr, -1, 0);
  read_beats(env, 0, d, -1);
  if (!env.drain()) return;
  expect_err_counts(env, "after the disarmed injection", 0, 0);
  clear_err_log(env);
  clean_invalidate_all(env);
}

// Home misses that end on the no-allocate path, and misses of accesses that cannot allocate
void test_cnt_no_allocate(Env& env) {
  if (!bring_up(env, true, 0)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 200;
  auto counter = [&](uint16_t base, int part) {
    return env.apb_read(static_cast<uint16_t>(base + reg::kCntStride * part));
  };
  auto expect_step = [&](const char* what, int part, uint32_t misses, uint32_t hits, uint32_t occupancy,
                         uint32_t want_misses, uint32_t want_hits, uint32_t want_occupancy) {
    const uint32_t m = counter(reg::kCntMisses0, part) - misses;
    const uint32_t h = counter(reg::kCntHits0, part) - hits;
    const uint32_t o = counter(reg::kCntOccupancy0, part) - occupancy;
    env.note("%s: partition %d misses +%u, hits +%u, occupancy +%d", what, part, m, h, static_cast<int>(o));
    if (m == want_misses && h == want_hits && o == want_occupancy) return;
    char buf[240];
    snprintf(buf, sizeof(buf), "%s: partition %d counted %u misses, %u hits, occupancy %+d; expected %u, %u, %+d",
             what, part, m, h, static_cast<int>(o), want_misses, want_hits, static_cast<int>(want_occupancy));
    env.fault(buf);
  };

  // Eight misses of one set through a one-way mask: all count, one line stays
  set_mask(env, 3, 1u << 5);
  uint32_t m0 = counter(reg::kCntMisses0, 3);
  uint32_t h0 = counter(reg::kCntHits0, 3);
  uint32_t o0 = counter(reg::kCntOccupancy0, 3);
  for (int i = 0; i < 8; i++) {
    env.read(i % kNumPorts, line_in(0, 0, 9, 0x600 + static_cast<uint64_t>(i)) * kLineBytes, 3, 4,
             kBurstIncr, i / kNumPorts, 3);
  }
  if (!env.drain()) return;
  expect_step("eight misses through one way", 3, m0, h0, o0, 8, 0, 1);

  // Enter CAR with ways 0 to 3 locked
  const int ways = 4;
  const uint64_t base = 0x8000000ULL;
  const uint64_t size = static_cast<uint64_t>(ways) * kWay;
  must_write(env, reg::kCarCtrl, static_cast<uint32_t>(ways) | (1u << 8) | (5u << 12), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, base, "CAR_BASE");
  const uint64_t start = env.cycle;
  env.model.pin(start);
  must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER");
  const uint64_t done = maint_wait(env, "CAR entry");
  env.model.unpin(start);
  if (!done) return;
  const LineData zero{};
  for (uint64_t line = base / kLineBytes; line < (base + size) / kLineBytes; line++) env.model.set_line(line, zero);
  env.model.car_live(base, size, env.cycle);

  // A mask of locked ways only: not allocating, so not counted
  set_mask(env, 4, 0x000F);
  m0 = counter(reg::kCntMisses0, 4);
  h0 = counter(reg::kCntHits0, 4);
  o0 = counter(reg::kCntOccupancy0, 4);
  for (int i = 0; i < 4; i++) {
    env.read(i, line_in(0, 0, 20 + i, 0x640) * kLineBytes, 3, 4, kBurstIncr, -1, 4);
    env.write(i, line_in(0, 0, 30 + i, 0x640) * kLineBytes + 8, 0, 2, kBurstIncr, -1, 4);
  }
  if (!env.drain()) return;
  expect_step("misses through locked ways only", 4, m0, h0, o0, 0, 0, 0);

  // A mask that loses its unlocked way between lookup and install: counted, not allocated
  set_mask(env, 6, 0x001F);
  m0 = counter(reg::kCntMisses0, 6);
  h0 = counter(reg::kCntHits0, 6);
  o0 = counter(reg::kCntOccupancy0, 6);
  env.read(0, line_in(0, 0, 40, 0x680) * kLineBytes, 3, 4, kBurstIncr, -1, 6);
  env.write(1, line_in(0, 0, 41, 0x680) * kLineBytes + 8, 0, 2, kBurstIncr, -1, 6);
  env.run(60);
  set_mask(env, 6, 0x000F);
  if (!env.drain()) return;
  expect_step("misses whose mask lost its unlocked way before install", 6, m0, h0, o0, 2, 0, 0);
  set_mask(env, 6, 0xFFFF);

  // Flush exit
  const uint64_t exit_start = env.cycle;
  env.model.pin(exit_start);
  must_write(env, reg::kCarCmd, reg::kCarExit, "CAR_CMD.EXIT");
  env.model.car_end(env.cycle);
  const uint64_t exit_done = maint_wait(env, "CAR flush exit");
  env.model.unpin(exit_start);
  if (!exit_done) return;
  clean_invalidate_all(env);
}

// A set/way clean of a way whose dirty line A an install displaces around the walker's
// inspection. The walker waits for miss C of its start; miss B of A's set is swept from 0 to
// 32 cycles after the start, so that B's install lands before or after the inspection.
void test_maint_setway_displace(Env& env) {
  if (!bring_up(env, true, 0)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 100;
  set_mask(env, kPart, 1u << 3);
  int cases = 0;
  int displaced = 0;
  for (int delay = 0; delay <= 32 && !env.hung; delay += 2) {
    const int set = 50 + cases;
    const uint64_t a = line_in(0, 0, set, 0x700 + static_cast<uint64_t>(cases));
    const uint64_t b = line_in(0, 0, set, 0x780 + static_cast<uint64_t>(cases));
    const uint64_t c = line_in(0, 0, set + 200, 0x7C0 + static_cast<uint64_t>(cases));
    env.write(0, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    if (!env.drain()) return;
    const size_t log_from = env.ddr.write_log.size();
    env.read(3, c * kLineBytes, 3, 4, kBurstIncr, -1, 2);
    env.run(2);
    MaintOp m;
    m.op = kOpClean;
    m.scope = kScopeSetWay;
    m.set = set;
    m.way = 3;
    const uint64_t start = maint_begin(env, m);
    env.run(static_cast<uint64_t>(delay));
    env.read(4, b * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    const uint64_t done = maint_wait(env, "set/way clean");
    env.model.unpin(start);
    if (!done) return;

    // The walker acted on A if A is still in the way: clean, and in DRAM at MAINT_DONE
    const AuditTag held = audit_tag(0, set, 3);
    const bool a_held = held.valid && !held.retained && entry_line(held.tag, set) == a;
    char what[120];
    snprintf(what, sizeof(what), "B %d cycles after the start", delay);
    if (a_held) {
      if (held.dirty) env.fault(std::string(what) + ": A is still dirty in the way at MAINT_DONE");
      dram_check_between(env, {a}, start, done, what);
    }
    if (!env.drain()) return;
    const bool b_held = home_way(0, b) == 3;
    displaced += b_held && writes_of(env, a, log_from) == 1 && !a_held;
    if (writes_of(env, a, log_from) != 1) {
      env.fault(std::string(what) + ": A was written back " + std::to_string(writes_of(env, a, log_from)) + " times");
    }
    dram_check_now(env, {a}, what);
    env.note("%s: way 3 holds %s at MAINT_DONE", what, a_held ? "A" : "another line");
    cases++;
  }
  env.note("%d of %d cases displaced A from the way around the walk", displaced, cases);
  env.readback();
}


// A partial write hit of line A while the select pass of miss B in A's set picks A as victim.
// The write is swept from 4 cycles before to 24 cycles after B's fill is due, so that it
// reaches P1 while the select is in P2 or P3. With two writes of one ID, the younger must not
// go ahead of the older when that one replays.
void test_bypass_victim_write(Env& env) {
  const bool dirty = env.seed % 2 == 1;
  if (!bring_up(env, true, 0)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  set_mask(env, kPart, 1u << 2);
  env.note("%s line A, the write sweeps B's select", dirty ? "dirty" : "clean");
  int cases = 0;
  int hits = 0;
  for (int offset = -4; offset <= 24 && !env.hung; offset++) {
    const int set = 100 + cases;
    const uint64_t a = line_in(0, 0, set, 0x800 + static_cast<uint64_t>(cases));
    const uint64_t b = line_in(0, 0, set, 0x880 + static_cast<uint64_t>(cases));
    if (dirty) {
      env.write(0, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    } else {
      env.read(0, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    }
    if (!env.drain()) return;
    const uint64_t reads = reads_of(env, a);
    env.read(2, b * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    env.run(static_cast<uint64_t>(kLatency + offset));
    const uint64_t addr = a * kLineBytes + 8 + env.rng() % 24;
    env.write(1, addr, 0, 2, kBurstIncr, 5, 2);
    // Seeds 3 and 4: a second write of the same bytes and ID, which must land last
    if (env.seed > 2) env.write(1, addr, 0, 2, kBurstIncr, 5, 2);
    if (!env.drain()) return;
    const bool hit = reads_of(env, a) == reads;
    hits += hit;
    env.note("offset %d: the write %s A", offset, hit ? "hit" : "missed");
    env.read(3, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    flush_lines(env, {a, b}, "after the write to A");
    cases++;
  }
  env.note("%d of %d writes hit A", hits, cases);
  if (hits == 0 && !env.hung) env.fault("no write hit A: the test lost its aim");
}


// A request to line A swept around the install of A's own miss, so that it hits the installed
// tag while its hazard compare still matched A's MSHR, which the install frees. Reads and
// partial writes alternate; one memory read of A, and the data of every access, are checked.
void test_bypass_install_hit(Env& env) {
  if (!bring_up(env, true, static_cast<int>(env.seed % 3))) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  int cases = 0;
  for (int offset = -4; offset <= 24 && !env.hung; offset++) {
    const uint64_t a = 0x90000 + static_cast<uint64_t>(cases) * 7;
    const uint64_t reads = reads_of(env, a);
    env.read(0, a * kLineBytes, 3, 4, kBurstIncr, 1, 0);
    env.run(static_cast<uint64_t>(kLatency + offset));
    if (cases % 2) {
      env.write(1, a * kLineBytes + 4 * (env.rng() % 16), 0, 2, kBurstIncr, 2, 0);
    } else {
      env.read(1, a * kLineBytes, 3, 4, kBurstIncr, 2, 0);
    }
    env.read(2, a * kLineBytes, 3, 4, kBurstIncr, 3, 0);
    if (!env.drain()) return;
    if (reads_of(env, a) != reads + 1) {
      env.fault("offset " + std::to_string(offset) + ": " + std::to_string(reads_of(env, a) - reads) +
                " memory reads of A, expected 1");
    }
    cases++;
  }
  env.note("%d offsets around the install", cases);
  env.readback();
  clean_invalidate_all(env);
}

TestRegistrar reg_wr1("wr1_walk_forward", test_wr1_walk_forward);
TestRegistrar reg_wr2("wr2_walk_tag_error", test_wr2_walk_tag_error);
TestRegistrar reg_wr3("wr3_retq_victim_write", test_wr3_retq_victim_write);
TestRegistrar reg_wr4("wr4_retained_tag_error", [](Env& env) { retained_tag_error(env, false); });
TestRegistrar reg_wr4_meta("wr4_retained_meta_error", [](Env& env) { retained_tag_error(env, true); });
TestRegistrar reg_wr5("wr5_poison_probe_write", test_wr5_poison_probe_write);
TestRegistrar reg_car_retained("car_retained_copy", test_car_retained_copy);
TestRegistrar reg_err_rows("err_rows", test_err_rows);
TestRegistrar reg_cnt_no_allocate("cnt_no_allocate", test_cnt_no_allocate);
TestRegistrar reg_maint_setway_displace("maint_setway_displace", test_maint_setway_displace);
TestRegistrar reg_bypass_victim_write("bypass_victim_write", test_bypass_victim_write);
TestRegistrar reg_bypass_install_hit("bypass_install_hit", test_bypass_install_hit);

}  // namespace
