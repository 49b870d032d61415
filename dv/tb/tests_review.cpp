// Tests of the design review cases

#include <algorithm>
#include <array>
#include <cstdio>
#include <set>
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
// misses s and allocates a probing MSHR, and the select of line X in d picks L as victim and
// forwards it into that MSHR. A forward during a walk must not carry L behind the walker, so L
// is written back and not installed. The test sweeps the read of L from 6 to 15 cycles after
// X's fill is due, with X 40 or 56 cycles after the start (10 to 13 and 40 only for the slower
// whole-cache walk).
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
  // Run the whole-cache walk with X at 40 cycles only. With X at 56 its select left no cycle
  // for the forward, while at 40 reads 9 to 14 cycles after X's fill were all forwarded.
  for (int delay : {40, 56}) {
    if (all && delay != 40) continue;
    for (int offset = all ? 10 : 6; offset <= (all ? 13 : 15) && !env.hung; offset++) {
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
      const uint32_t ret_hits = env.apb_read(reg::kCntRetHits);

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

      // Read L, noting where L is held when the read is accepted
      TxnPtr rd = env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, 1, kPart);
      while (!rd->accepted && !rd->done && !env.hung && env.cycle - start < 20000) env.step();
      env.note("delay %d offset %d: walk started at %llu, read of L accepted %llu cycles later",
               delay, offset, static_cast<unsigned long long>(start),
               static_cast<unsigned long long>(rd->t_accept - start));
      int set = 0;
      int w = 0;
      const bool retained_then = find_retained(0, r.line, &set, &w) && home_way(0, r.line) < 0;
      if (!env.wait_done(rd)) return;
      const bool written_before = writes_of(env, r.line, log_from) > 0;
      env.run(40);
      const bool home_now = home_way(0, r.line) >= 0;
      const bool retained_now = find_retained(0, r.line, &set, &w);
      const bool fetched = reads_of(env, r.line) != reads;
      const bool probe_hit = env.apb_read(reg::kCntRetHits) != ret_hits;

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
        if (find_retained(0, r.line, &set, &w) && audit_tag(0, set, w).dirty) {
          env.fault(std::string(what) + ": L is still cached dirty in set " + std::to_string(set));
        }
      }

      // Count the case as aimed when the forward took L: its read missed s while L was retained
      // and the walk ran, no retained copy served it, no serial probe read memory, and L was
      // cached nowhere after the read
      const char* outcome = "forwarded into its read";
      if (!retained_then) {
        outcome = "not retained when its read was accepted";
      } else if (rd->t_accept <= start || rd->t_accept >= done) {
        outcome = "read outside the walk";
      } else if (probe_hit) {
        outcome = "served from its retained copy";
      } else if (!parallel && fetched) {
        outcome = "read from DRAM";
      } else if (home_now || retained_now) {
        outcome = home_now ? "cached again in its home set" : "still retained";
      } else {
        aimed++;
      }
      env.note("delay %d offset %d: L %s, %s before its read ended, %s, walk took %llu cycles",
               delay, offset, outcome, written_before ? "written back" : "not written back",
               fetched ? "fetched" : "not fetched", static_cast<unsigned long long>(done - start));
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
  env.note("%d of %d cases forwarded L into its read's MSHR during the walk", aimed, cases);
  if (aimed == 0 && !env.hung) env.fault("no case forwarded L during the walk: the test lost its aim");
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

    // A is in DRAM at MAINT_DONE either way: cleaned by the walker if still in the way, or
    // written back as B's victim if displaced before the inspection
    const AuditTag held = audit_tag(0, set, 3);
    const bool a_held = held.valid && !held.retained && entry_line(held.tag, set) == a;
    char what[120];
    snprintf(what, sizeof(what), "B %d cycles after the start", delay);
    if (a_held && held.dirty) env.fault(std::string(what) + ": A is still dirty in the way at MAINT_DONE");
    dram_check_between(env, {a}, start, done, what);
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

// Third review cases

// CNT_OCCUPANCYp must equal the valid lines of partition p that the backdoor finds
void expect_occupancy(Env& env, int slices_log2, const char* what) {
  if (!env.drain()) return;
  std::array<uint32_t, 8> held{};
  for (const HeldLine& h : held_lines(slices_log2)) held[h.part & 7]++;
  for (int part = 0; part < 8; part++) {
    const uint32_t counted = env.apb_read(static_cast<uint16_t>(reg::kCntOccupancy0 + reg::kCntStride * part));
    if (counted == held[part]) continue;
    char buf[200];
    snprintf(buf, sizeof(buf), "%s: CNT_OCCUPANCY%d reads %u, %u valid lines of the partition are held",
             what, part, counted, held[part]);
    env.fault(buf);
  }
}

// Writes every register of a maintenance command except MAINT_CMD itself
void maint_prepare(Env& env, const MaintOp& op) {
  if (op.scope == kScopeRange) {
    write_addr(env, reg::kMaintStartLo, op.first, "MAINT_START");
    write_addr(env, reg::kMaintEndLo, op.last, "MAINT_END");
  }
  const uint32_t sel = static_cast<uint32_t>(op.part) | (static_cast<uint32_t>(op.set) << 4) |
                       (static_cast<uint32_t>(op.way) << 16) |
                       (static_cast<uint32_t>(op.slice) << 20);
  must_write(env, reg::kMaintSel, sel, "MAINT_SEL");
}

// Starts the prepared command and pins the model; returns the start cycle
uint64_t maint_start(Env& env, const MaintOp& op) {
  const uint64_t start = env.cycle;
  env.model.pin(start);
  const uint32_t value =
      static_cast<uint32_t>(op.op) | (static_cast<uint32_t>(op.scope) << 4) | reg::kMaintStart;
  if (!must_write(env, reg::kMaintCmd, value, "MAINT_CMD start")) env.hung = true;
  return start;
}

// First handshake of a kind on the line at or after `from` in the DDR model's event log, or 0
uint64_t first_event(const Env& env, uint64_t line, char kind, uint64_t from, int nth = 0) {
  for (const DdrModel::Event& e : env.ddr.events) {
    if (e.line != line || e.kind != kind || e.cycle < from) continue;
    if (nth-- == 0) return e.cycle;
  }
  return 0;
}

// WR9: read R of line X behind write W0 of X, which waits hundreds of cycles for its B, and a
// later write W1 of X that may reach the memory port while R waits. The DDR model faults any
// AR or AW of X offered while a write of X awaits B. Variants 0 to 2 run with the cache
// disabled (W1 from another port, from W0's port and ID, and narrow writes), variant 3 with
// no-allocate stash payload writes, variants 4 and 5 make W0 the write-back of a dirty victim
// while a read miss of X waits (four slices and one), and variants 6 and 7 make W1 a dirty
// retained victim forwarded into R's miss during a walk (whole cache and range).
void wr9_forwarded_victim(Env& env, bool all);

void test_wr9_parked_read(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 8);
  if (variant >= 6) {
    wr9_forwarded_victim(env, variant == 6);
    return;
  }
  const bool victim = variant >= 4;
  const bool enabled = variant >= 3;
  const int slices_log2 = variant == 5 ? 0 : 2;
  static const char* const kNames[] = {
      "cache disabled, W1 from another port",   "cache disabled, W1 from W0's port and ID",
      "cache disabled, narrow writes",          "stash payload writes, cache enabled",
      "dirty victim written back, four slices", "dirty victim written back, one slice"};
  env.note("%s", kNames[variant]);
  if (!bring_up(env, enabled, slices_log2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = 300;
  env.ddr.log_events = true;

  // Radio 0's window: eight 2 KiB buffers of one header line each, the rest payload
  const uint64_t window = 0x4000000ULL;
  if (variant == 3) {
    write_addr(env, reg::kStashBaseLo, window, "STASH0_BASE");
    must_write(env, reg::kStashCfg, (1u << 4) | (8u << 16) | (1u << 31), "STASH0_CFG");
  }
  if (victim) set_mask(env, kPart, 0x0001);

  std::vector<uint64_t> lines;
  int cases = 0;
  int parked = 0;
  int both = 0;
  int broken = 0;
  const std::vector<int> read_at = victim ? std::vector<int>{kLatency - 4, kLatency + 4, kLatency + 12, kLatency + 24}
                                          : std::vector<int>{4, 24};
  for (int a : read_at) {
    for (int b = -4; b <= 40 && !env.hung; b += 2) {
      const int index = cases;
      uint64_t x = 0x100000 + static_cast<uint64_t>(index) * 9;
      uint64_t pusher = 0;
      if (variant == 3) x = window / kLineBytes + static_cast<uint64_t>(index / 31) * 32 + 1 + index % 31;
      if (victim) {
        const int set = 10 + index % 400;
        x = line_in(slices_log2, 0, set, 0x400 + static_cast<uint64_t>(index));
        pusher = line_in(slices_log2, 0, set, (x >> 9) + 1);
        env.write(0, x * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        if (!env.drain()) return;
      }
      lines.push_back(x);
      const size_t faults = env.ddr.faults.size();
      const uint64_t mark = env.cycle;

      // W0: the pusher's miss evicts dirty X, or a write of X
      if (victim) {
        env.read(2, pusher * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
      } else if (variant == 2) {
        env.write(0, x * kLineBytes + 8 * (env.rng() % 8), 0, 3, kBurstIncr, 3, 0);
      } else {
        env.write(variant == 3 ? 1 : 0, x * kLineBytes, 3, 4, kBurstIncr, 3, variant == 3 ? 8 : 0);
      }

      // R at a, W1 at a + b, in time order
      TxnPtr rd;
      TxnPtr w1;
      auto issue_read = [&] { rd = env.read(victim ? 1 : 4, x * kLineBytes, 3, 4, kBurstIncr, -1, victim ? kPart : 0); };
      auto issue_w1 = [&] {
        if (variant == 1) {
          w1 = env.write(0, x * kLineBytes, 3, 4, kBurstIncr, 3, 0);
        } else if (variant == 2 || victim) {
          w1 = env.write(3, x * kLineBytes + 8 * (env.rng() % 8), 0, 3, kBurstIncr, -1, 0);
        } else if (variant == 3) {
          w1 = env.write(1, x * kLineBytes, 3, 4, kBurstIncr, 5, 8);
        } else {
          w1 = env.write(2, x * kLineBytes, 3, 4, kBurstIncr, -1, 0);
        }
      };
      const int first = std::min(a, a + b);
      env.run(static_cast<uint64_t>(std::max(first, 0)));
      if (b < 0) {
        issue_w1();
        env.run(static_cast<uint64_t>(-b));
        issue_read();
      } else {
        issue_read();
        env.run(static_cast<uint64_t>(b));
        issue_w1();
      }
      if (!env.drain()) return;

      // R parked when it was issued before W0's B and read memory after it; W1 reached the
      // memory port as a write of its own when X has a second AW
      const uint64_t w0_aw = first_event(env, x, 'W', mark);
      const uint64_t w0_b = first_event(env, x, 'B', mark);
      const uint64_t r_ar = first_event(env, x, 'R', mark);
      const uint64_t w1_aw = first_event(env, x, 'W', mark, 1);
      const bool waited = w0_b && r_ar > w0_b && rd->t_issue < w0_b;
      const bool w1_out = waited && w1_aw && w1->t_issue < w0_b;
      parked += waited;
      both += w1_out;
      const int new_faults = static_cast<int>(env.ddr.faults.size() - faults);
      broken += new_faults > 0;
      env.note("read at %d, W1 at %+d: W0 AW %lld B %lld, R AR %lld, W1 AW %lld (cycles from W0)%s%s%s", a, b,
               w0_aw ? static_cast<long long>(w0_aw - mark) : -1LL, w0_b ? static_cast<long long>(w0_b - mark) : -1LL,
               r_ar ? static_cast<long long>(r_ar - mark) : -1LL, w1_aw ? static_cast<long long>(w1_aw - mark) : -1LL,
               waited ? ", R parked behind W0" : "", w1_out ? ", W1 a write of its own" : "",
               new_faults ? ", ordering rule broken" : "");
      cases++;
    }
  }
  env.note("%d of %d cases parked R behind W0, %d of them with W1 a memory write of its own; %d broke the "
           "ordering rule", parked, cases, both, broken);
  if (parked == 0 && !env.hung) env.fault("no case parked the read behind W0: the test lost its aim");
  if (!enabled) {
    if (!env.drain()) return;
    dram_check_now(env, lines, "DRAM after the writes");
    return;
  }
  env.readback();
  clean_invalidate_all(env);
}

// Dirty L retained in d. A clean walk writes L back (W0, B after 300 cycles), and a partial
// write through a probe makes L dirty again. That write and L's read R miss L's home set and
// issue their memory reads at once (parallel probes), which park behind W0, while X's fill in
// d picks L as victim, forwards it into the miss and writes it back (W1). R is swept as in WR1.
void wr9_forwarded_victim(Env& env, bool all) {
  env.note("dirty retained victim forwarded during a %s clean, parallel probes", all ? "whole-cache" : "range");
  int cases = 0;
  int aimed = 0;
  int broken = 0;
  // A whole-cache walk takes about 20,000 cycles, so it runs every fourth offset only
  for (int offset = 6; offset <= 15 && !env.hung; offset += all ? 4 : 1) {
    if (!review_bring_up(env, true, 0x0001)) return;
    raise_sets(env, 1, 15);
    Retained r;
    if (!retain(env, 0, 0x100 + static_cast<uint64_t>(cases) * 4, true, &r)) return;
    const uint64_t x = line_in(0, 0, r.dest, 0x2000 + static_cast<uint64_t>(cases));
    env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = 300;
    // Stall AR now and then, so a read let go at W0's B can still be waiting for AR
    env.ddr.knobs.ar_stall = 20 + 5 * (offset % 8);
    env.ddr.log_events = true;
    const size_t faults = env.ddr.faults.size();
    const uint64_t mark = env.cycle;

    // Wait for the walk's write-back of L
    MaintOp m;
    m.op = kOpClean;
    m.scope = all ? kScopeAll : kScopeRange;
    m.first = r.line * kLineBytes;
    m.last = (r.line + 31) * kLineBytes;
    const uint64_t start = maint_begin(env, m);
    while (!first_event(env, r.line, 'W', mark) && env.cycle - start < 20000 && !env.hung) env.step();
    const uint64_t w0_aw = first_event(env, r.line, 'W', mark);
    if (!w0_aw) {
      env.fault("setup: the walk did not write L back");
      return;
    }

    // Dirty L again through its retained copy, then X's miss in d and L's read
    TxnPtr again = env.write(3, r.line * kLineBytes + 8 * (env.rng() % 8), 0, 3, kBurstIncr, -1, kPart);
    if (!env.wait_done(again)) return;
    int set = 0;
    int way = 0;
    const bool dirty_again = find_retained(0, r.line, &set, &way) && audit_tag(0, set, way).dirty;
    env.read(2, x * kLineBytes, 3, 4, kBurstIncr, 3, kPart);
    env.run(static_cast<uint64_t>(kLatency + offset));
    TxnPtr rd = env.read(0, r.line * kLineBytes, 3, 4, kBurstIncr, 1, kPart);
    const uint64_t done = maint_wait(env, "clean during the forward");
    env.model.unpin(start);
    if (!done || !env.drain()) return;

    const uint64_t w0_b = first_event(env, r.line, 'B', mark);
    const uint64_t r_ar = first_event(env, r.line, 'R', mark);
    const uint64_t w1_aw = first_event(env, r.line, 'W', mark, 1);
    const bool waited = w0_b && r_ar > w0_b && again->t_issue < w0_b && w1_aw && w1_aw > w0_aw;
    aimed += waited;
    const int new_faults = static_cast<int>(env.ddr.faults.size() - faults);
    broken += new_faults > 0;
    env.note("offset %d: L %s, W0 AW %llu B %llu, R issued %llu AR %lld, W1 AW %lld (cycles from the start)%s%s",
             offset, dirty_again ? "dirty again in its retained copy" : "not dirty in a retained copy",
             static_cast<unsigned long long>(w0_aw - start), static_cast<unsigned long long>(w0_b - start),
             static_cast<unsigned long long>(rd->t_issue - start),
             r_ar ? static_cast<long long>(r_ar - start) : -1LL, w1_aw ? static_cast<long long>(w1_aw - start) : -1LL,
             waited ? ", R parked behind W0 and W1 written" : "", new_faults ? ", ordering rule broken" : "");
    audit_invariants(env, "after the walk");
    env.read(4, r.line * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
    flush_lines(env, {r.line, r.pusher, x}, "after the walk");
    cases++;
  }
  env.note("%d of %d cases parked R behind W0 with L written back again; %d broke the ordering rule", aimed,
           cases, broken);
  if (aimed == 0 && !env.hung) env.fault("no case parked R behind W0 with a second write-back of L: the test lost its aim");
}

// WR10: a tag error in (s, w) met by a read of set s and a walk over (s, w) around the same
// cycle. MAINT_CMD is written from 16 cycles before to 30 cycles after the read. The flipped
// entry must count once, be logged once and leave the way invalid without a write-back.
void test_wr10_walk_meets_lookup(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 8);
  const bool miss = variant >= 4;
  MaintOp m;
  m.op = (variant % 4 == 1) ? kOpCleanInval : (variant % 4 == 3) ? kOpInval : kOpClean;
  m.scope = variant % 4 < 2 ? kScopeSetWay : kScopeRange;
  env.note("%s by %s, met by a read %s", op_name(m.op), m.scope == kScopeSetWay ? "set and way" : "range",
           miss ? "miss" : "hit");
  if (!bring_up(env, true, 0)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
  int cases = 0;
  for (int offset = -16; offset <= 30 && !env.hung; offset++) {
    const int set = 64 + cases;
    const uint64_t held = line_in(0, 0, set, 0x500 + 4 * static_cast<uint64_t>(cases));
    const uint64_t a = line_in(0, 0, set, 0x580 + 4 * static_cast<uint64_t>(cases));
    const uint64_t wrong = a ^ (1ULL << 9);
    const uint64_t fresh = line_in(0, 0, set, 0x5C0 + 4 * static_cast<uint64_t>(cases));

    // A clean line in way 0, then A dirty in way 1 with its tag flipped to name `wrong`
    env.read(0, held * kLineBytes, 3, 4, kBurstIncr);
    if (!env.drain()) return;
    arm_injection(env, 0, true, kTagBit0, 0, false);
    env.write(0, a * kLineBytes, 3, 4, kBurstIncr);
    if (!env.drain()) return;
    if (!injection_done(env)) {
      env.fault("ERR_INJ.ARM still set after A's install");
      disarm_injection(env);
      return;
    }
    const int way = 1;
    const AuditTag entry = audit_tag(0, set, way);
    if (!entry.valid || entry.tag != static_cast<uint32_t>(wrong >> 9)) {
      env.fault("setup: the flip did not land on A's tag in way 1");
      return;
    }
    env.model.set_line(a, env.ddr.read_line(a));
    clear_err_log(env);

    m.set = set;
    m.way = way;
    m.first = m.last = a * kLineBytes;
    maint_prepare(env, m);
    const size_t log_from = env.ddr.write_log.size();
    const uint64_t target = miss ? fresh : held;
    TxnPtr rd;
    uint64_t start = 0;
    if (offset >= 0) {
      rd = env.read(1, target * kLineBytes, 3, 4, kBurstIncr);
      env.run(static_cast<uint64_t>(offset));
      start = maint_start(env, m);
    } else {
      start = maint_start(env, m);
      env.run(static_cast<uint64_t>(-offset));
      rd = env.read(1, target * kLineBytes, 3, 4, kBurstIncr);
    }
    rd->expect_resp = kRespOkay;
    const uint64_t done = maint_wait(env, "walk over the flipped entry");
    env.model.unpin(start);
    if (!done || !env.drain()) return;

    char what[120];
    snprintf(what, sizeof(what), "MAINT_CMD %+d cycles from the read (read accepted %+lld from the start)", offset,
             static_cast<long long>(rd->t_accept) - static_cast<long long>(start));
    env.note("%s: walk took %llu cycles", what, static_cast<unsigned long long>(done - start));
    const ErrLog log = read_err_log(env);
    if (!log.valid() || log.overflow() || log.kind() != kKindTag || log.set() != set || log.way() != way ||
        log.addr != wrong * kLineBytes || log.uncorrectable() != 1) {
      char buf[320];
      snprintf(buf, sizeof(buf), "%s: log holds %s with %u uncorrectable; expected one tag error at set %d way %d",
               what, describe(log).c_str(), log.uncorrectable(), set, way);
      env.fault(buf);
    }
    const AuditTag after = audit_tag(0, set, way);
    if (after.valid && after.tag == static_cast<uint32_t>(wrong >> 9)) {
      env.fault(std::string(what) + ": the way still holds the entry with the tag error");
    }
    for (uint64_t line : {a, wrong}) {
      if (writes_of(env, line, log_from) != 0) {
        char buf[200];
        snprintf(buf, sizeof(buf), "%s: line %09llx was written to DRAM", what, static_cast<unsigned long long>(line));
        env.fault(buf);
      }
    }
    dram_check_now(env, {a, wrong}, what);
    expect_occupancy(env, 0, what);
    clear_err_log(env);
    cases++;
  }
  env.note("%d offsets", cases);
  audit_invariants(env, "after the sweep");
  env.readback();
  clean_invalidate_all(env);
}

// WR7: while a clean walk runs over dirty lines with SCT pointers valid, six clean lines with
// an uncorrectable word are read back to back, which fills every poisoned-line slot and raises
// the read hold, and a read miss of a set with three pointers offers its probes. Thirteen of
// the sixteen ways of every set hold a dirty line of the range, so the walker's output is
// mostly cleans. Each attempt draws its shape: the six reads 0 to 3 cycles apart, the miss
// after 0 to 6 of them, and read hits of other lines beside them, one of which waiting far
// longer than a hit shows that the hold acted. Seed bits: parallel probes, R of the reading
// port stalled during the attempt, clean-and-invalidate.
void test_wr7_poison_hold_walk(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 8);
  const bool parallel = variant & 1;
  const bool stall = variant & 2;
  const int op = (variant & 4) ? kOpCleanInval : kOpClean;
  constexpr int kAttempts = 40;
  constexpr int kReads = 6;
  constexpr int kHome = 20;
  constexpr uint64_t kSlowHit = 60;
  env.note("range %s, %s probes%s", op_name(op), parallel ? "parallel" : "serial",
           stall ? ", R of the reading port stalled" : "");
  if (!review_bring_up(env, parallel, 0x0001)) return;

  // Lines of set 20 evicted one after another and retained in three sets, each destination
  // raised by two misses so the next retention takes a new pointer
  std::set<int> raised;
  for (int j = 0; j < 4 && !env.hung; j++) {
    if (!read_line(env, line_in(0, 0, kHome, 0x180 + static_cast<uint64_t>(j)))) return;
    for (const AuditSlot& slot : audit_sct(0, kHome)) {
      if (!slot.valid || raised.count(static_cast<int>(slot.dest))) continue;
      raised.insert(static_cast<int>(slot.dest));
      for (int i = 0; i < 2; i++) {
        env.read(2, line_in(0, 0, static_cast<int>(slot.dest), 0x4000 + static_cast<uint64_t>(i)) * kLineBytes, 3, 4,
                 kBurstIncr, -1, 2);
      }
      if (!env.drain()) return;
    }
    env.run(kIdle);
  }
  const int pointers = live_pointers(0, kHome);
  env.note("set %d has %d live pointers", kHome, pointers);
  if (pointers < 2) env.fault("setup: set 20 has fewer than two live pointers");

  // Dirty lines of the range in 13 ways of every set, and clean lines outside it for the hits
  std::vector<uint64_t> range;
  for (uint64_t tag = 0x100; tag < 0x10D; tag++) {
    for (uint64_t set = 0; set < 512; set++) range.push_back((tag << 9) | set);
  }
  for (size_t i = 0; i < range.size(); i++) {
    env.write(static_cast<int>(i % kNumPorts), range[i] * kLineBytes, 3, 4, kBurstIncr);
    if (i % 512 == 511 && !env.drain()) return;
  }
  std::vector<uint64_t> hits;
  for (int i = 0; i < 8; i++) hits.push_back(line_in(0, 0, 460 + i, 0x5000));
  warm(env, 2, hits);
  if (!env.drain()) return;

  // Clean lines with an uncorrectable word 0, planted by a double flip in its check byte
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;
  std::vector<uint64_t> poisoned;
  for (int i = 0; i < kAttempts * kReads && !env.hung; i++) {
    const uint64_t line = line_in(0, 0, 200 + i % 250, 0x3000 + static_cast<uint64_t>(i));
    arm_injection(env, 0, false, row_bit(0, 66), row_bit(0, 69), true);
    env.read(0, line * kLineBytes + 32, 1, 4, kBurstIncr);
    if (!env.drain()) return;
    if (!injection_done(env)) {
      env.fault("setup: ERR_INJ.ARM still set after a poisoned line's install");
      disarm_injection(env);
      return;
    }
    poisoned.push_back(line);
  }
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  clear_err_log(env);

  // Clean the range while the attempts run
  MaintOp m;
  m.op = op;
  m.scope = kScopeRange;
  m.first = range.front() * kLineBytes;
  m.last = range.back() * kLineBytes;
  const uint64_t start = maint_begin(env, m);
  env.run(40);
  int attempts = 0;
  int held = 0;
  for (int k = 0; k < kAttempts && !env.hung; k++) {
    if (!(env.apb_read(reg::kStatus) & reg::kStatusMaintBusy)) {
      env.note("the walk ended before attempt %d", k);
      break;
    }
    if (stall) env.port[0]->knobs.r_stall = 100;
    const int position = static_cast<int>(env.rng() % (kReads + 1));
    std::array<int, kReads> spacing{};
    for (int& gap : spacing) gap = static_cast<int>(env.rng() % 4);
    const int hit_every = 2 + static_cast<int>(env.rng() % 4);
    char shape[96];
    snprintf(shape, sizeof(shape), "gaps %d%d%d%d%d%d, miss after %d reads, a hit every %d cycles", spacing[0],
             spacing[1], spacing[2], spacing[3], spacing[4], spacing[5], position, hit_every);

    // The six reads and the miss, with read hits beside them
    std::vector<TxnPtr> reads;
    std::vector<TxnPtr> probes;
    TxnPtr miss;
    const uint64_t line_m = line_in(0, 0, kHome, 0x200 + static_cast<uint64_t>(k));
    const uint64_t first = env.cycle;
    auto tick = [&] {
      if ((env.cycle - first) % static_cast<uint64_t>(hit_every) == 0) {
        probes.push_back(env.read(2 + static_cast<int>(probes.size() % 3), hits[probes.size() % hits.size()] * kLineBytes,
                                  3, 4, kBurstIncr));
      }
      env.step();
    };
    for (int i = 0; i <= kReads; i++) {
      if (i == position) {
        miss = env.read(1, line_m * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        miss->expect_resp = kRespOkay;
      }
      if (i == kReads) break;
      TxnPtr t = env.read(0, poisoned[static_cast<size_t>(k * kReads + i)] * kLineBytes, 3, 4, kBurstIncr, i);
      t->expect_beats = {kRespSlverr, kRespOkay, kRespOkay, kRespOkay};
      reads.push_back(t);
      for (int c = 0; c < spacing[static_cast<size_t>(i)]; c++) tick();
    }
    reads.push_back(miss);
    while (env.cycle - first < (stall ? 150u : 40u) && !env.hung) tick();
    if (stall) env.port[0]->knobs.r_stall = 0;
    for (const TxnPtr& t : reads) {
      if (!env.wait_done(t)) break;
    }
    if (env.hung) {
      env.note("attempt %d, %s: stuck since cycle %llu", k, shape, static_cast<unsigned long long>(first));
      break;
    }
    for (const TxnPtr& t : probes) {
      if (!env.wait_done(t)) return;
    }
    uint64_t slowest = 0;
    for (const TxnPtr& t : probes) slowest = std::max(slowest, t->t_done - t->t_accept);
    held += slowest > kSlowHit;
    env.note("attempt %d, %s: miss answered in %llu cycles, slowest hit %llu cycles", k, shape,
             static_cast<unsigned long long>(miss->t_done - miss->t_accept), static_cast<unsigned long long>(slowest));
    env.run(40);
    attempts++;
  }
  if (!env.hung) env.note("%d of %d attempts held a read hit for more than %llu cycles", held, attempts, static_cast<unsigned long long>(kSlowHit));
  if (env.hung) return;
  const uint64_t done = maint_wait(env, "range clean under the read hold", 100000);
  env.model.unpin(start);
  if (!done) return;
  env.note("%d attempts during a walk of %llu cycles", attempts, static_cast<unsigned long long>(done - start));
  if (attempts == 0) env.fault("no attempt ran during the walk: the test lost its aim");
  dram_check_between(env, range, start, done, "range at MAINT_DONE");
  if (!env.drain()) return;

  // Every poisoned line read is counted and dropped
  const ErrLog log = read_err_log(env);
  const uint32_t want = static_cast<uint32_t>(attempts * kReads);
  if (!log.valid() || log.kind() != kKindData || log.uncorrectable() != want || (want > 1 && !log.overflow())) {
    char buf[320];
    snprintf(buf, sizeof(buf), "log holds %s with %u uncorrectable; expected a data error first and %u in all",
             describe(log).c_str(), log.uncorrectable(), want);
    env.fault(buf);
  }
  for (int i = 0; i < attempts * kReads; i++) {
    if (home_way(0, poisoned[static_cast<size_t>(i)]) < 0) continue;
    char buf[160];
    snprintf(buf, sizeof(buf), "clean line %09llx is still cached after its read found an uncorrectable word",
             static_cast<unsigned long long>(poisoned[static_cast<size_t>(i)]));
    env.fault(buf);
  }
  clear_err_log(env);
  audit_invariants(env, "after the walk");
  clean_invalidate_all(env);
}

// Waits for a memory read of the line to be accepted; false on a time-out
bool wait_memory_read(Env& env, uint64_t line, uint64_t before) {
  const uint64_t from = env.cycle;
  while (reads_of(env, line) == before && env.cycle - from < 2000 && !env.hung) env.step();
  if (reads_of(env, line) != before) return true;
  char buf[120];
  snprintf(buf, sizeof(buf), "setup: no memory read of line %09llx", static_cast<unsigned long long>(line));
  env.fault(buf);
  return false;
}

// Steps until the access ends and 40 cycles more, watching way 0 of the set: true when the
// access's own line was installed there after the entry whose tag names `flipped_line`
bool watch_way(Env& env, const TxnPtr& access, int set, uint64_t flipped_line, uint64_t line, bool* flipped) {
  bool took = false;
  uint64_t after = 0;
  while (!env.hung && (!access->done || env.cycle < after)) {
    env.step();
    if (access->done && !after) after = env.cycle + 40;
    const AuditTag t = audit_tag(0, set, 0);
    if (!t.valid) continue;
    if (t.tag == static_cast<uint32_t>(flipped_line >> 9)) *flipped = true;
    if (*flipped && !t.retained && t.tag == static_cast<uint32_t>(line >> 9)) took = true;
  }
  return took;
}

// Checks after a select took the way of flipped line A, whose stored tag names C: no line at
// all reached DRAM, since every other line of the case is clean, C is as the model has it, and
// one tag error was counted and logged, with the stored tag and the entry's set as its address
void expect_flip_contained(Env& env, const char* what, uint64_t c, int set, size_t log_from) {
  for (size_t i = log_from; i < env.ddr.write_log.size(); i++) {
    char buf[200];
    snprintf(buf, sizeof(buf), "%s: line %09llx was written to DRAM after the flip", what,
             static_cast<unsigned long long>(env.ddr.write_log[i].first));
    env.fault(buf);
  }
  dram_check_now(env, {c}, what);
  const uint64_t logged = ((c >> 9) << 9) | static_cast<uint64_t>(set);
  const ErrLog log = read_err_log(env);
  if (!log.valid() || log.overflow() || log.kind() != kKindTag || log.set() != set || log.way() != 0 ||
      log.addr != logged * kLineBytes || log.uncorrectable() != 1) {
    char buf[320];
    snprintf(buf, sizeof(buf), "%s: log holds %s with %u uncorrectable; expected one tag error at set %d way 0",
             what, describe(log).c_str(), log.uncorrectable(), set);
    env.fault(buf);
  }
  expect_occupancy(env, 0, what);
  audit_invariants(env, what);
}

// WR8: a tag flip lands on the install of line A, and the first lookup of A's set after it is
// a select that picks A's way. The flipped tag names line C = A ^ (1 << 9), so A must never be
// read out, written back or forwarded: C's DRAM stays as it was and a pending miss of C gets
// C's own data. Seed bits: clean A, A retained, a miss of C pending at the select.
void test_wr8_victim_tag_error(Env& env) {
  const int variant = static_cast<int>((env.seed - 1) % 8);
  const bool clean = variant & 1;
  const bool retained = variant & 2;
  const bool forward = variant & 4;
  env.note("%s %s line A%s", clean ? "clean" : "dirty", retained ? "retained" : "home",
           forward ? ", a miss of the flipped tag's line pending" : "");
  int cases = 0;
  int aimed = 0;

  // Home victim: B's miss looks up the set before A's install, and B's fill selects A's way
  if (!retained) {
    for (int k : clean ? std::vector<int>{16, 24, 40} : std::vector<int>{2, 20, 50}) {
      if (!review_bring_up(env, false, 0x0001)) return;
      must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
      const int set = 200;
      const uint64_t a = line_in(0, 0, set, 0x600 + 4 * static_cast<uint64_t>(cases));
      const uint64_t c = a ^ (1ULL << 9);
      const uint64_t b = line_in(0, 0, set, 0x602 + 4 * static_cast<uint64_t>(cases));
      const size_t log_from = env.ddr.write_log.size();
      clear_err_log(env);
      TxnPtr c_read;
      if (forward) {
        env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
        const uint64_t before = reads_of(env, c);
        c_read = env.read(3, c * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        c_read->expect_resp = kRespOkay;
        if (!wait_memory_read(env, c, before)) return;
        env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
      }
      TxnPtr b_read;
      if (clean) {
        arm_injection(env, 0, true, kTagBit0, 0, false);
        env.read(0, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        env.run(static_cast<uint64_t>(k));
        b_read = env.read(2, b * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
      } else {
        const uint64_t before = reads_of(env, b);
        b_read = env.read(2, b * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        if (!wait_memory_read(env, b, before)) return;
        env.run(static_cast<uint64_t>(k));
        arm_injection(env, 0, true, kTagBit0, 0, false);
        env.write(0, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
      }

      // Watch way 0 for A's flipped install and then B's
      bool flipped = false;
      const bool took = watch_way(env, b_read, set, c, b, &flipped);
      if (!env.drain()) return;
      if (!injection_done(env)) {
        env.fault("setup: ERR_INJ.ARM still set after A's install");
        disarm_injection(env);
      }
      aimed += took;
      char what[120];
      snprintf(what, sizeof(what), "A %s %d cycles %s B", clean ? "read" : "written", k, clean ? "before" : "after");
      env.note("%s: A's flipped entry %s, B %s", what, flipped ? "seen in way 0" : "not seen",
               took ? "installed over it" : "not installed over it");
      expect_flip_contained(env, what, c, set, log_from);

      // A's acknowledged data is lost with its entry; both lines now read DRAM's data
      env.model.set_line(a, env.ddr.read_line(a));
      clear_err_log(env);
      env.read(1, a * kLineBytes, 3, 4, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
      env.read(4, c * kLineBytes, 3, 4, kBurstIncr, -1, 2)->expect_resp = kRespOkay;
      if (!env.drain()) return;
      expect_err_counts(env, "reads after the flip", 0, 0);
      clean_invalidate_all(env);
      cases++;
    }
  } else {
    // Retained victim: X's miss in set 0 looks up the set before L is retained there, and X's
    // fill selects L's way. The arming delay is swept until the flip lands on L's retained
    // entry, as in the WR4 setup.
    const int home = 60;
    const int dest = 0;
    const uint64_t l = line_in(0, 0, home, 0x182);
    const uint64_t c = l ^ (1ULL << 9);
    const uint64_t p = line_in(0, 0, home, 0x185);
    const uint64_t y = line_in(0, 0, dest, 0x700);
    const uint64_t x = line_in(0, 0, dest, 0x702);
    bool landed = false;
    for (int delay = kLatency - 4; delay <= kLatency + 50 && !env.hung && !landed; delay++) {
      if (!review_bring_up(env, false, 0x0001)) return;
      must_write(env, reg::kIrqEnable, reg::kIrqErr, "IRQ_ENABLE");
      if (!(clean ? read_line(env, l) : write_line(env, l))) return;

      // Y in way 0 of set 0, missed then hit, so the set's pressure is back at zero
      env.read(0, y * kLineBytes, 3, 4, kBurstIncr);
      if (!env.drain()) return;
      env.read(0, y * kLineBytes, 3, 4, kBurstIncr);
      if (!env.drain()) return;

      // X and C miss with a long memory latency
      env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 900;
      const uint64_t x_before = reads_of(env, x);
      TxnPtr x_read = env.read(3, x * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
      if (!wait_memory_read(env, x, x_before)) return;
      TxnPtr c_read;
      if (forward) {
        const uint64_t c_before = reads_of(env, c);
        c_read = env.read(4, c * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
        c_read->expect_resp = kRespOkay;
        if (!wait_memory_read(env, c, c_before)) return;
      }
      env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
      env.read(0, y * kLineBytes, 3, 4, kBurstIncr);
      env.run(kIdle);
      clear_err_log(env);
      const size_t log_from = env.ddr.write_log.size();

      // P's fill evicts L from its home set into set 0, where the flip must land
      const uint64_t issued = env.cycle;
      env.read(1, p * kLineBytes, 3, 4, kBurstIncr, -1, kPart);
      env.run(static_cast<uint64_t>(delay));
      arm_injection(env, 0, true, kTagBit0, 0, false);
      env.run(issued + 220 - env.cycle);
      const AuditTag t = audit_tag(0, dest, 0);
      landed = t.valid && t.retained && t.src_set == static_cast<uint32_t>(home) &&
               t.tag == static_cast<uint32_t>(c >> 9);
      if (!landed) {
        if (!injection_done(env, 1)) disarm_injection(env);
        continue;
      }
      env.note("the flip landed on L's retained entry in set %d way 0 with the arming %d cycles after P's read",
               dest, delay);
      if (x_read->done) env.fault("setup: X finished before L was retained in its set");

      // X's fill selects way 0
      bool flipped = true;
      const bool took = watch_way(env, x_read, dest, c, x, &flipped);
      if (!env.drain()) return;
      aimed += took;
      env.note("X %s", took ? "installed over L's entry" : "not installed over L's entry");
      expect_flip_contained(env, "X's select of L's way", c, dest, log_from);
      env.model.set_line(l, env.ddr.read_line(l));
      clear_err_log(env);
      env.read(1, l * kLineBytes, 3, 4, kBurstIncr, -1, kPart)->expect_resp = kRespOkay;
      env.read(2, c * kLineBytes, 3, 4, kBurstIncr, -1, 2)->expect_resp = kRespOkay;
      if (!env.drain()) return;
      expect_err_counts(env, "reads after the flip", 0, 0);
      clean_invalidate_all(env);
      cases++;
    }
    if (!landed && !env.hung) env.fault("no arming delay flipped L's retained entry: the test lost its aim");
  }
  env.note("%d of %d cases had the select take the flipped way", aimed, cases);
  if (aimed == 0 && !env.hung) env.fault("no select took the flipped way: the test lost its aim");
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
TestRegistrar reg_wr7("wr7_poison_hold_walk", test_wr7_poison_hold_walk);
TestRegistrar reg_wr8("wr8_victim_tag_error", test_wr8_victim_tag_error);
TestRegistrar reg_wr9("wr9_parked_read", test_wr9_parked_read);
TestRegistrar reg_wr10("wr10_walk_meets_lookup", test_wr10_walk_meets_lookup);

}  // namespace
