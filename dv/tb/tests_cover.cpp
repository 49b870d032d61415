// Tests for cover points that the other tests miss

#include <algorithm>
#include <cstdint>
#include <vector>

#include "audit.h"
#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace {

using namespace tb;

// Reset while the slices still clear their memories, then accesses from the first cycle
void test_reset_in_init(Env& env) {
  env.set_mem_ready(true);
  for (int round = 0; round < 4 && !env.hung; round++) {
    env.reset();
    const uint64_t when = 20 + env.rng() % 300;
    env.run(when);
    env.note("round %d: reset %llu cycles into initialization", round,
             static_cast<unsigned long long>(when));
    env.reset(1 + static_cast<int>(env.rng() % 6));

    // Offered from the first cycle; accepted in the first cycle the ports are ready
    const uint64_t addr = 0x7000 + 0x40 * round;
    auto rd = env.read(static_cast<int>(env.rng() % kNumPorts), addr, 3, 4, kBurstIncr);
    auto wr = env.write(static_cast<int>(env.rng() % kNumPorts), addr, 0, 4, kBurstIncr, -1, 0,
                        false);
    if (!env.wait_done(rd) || !env.wait_done(wr)) return;
    const uint64_t took = std::max(rd->t_accept, wr->t_accept) - env.reset_release;
    env.note("first accesses accepted %llu and %llu cycles after reset",
             static_cast<unsigned long long>(rd->t_accept - env.reset_release),
             static_cast<unsigned long long>(wr->t_accept - env.reset_release));
    if (took > 600) env.fault("ports not ready within 600 cycles of reset");
    if (!env.wait_init() || !env.drain()) return;

    // The block must then work as after any reset
    const int slices_log2 = round % 3;
    if (!env.configure(true, slices_log2)) return;
    TrafficShape shape;
    shape.base = 0x2000000ULL * (round + 1);
    shape.lines = 120;
    shape.conflict_sets = 2;
    shape.random_part = true;
    push_random(env, 20, shape);
    if (!env.drain()) return;
    if (!env.readback()) return;
  }
}

// Hinted header and payload writes with the cache disabled go to DRAM and allocate nothing
void test_stash_disabled(Env& env) {
  if (!bring_up(env, false, 2)) return;
  const uint64_t area = 0x50000000ULL;
  const uint64_t buffer = 2048;
  const int header_lines = 2;
  const int buffers = 4;

  // Give every radio a window of four 2 KiB buffers with two header lines
  for (int r = 0; r < 3; r++) {
    const uint64_t base = area + static_cast<uint64_t>(r) * 0x100000;
    const uint16_t offset = static_cast<uint16_t>(reg::kStashStride * r);
    const uint32_t cfg = (static_cast<uint32_t>(header_lines) << 4) |
                         (static_cast<uint32_t>(buffers) << 16) | (1u << 28) | (1u << 31);
    if (!must_write(env, reg::kStashBaseLo + offset, static_cast<uint32_t>(base), "STASHr_BASE_LO") ||
        !must_write(env, reg::kStashBaseHi + offset, static_cast<uint32_t>(base >> 32),
                    "STASHr_BASE_HI") ||
        !must_write(env, reg::kStashCfg + offset, cfg, "STASHr_CFG")) {
      return;
    }
  }

  // Write header and payload lines of every buffer, whole and partial, from each radio
  const uint64_t reads_before = env.ddr.reads;
  int sent = 0;
  for (int r = 0; r < 3; r++) {
    const uint64_t base = area + static_cast<uint64_t>(r) * 0x100000;
    for (int b = 0; b < buffers; b++) {
      for (int line = 0; line < 2 * header_lines; line++) {
        const uint64_t addr = base + b * buffer + static_cast<uint64_t>(line) * kLineBytes;
        const uint8_t user = static_cast<uint8_t>(8 | (env.rng() % 8));
        const bool whole = env.rng() % 2 == 0;
        env.write(1 + r, addr, 3, 4, kBurstIncr, -1, user, whole);
        sent++;
      }
    }
  }
  if (!env.drain()) return;
  env.note("%d hinted writes done, %llu memory reads", sent,
           static_cast<unsigned long long>(env.ddr.reads - reads_before));
  if (env.ddr.reads != reads_before) env.fault("hinted writes read memory with the cache disabled");
  const uint32_t status = env.apb_read(reg::kStatus);
  if (!(status & reg::kStatusEmpty)) env.fault("STATUS.EMPTY clear after writes to a disabled cache");
  if (!env.readback()) return;
}

// Invalidate of the whole cache: clean lines are dropped, and dirty lines are dropped without
// write-back, so later reads return DRAM's data
void test_maint_all_inval(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 48; i++) lines.push_back(0x40000 + static_cast<uint64_t>(i) * 37);

  // Fill the lines, write them back, then dirty every other one again
  for (uint64_t line : lines) env.write(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
  if (!env.drain()) return;
  MaintOp clean;
  clean.op = kOpClean;
  clean.scope = kScopeAll;
  if (!maint_run(env, clean, "clean of the whole cache").second) return;
  for (size_t i = 0; i < lines.size(); i += 2) {
    env.write(static_cast<int>(i % kNumPorts), lines[i] * kLineBytes, 3, 4, kBurstIncr);
  }
  if (!env.drain()) return;

  // The dirty data may be lost: the model takes DRAM's copy as well
  std::vector<LineData> before;
  for (uint64_t line : lines) {
    before.push_back(env.ddr.read_line(line));
    env.model.allow_alternative(line, env.cycle, ~0ULL, before.back());
  }
  const uint64_t writes_before = env.ddr.write_log.size();
  MaintOp inval;
  inval.op = kOpInval;
  inval.scope = kScopeAll;
  if (!maint_run(env, inval, "invalidate of the whole cache").second) return;
  if (!env.drain()) return;

  // Nothing written back, nothing left cached, reads fetch DRAM's data
  if (env.ddr.write_log.size() != writes_before) env.fault("the invalidate wrote lines back");
  if (!(env.apb_read(reg::kStatus) & reg::kStatusEmpty)) env.fault("STATUS.EMPTY clear after the invalidate");
  for (size_t i = 0; i < lines.size(); i++) {
    if (env.ddr.read_line(lines[i]) != before[i]) env.fault("DRAM changed by the invalidate");
    env.model.set_line(lines[i], before[i]);
  }
  env.note("%zu lines invalidated, half of them dirty", lines.size());
  env.readback();
}

// One read of a line, alone, stepped into the state model
bool serial_read(Env& env, ScModel& model, uint64_t line, int part, ScPrediction* pred = nullptr) {
  TxnPtr t = env.read(0, line * kLineBytes, 3, 4, kBurstIncr, -1, static_cast<uint8_t>(part));
  if (!env.wait_done(t) || !env.drain()) return false;
  const ScPrediction out = model.access(line, part, false);
  if (pred != nullptr) *pred = out;
  return true;
}

// Pointer of a set's SCT row to a destination, as stored
AuditSlot pointer_to(int set, int dest) {
  for (const AuditSlot& slot : audit_sct(0, set)) {
    if (slot.valid && static_cast<int>(slot.dest) == dest) return slot;
  }
  return AuditSlot{};
}

// A retention insert of a second source frees the last pointer of a first source while that
// source's own retention picks the same destination
void test_sc_zero_pick(Env& env) {
  const int source = 210;
  const int other = 230;
  const bool parallel = env.seed % 2 == 0;
  const bool plru = env.seed % 2 == 0;

  // Sweep the distance of the two misses across the cycle of the count-down. Parallel probes
  // send the first source's memory read without the probe's delay, so its sweep starts later.
  const int first_offset = parallel ? 11 : 8;
  const int last_offset = first_offset + 7;
  int raced = 0;
  for (int offset = first_offset; offset <= last_offset && !env.hung; offset++) {
    end_check_options().audit_required = true;
    if (!bring_up(env, true, 0)) return;
    if (!backdoor_present()) {
      env.fault("audit not available: the pointer rows are seen only through the backdoor");
      return;
    }
    ScModel model;
    model.plru = plru;
    model.probe_par = parallel;
    must_write(env, reg::kCtrl, ctrl_word(0, plru, false, parallel), "CTRL");

    // Raise the pressure of both sources with retention off
    set_mask(env, 1, 0x0003);
    set_mask(env, 2, 0x0001);
    model.masks[1] = 0x0003;
    model.masks[2] = 0x0001;
    const uint64_t tag = 1 + 0x10 * static_cast<uint64_t>(offset - first_offset);
    const auto source_lines = slice_set_lines(0, 0, source, 4, tag);
    const auto other_lines = slice_set_lines(0, 0, other, 4, tag);
    for (int i = 0; i < 3; i++) {
      if (i < 2 && !serial_read(env, model, source_lines[i], 1)) return;
      if (!serial_read(env, model, other_lines[i], 2)) return;
    }
    env.run(140);

    // Retain one line of the first source into way 0 of the lowest set
    must_write(env, reg::kCtrl, ctrl_word(0, plru, true, parallel), "CTRL");
    model.ret_en = true;
    ScPrediction first;
    if (!serial_read(env, model, source_lines[2], 1, &first)) return;
    env.run(140);
    if (!first.retained || first.dest_way != 0) {
      env.fault("setup: the model did not retain into way 0: " + first.describe());
      return;
    }
    const int dest = first.dest;
    const AuditSlot before = pointer_to(source, dest);
    if (!before.valid || before.count != 1) {
      env.fault("setup: the first source holds no pointer of count 1 to the destination");
      return;
    }

    // Predict the serial order: the second source displaces that line, then the first
    // source retains into the same destination again
    ScModel after = model;
    const ScPrediction displace = after.access(other_lines[3], 2, false);
    const ScPrediction pick = after.access(source_lines[3], 1, false);
    if (!displace.retained || displace.dest != dest || !displace.displaced_valid ||
        displace.displaced_line != first.victim_line || !pick.retained || pick.dest != dest) {
      env.fault("setup: the model does not free and reuse the pointer: " + displace.describe() +
                "; " + pick.describe());
      return;
    }

    // Send both misses and watch the first source's pointer every cycle
    const uint32_t inserts = env.apb_read(reg::kCntRetInserts);
    TxnPtr x = env.read(0, other_lines[3] * kLineBytes, 3, 4, kBurstIncr, -1, 2);
    env.run(static_cast<uint64_t>(offset));
    TxnPtr e = env.read(1, source_lines[3] * kLineBytes, 3, 4, kBurstIncr, -1, 1);
    uint64_t dropped = 0;
    uint64_t picked = 0;
    AuditSlot last = before;
    for (int cycle = 0; cycle < 2000 && !env.hung && !(dropped && picked); cycle++) {
      env.step();
      const AuditSlot now = pointer_to(source, dest);
      if (last.valid && (!now.valid || now.count < last.count)) dropped = env.cycle;
      if (now.valid && (!last.valid || now.count > last.count)) picked = env.cycle;
      last = now;
    }
    if (!env.wait_done(x) || !env.wait_done(e) || !env.drain()) return;
    const long long gap = static_cast<long long>(picked) - static_cast<long long>(dropped);
    env.note("offset %d: the pick follows the count-down by %lld cycles", offset, gap);
    if (dropped != 0 && picked != 0 && (gap == 1 || gap == 2)) raced++;

    // Check both retentions and the rows of the serial order, which every order reaches
    const uint32_t got = env.apb_read(reg::kCntRetInserts);
    if (got != inserts + 2) {
      char buf[96];
      snprintf(buf, sizeof(buf), "offset %d: CNT_RET_INSERTS rose by %u, expected 2", offset,
               got - inserts);
      env.fault(buf);
    }
    audit_invariants(env, "after the race");
    for (int set : {source, other}) {
      const AuditRow row = audit_sct(0, set);
      for (int slot = 0; slot < 4; slot++) {
        const ScModel::Slot& want = after.sct[set][slot];
        const AuditSlot& have = row[slot];
        if (have.valid != want.valid ||
            (want.valid && (static_cast<int>(have.dest) != want.dest ||
                            static_cast<int>(have.count) != want.count))) {
          char buf[200];
          snprintf(buf, sizeof(buf),
                   "offset %d: SCT of set %d slot %d is valid %d destination %u count %u, "
                   "expected valid %d destination %d count %d",
                   offset, set, slot, have.valid, have.dest, have.count, want.valid, want.dest,
                   want.count);
          env.fault(buf);
        }
      }
    }
    env.readback();
  }
  env.note("%d of %d offsets freed the pointer one or two cycles before the pick", raced,
           last_offset - first_offset + 1);
  if (raced == 0 && !env.hung) {
    env.fault("no offset freed the pointer one or two cycles before the pick: "
              "the test lost its aim");
  }
}

TestRegistrar reg_reset_in_init("reset_in_init", test_reset_in_init);
TestRegistrar reg_stash_disabled("stash_disabled", test_stash_disabled);
TestRegistrar reg_maint_all_inval("maint_all_inval", test_maint_all_inval);
TestRegistrar reg_sc_zero_pick("sc_zero_pick", test_sc_zero_pick);

}  // namespace
