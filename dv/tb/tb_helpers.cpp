// Shared helpers of the top-level tests

#include <algorithm>
#include <cstdio>

#include "axi_util.h"
#include "sc_model.h"
#include "test_util.h"

namespace tb {

// Read the counters of every partition
Counters read_counters(Env& env) {
  Counters c;
  for (int p = 0; p < kParts; p++) {
    c.occupancy[p] = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * p);
    c.misses[p] = env.apb_read(reg::kCntMisses0 + reg::kCntStride * p);
    c.hits[p] = env.apb_read(reg::kCntHits0 + reg::kCntStride * p);
  }
  return c;
}

const std::vector<BurstKind>& hit_kinds() {
  static const std::vector<BurstKind> kinds = {
      {"INCR 4 x 16 bytes", 0, 3, 4, kBurstIncr},
      {"one byte at offset 37", 37, 0, 0, kBurstIncr},
      {"INCR 3 x 4 bytes from offset 52", 52, 2, 2, kBurstIncr},
      {"WRAP 4 x 16 bytes from offset 48", 48, 3, 4, kBurstWrap},
      {"WRAP 8 x 8 bytes from offset 24", 24, 7, 3, kBurstWrap},
      {"FIXED 2 x 16 bytes", 16, 1, 4, kBurstFixed},
      {"INCR 8 x 16 bytes over two lines", 0, 7, 4, kBurstIncr},
      {"INCR 2 x 16 bytes from offset 48, two lines", 48, 1, 4, kBurstIncr},
      {"INCR 2 x 16 bytes from offset 32", 32, 1, 4, kBurstIncr},
      {"INCR 4 x 16 bytes from offset 32, two lines", 32, 3, 4, kBurstIncr},
      {"INCR 5 x 16 bytes from offset 16, two lines", 16, 4, 4, kBurstIncr},
      {"INCR 2 x 8 bytes from offset 56, two lines", 56, 1, 3, kBurstIncr},
  };
  return kinds;
}

// Reset, wait for initialization and set the mode
bool bring_up(Env& env, bool enable, int slices_log2, bool mem_ready) {
  if (env.hung) return false;
  env.set_mem_ready(mem_ready);
  env.reset();
  if (!env.wait_init()) return false;
  return env.configure(enable, slices_log2);
}

void push_random(Env& env, int per_port, const TrafficShape& shape, int ports) {
  for (int i = 0; i < per_port; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      if ((ports >> p) & 1) env.random_txn(p, shape);
    }
  }
}

void stress_knobs(Env& env) {
  for (auto& bfm : env.port) {
    bfm->knobs.ar_gap = 20;
    bfm->knobs.aw_gap = 20;
    bfm->knobs.w_gap = 20;
    bfm->knobs.r_stall = 30;
    bfm->knobs.b_stall = 30;
  }
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 400;
  env.ddr.knobs.ar_stall = 30;
  env.ddr.knobs.aw_stall = 30;
  env.ddr.knobs.w_stall = 30;
  env.ddr.knobs.interleave = true;
}

// With nothing cached, DRAM must hold every byte the model allows
void check_dram(Env& env) {
  int bad = 0;
  for (uint64_t line : env.model.touched_lines()) {
    const LineData data = env.ddr.read_line(line);
    for (int i = 0; i < kLineBytes && bad < 8; i++) {
      const uint64_t byte_addr = line * kLineBytes + i;
      const auto legal = env.model.legal_now(byte_addr, env.cycle);
      if (legal.count(data[i])) continue;
      char buf[128];
      snprintf(buf, sizeof(buf), "DRAM byte %010llx is %02x, expected %02x",
               static_cast<unsigned long long>(byte_addr), data[i], *legal.begin());
      env.fault(buf);
      bad++;
    }
  }
}

// Longest INCR burst from addr that stays inside its 4 KiB page
int page_len(uint64_t addr, int len, int size) {
  const uint64_t aligned = addr & ~((1ULL << size) - 1);
  const int room = static_cast<int>((4096 - (aligned & 4095)) >> size);
  return std::min(len, room - 1);
}

// Warm lines into the cache with one read each
void warm(Env& env, int p, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) env.read(p, line * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
}

std::vector<uint64_t> slice_set_lines(int slices_log2, int slice, int set, int count,
                                      uint64_t first) {
  std::vector<uint64_t> lines;
  for (uint64_t tag = first; static_cast<int>(lines.size()) < count; tag++) {
    const uint64_t line = (tag << 9) | static_cast<uint64_t>(set);
    if (slice_of(line, slices_log2) == slice) lines.push_back(line);
  }
  return lines;
}

uint32_t ctrl_word(int slices_log2, bool plru, bool retain, bool parallel) {
  return reg::kCtrlEnable | (static_cast<uint32_t>(slices_log2) << reg::kCtrlSlicesShift) |
         (plru ? reg::kCtrlPolicy : 0) | (retain ? reg::kCtrlRetEn : 0) | (parallel ? 1u << 5 : 0);
}

bool must_write(Env& env, uint16_t addr, uint32_t value, const char* what) {
  if (env.apb_write(addr, value)) return true;
  char buf[160];
  snprintf(buf, sizeof(buf), "%s: legal write of %08x to %03x refused", what, value, addr);
  env.fault(buf);
  return false;
}

bool any_port_busy(Env& env) {
  for (auto& bfm : env.port) {
    if (!bfm->idle()) return true;
  }
  return false;
}

TxnPtr line_txn(Env& env, int port, uint64_t line, uint8_t part, const LineMix& mix, int id) {
  const uint64_t base = line * kLineBytes;
  int pick = static_cast<int>(env.rng() % 100);
  auto take = [&pick](int share) {
    const bool hit = pick < share;
    pick -= share;
    return hit;
  };

  // Whole line in one burst
  if (take(mix.full_write)) return env.write(port, base, 3, 4, kBurstIncr, id, part, true);

  // Some beats with sparse strobes; at least one byte written and at least one left
  if (take(mix.partial_write)) {
    const uint64_t offset = (env.rng() % 4) * 16;
    const int len = static_cast<int>(env.rng() % ((kLineBytes - offset) / 16));
    TxnPtr t = env.write(port, base + offset, len, 4, kBurstIncr, id, part, false);
    bool any = false;
    for (uint16_t s : t->wstrb) any = any || s != 0;
    if (!any) t->wstrb[0] = 1;
    if (offset == 0 && len == 3) t->wstrb[3] &= 0x7FFF;
    return t;
  }

  // Narrow beats
  if (take(mix.narrow_write)) {
    const int size = static_cast<int>(env.rng() % 4);
    const uint64_t bytes = 1ULL << size;
    const uint64_t offset = (env.rng() % kLineBytes) & ~(bytes - 1);
    const int room = static_cast<int>((kLineBytes - offset) / bytes);
    const int len = static_cast<int>(env.rng() % std::min(room, 7));
    return env.write(port, base + offset, len, size, kBurstIncr, id, part, true);
  }

  // WRAP and FIXED reads inside the line
  if (take(mix.wrap_read)) {
    static const int kLens[] = {1, 3, 7, 15};
    const int len = kLens[env.rng() % 4];
    int size = static_cast<int>(env.rng() % 5);
    while ((len + 1) << size > kLineBytes) size--;
    const uint64_t offset = (env.rng() % kLineBytes) & ~((1ULL << size) - 1);
    return env.read(port, base + offset, len, size, kBurstWrap, id, part);
  }
  if (take(mix.fixed_read)) {
    const int size = static_cast<int>(env.rng() % 5);
    const uint64_t offset = (env.rng() % kLineBytes) & ~((1ULL << size) - 1);
    return env.read(port, base + offset, static_cast<int>(env.rng() % 8), size, kBurstFixed, id,
                    part);
  }

  // INCR read of part or all of the line
  const int size = static_cast<int>(env.rng() % 5);
  const uint64_t bytes = 1ULL << size;
  const uint64_t offset = (env.rng() % kLineBytes) & ~(bytes - 1);
  const int room = static_cast<int>((kLineBytes - offset) / bytes);
  return env.read(port, base + offset, static_cast<int>(env.rng() % room), size, kBurstIncr, id,
                  part);
}

uint64_t maint_begin(Env& env, const MaintOp& op) {
  if (op.scope == 0) {
    must_write(env, reg::kMaintStartLo, static_cast<uint32_t>(op.first), "MAINT_START_LO");
    must_write(env, reg::kMaintStartHi, static_cast<uint32_t>(op.first >> 32) & 0xFF,
               "MAINT_START_HI");
    must_write(env, reg::kMaintEndLo, static_cast<uint32_t>(op.last), "MAINT_END_LO");
    must_write(env, reg::kMaintEndHi, static_cast<uint32_t>(op.last >> 32) & 0xFF, "MAINT_END_HI");
  }
  const uint32_t sel = static_cast<uint32_t>(op.part) | (static_cast<uint32_t>(op.set) << 4) |
                       (static_cast<uint32_t>(op.way) << 16) |
                       (static_cast<uint32_t>(op.slice) << 20);
  must_write(env, reg::kMaintSel, sel, "MAINT_SEL");
  const uint64_t start = env.cycle;
  env.model.pin(start);
  const uint32_t value =
      static_cast<uint32_t>(op.op) | (static_cast<uint32_t>(op.scope) << 4) | reg::kMaintStart;

  // A refused start would only time out later: stop here
  if (!must_write(env, reg::kMaintCmd, value, "MAINT_CMD start")) env.hung = true;
  return start;
}

uint64_t maint_wait(Env& env, const char* what, uint64_t timeout) {
  return maint_wait(env, what, [] {}, timeout);
}

uint64_t maint_wait(Env& env, const char* what, const std::function<void()>& each,
                    uint64_t timeout) {
  const uint64_t begin = env.cycle;
  while (!env.hung && env.cycle - begin < timeout) {
    if (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone) {
      const uint64_t seen = env.cycle;
      must_write(env, reg::kIrqStatus, reg::kIrqMaintDone, "IRQ_STATUS");
      return seen;
    }
    each();
    env.run(16);
  }
  if (!env.hung) {
    char buf[160];
    snprintf(buf, sizeof(buf), "%s: MAINT_DONE not raised within %llu cycles", what,
             static_cast<unsigned long long>(timeout));
    env.fault(buf);
    env.hung = true;
  }
  return 0;
}

int dram_check_between(Env& env, const std::vector<uint64_t>& lines, uint64_t from, uint64_t to,
                       const char* what, const std::set<uint64_t>& skip) {
  int bad = 0;
  for (uint64_t line : lines) {
    if (skip.count(line)) continue;
    const LineData data = env.ddr.read_line(line);
    for (int i = 0; i < kLineBytes; i++) {
      const uint64_t byte_addr = line * kLineBytes + i;
      const auto legal = env.model.legal_between(byte_addr, from, to);
      if (legal.count(data[i])) continue;
      if (bad++ < 8) {
        char buf[200];
        snprintf(buf, sizeof(buf), "%s: DRAM byte %010llx is %02x, expected %02x", what,
                 static_cast<unsigned long long>(byte_addr), data[i], *legal.begin());
        env.fault(buf);
      }
    }
  }
  return bad;
}

void clean_invalidate_all(Env& env) {
  if (!env.drain()) return;
  env.note("clean-and-invalidate of the whole cache");
  const uint64_t start = maint_begin(env, MaintOp{});
  const uint64_t done = maint_wait(env, "clean-and-invalidate of the whole cache");
  env.model.unpin(start);
  if (!done || !env.drain()) return;
  for (int part = 0; part < 8; part++) {
    const uint32_t lines = env.apb_read(reg::kCntOccupancy0 + reg::kCntStride * part);
    if (lines == 0) continue;
    char buf[96];
    snprintf(buf, sizeof(buf), "CNT_OCCUPANCY%d reads %u after the whole cache was invalidated",
             part, lines);
    env.fault(buf);
  }
  if (!(env.apb_read(reg::kStatus) & reg::kStatusEmpty)) {
    env.fault("STATUS.EMPTY clear after the whole cache was invalidated");
  }
  const auto& touched = env.model.touched_lines();
  const std::vector<uint64_t> lines(touched.begin(), touched.end());
  const int bad = dram_check_between(env, lines, env.cycle, env.cycle,
                                     "after the whole cache was cleaned and invalidated");
  env.note("DRAM checked: %zu lines, %d bad bytes", lines.size(), bad);
}

void LineFeeder::top_up() {
  if (lines_.empty()) return;
  open_.resize(kNumPorts);
  for (int p = 0; p < kNumPorts; p++) {
    if (!((ports_ >> p) & 1)) continue;
    auto& list = open_[p];
    list.erase(std::remove_if(list.begin(), list.end(), [](const TxnPtr& t) { return t->done; }),
               list.end());
    while (static_cast<int>(list.size()) < depth_) {
      const uint64_t line = lines_[env_.rng() % lines_.size()];
      list.push_back(line_txn(env_, p, line, static_cast<uint8_t>(env_.rng() % parts_), mix));
      pushed++;
    }
  }
}

std::vector<HeldLine> held_lines(int slices_log2) {
  std::vector<HeldLine> out;
  if (!backdoor_present()) return out;
  for (int slice = 0; slice < (1 << slices_log2); slice++) {
    for (int set = 0; set < kScSets; set++) {
      for (int way = 0; way < kScWays; way++) {
        const AuditTag t = audit_tag(slice, set, way);
        if (t.meta_error || !t.valid) continue;
        HeldLine h;
        h.slice = slice;
        h.set = set;
        h.way = way;
        h.retained = t.retained;
        h.source = t.retained ? static_cast<int>(t.src_set) : set;
        h.line = entry_line(t.tag, h.source);
        h.part = static_cast<int>(t.part);
        h.dirty = t.dirty;
        out.push_back(h);
      }
    }
  }
  return out;
}


// Registers

void set_mask(Env& env, int part, uint32_t mask) {
  char what[32];
  snprintf(what, sizeof(what), "PART_MASK%d", part);
  must_write(env, static_cast<uint16_t>(reg::kPartMask0 + 4 * part), mask, what);
}

void must_refuse(Env& env, uint16_t addr, uint32_t value, const char* what) {
  const uint32_t before = env.apb_read(addr);
  char buf[160];
  if (env.apb_write(addr, value)) {
    snprintf(buf, sizeof(buf), "%s: illegal write of %08x to %03x accepted", what, value, addr);
    env.fault(buf);
  }

  // MAINT_CMD reads BUSY, which a running command may change
  const uint32_t after = env.apb_read(addr);
  if (after != before && addr != reg::kMaintCmd) {
    snprintf(buf, sizeof(buf), "%s: refused write changed %03x from %08x to %08x", what, addr,
             before, after);
    env.fault(buf);
  }
}

void expect_reg(Env& env, uint16_t addr, uint32_t mask, uint32_t value, const char* what) {
  bool err = false;
  const uint32_t got = env.apb_read(addr, &err);
  if ((got & mask) != value || err) {
    char buf[200];
    snprintf(buf, sizeof(buf), "%s: register %03x reads %08x (mask %08x, PSLVERR %d), expected %08x",
             what, addr, got, mask, err, value);
    env.fault(buf);
  }
}

void write_addr(Env& env, uint16_t lo, uint64_t addr, const char* what) {
  must_write(env, lo, static_cast<uint32_t>(addr), what);
  must_write(env, static_cast<uint16_t>(lo + 4), static_cast<uint32_t>(addr >> 32) & 0xFF, what);
}

// Error log

ErrLog read_err_log(Env& env) {
  ErrLog log;
  log.status = env.apb_read(reg::kErrStatus);
  log.loc = env.apb_read(reg::kErrLoc);
  log.addr = env.apb_read(reg::kErrAddrLo) |
             (static_cast<uint64_t>(env.apb_read(reg::kErrAddrHi) & 0xFF) << 32);
  log.count = env.apb_read(reg::kErrCount);
  return log;
}

std::string describe(const ErrLog& log) {
  char buf[200];
  snprintf(buf, sizeof(buf),
           "VALID %d OVERFLOW %d KIND %d slice %d set %d way %d syndrome %02x address %010llx",
           log.valid(), log.overflow(), log.kind(), log.slice(), log.set(), log.way(),
           log.syndrome(), static_cast<unsigned long long>(log.addr));
  return buf;
}

void clear_err_log(Env& env) {
  must_write(env, reg::kErrStatus, 3, "ERR_STATUS");
  must_write(env, reg::kErrCount, 0, "ERR_COUNT");
  must_write(env, reg::kIrqStatus, reg::kIrqErr, "IRQ_STATUS");
}

void expect_err_counts(Env& env, const char* what, uint32_t corrected, uint32_t uncorrectable) {
  const uint32_t count = env.apb_read(reg::kErrCount);
  if ((count & 0xFFFF) == corrected && (count >> 16) == uncorrectable) return;
  char buf[200];
  snprintf(buf, sizeof(buf), "%s: ERR_COUNT reads %u corrected, %u uncorrectable; expected %u, %u",
           what, count & 0xFFFF, count >> 16, corrected, uncorrectable);
  env.fault(buf);
}

void expect_irq_err(Env& env, bool on, const char* what) {
  const bool status = (env.apb_read(reg::kIrqStatus) & reg::kIrqErr) != 0;
  if (status == on && env.pins.irq_err == on) return;
  char buf[160];
  snprintf(buf, sizeof(buf), "%s: IRQ_STATUS.ERR %d and o_irq_err %d, expected %d", what, status,
           env.pins.irq_err, on);
  env.fault(buf);
}

// Injection

void arm_injection(Env& env, int slice, bool tag, int bit_a, int bit_b, bool both) {
  must_write(env, reg::kErrInjBits,
             static_cast<uint32_t>(bit_a) | (static_cast<uint32_t>(bit_b) << 16), "ERR_INJ_BITS");
  must_write(env, reg::kErrInj,
             kInjArm | (tag ? kInjTag : 0u) | (static_cast<uint32_t>(slice) << 2) |
                 (both ? kInjDouble : 0u),
             "ERR_INJ");
}

bool injection_done(Env& env, uint64_t cycles) {
  const uint64_t from = env.cycle;
  while (env.apb_read(reg::kErrInj) & kInjArm) {
    if (env.cycle - from >= cycles) return false;
    env.run(1);
  }
  return true;
}

void disarm_injection(Env& env) { must_write(env, reg::kErrInj, 0, "ERR_INJ disarm"); }

int row_bit(int word, int position) {
  return position < 64 ? 64 * word + position : 256 + 8 * word + (position - 64);
}

// Lines and DRAM

uint64_t line_in(int slices_log2, int slice, int set, uint64_t tag) {
  for (;; tag++) {
    const uint64_t line = (tag << 9) | static_cast<uint64_t>(set);
    if (slice_of(line, slices_log2) == slice) return line;
  }
}

uint64_t reads_of(const Env& env, uint64_t line) {
  auto it = env.ddr.line_reads.find(line);
  return it == env.ddr.line_reads.end() ? 0 : static_cast<uint64_t>(it->second);
}

int writes_of(const Env& env, uint64_t line, size_t from) {
  int count = 0;
  for (size_t i = from; i < env.ddr.write_log.size(); i++) {
    count += env.ddr.write_log[i].first == line;
  }
  return count;
}

int poisoned_writes_of(const Env& env, uint64_t line, size_t from) {
  int count = 0;
  for (size_t i = from; i < env.ddr.poison_log.size(); i++) {
    count += env.ddr.poison_log[i].first == line;
  }
  return count;
}

int dram_check_now(Env& env, const std::vector<uint64_t>& lines, const char* what,
                   const std::set<int>& skip_words) {
  int bad = 0;
  for (uint64_t line : lines) {
    const LineData data = env.ddr.read_line(line);
    for (int i = 0; i < kLineBytes; i++) {
      if (skip_words.count(i / 8)) continue;
      const uint64_t byte_addr = line * kLineBytes + i;
      const auto legal = env.model.legal_now(byte_addr, env.cycle);
      if (legal.count(data[i])) continue;
      if (bad++ < 8) {
        char buf[200];
        snprintf(buf, sizeof(buf), "%s: DRAM byte %010llx is %02x, expected %02x", what,
                 static_cast<unsigned long long>(byte_addr), data[i], *legal.begin());
        env.fault(buf);
      }
    }
  }
  return bad;
}

std::shared_ptr<std::set<uint64_t>> allow_either(Env& env) {
  auto lines = std::make_shared<std::set<uint64_t>>();
  auto before = env.model.line_error_in;
  env.model.line_error_in = [lines, before](uint64_t line, uint64_t from, uint64_t to) {
    if (lines->count(line)) return true;
    return before ? before(line, from, to) : false;
  };
  return lines;
}

std::pair<uint64_t, uint64_t> maint_run(Env& env, const MaintOp& op, const char* what) {
  const uint64_t start = maint_begin(env, op);
  const uint64_t done = maint_wait(env, what);
  env.model.unpin(start);
  return {start, done};
}

void flush_lines(Env& env, const std::vector<uint64_t>& lines, const char* what) {
  if (!env.drain()) return;
  for (uint64_t line : lines) {
    MaintOp m;
    m.op = kOpCleanInval;
    m.scope = kScopeRange;
    m.first = m.last = line * kLineBytes;
    if (!maint_run(env, m, what).second) return;
  }
  if (!env.drain()) return;
  dram_check_now(env, lines, what);
}

// Backdoor

int home_way(int slice, uint64_t line) {
  const int set = static_cast<int>(line & 0x1FF);
  for (int way = 0; way < kScWays; way++) {
    const AuditTag t = audit_tag(slice, set, way);
    if (t.valid && !t.retained && entry_line(t.tag, set) == line) return way;
  }
  return -1;
}

bool find_retained(int slice, uint64_t line, int* set, int* way) {
  const int home = static_cast<int>(line & 0x1FF);
  const AuditRow row = audit_sct(slice, home);
  for (const AuditSlot& slot : row) {
    if (!slot.valid) continue;
    const int dest = static_cast<int>(slot.dest);
    for (int w = 0; w < kScWays; w++) {
      const AuditTag t = audit_tag(slice, dest, w);
      if (t.valid && t.retained && static_cast<int>(t.src_set) == home &&
          entry_line(t.tag, home) == line) {
        *set = dest;
        *way = w;
        return true;
      }
    }
  }
  return false;
}

int copies_of(int slice, uint64_t line, const std::vector<int>& sets) {
  const int home = static_cast<int>(line & 0x1FF);
  int count = home_way(slice, line) >= 0 ? 1 : 0;
  for (int set : sets) {
    for (int w = 0; w < kScWays; w++) {
      const AuditTag t = audit_tag(slice, set, w);
      count += t.valid && t.retained && static_cast<int>(t.src_set) == home &&
               entry_line(t.tag, home) == line;
    }
  }
  return count;
}

int live_pointers(int slice, int set) {
  int live = 0;
  for (const AuditSlot& slot : audit_sct(slice, set)) live += slot.valid ? 1 : 0;
  return live;
}

// Lines and CAR

std::string hex(uint64_t value) {
  char buf[24];
  snprintf(buf, sizeof(buf), "%010llx", static_cast<unsigned long long>(value));
  return buf;
}

LineData line_now(Env& env, uint64_t line) {
  LineData data{};
  for (int i = 0; i < kLineBytes; i++) {
    data[static_cast<size_t>(i)] = *env.model.legal_now(line * kLineBytes + i, env.cycle).begin();
  }
  return data;
}

bool boot_writes(Env& env, const std::vector<uint64_t>& lines) {
  for (uint64_t line : lines) {
    TxnPtr t = env.write(static_cast<int>(line % kNumPorts), line * kLineBytes, 3, 4, kBurstIncr);
    t->expect_resp = kRespOkay;
    if (!env.wait_done(t)) return false;
  }
  return env.drain();
}

CarWindow car_window(int slices_log2, int ways, int part, uint64_t near) {
  CarWindow w;
  w.ways = ways;
  w.part = part;
  w.size = static_cast<uint64_t>(ways) * (1ULL << slices_log2) * kWay;
  uint64_t align = 1;
  while (align < w.size) align <<= 1;
  w.base = (near + align - 1) / align * align;
  return w;
}

uint64_t car_window_line(const CarWindow& w, int slices_log2, int slice, int set) {
  for (uint64_t line = w.first() + static_cast<uint64_t>(set); line < w.end(); line += kScSets) {
    if (slice_of(line, slices_log2) == slice) return line;
  }
  return 0;
}

uint32_t car_ctrl(const CarWindow& w, int exit_mode) {
  return static_cast<uint32_t>(w.ways) | (static_cast<uint32_t>(exit_mode) << 8) |
         (static_cast<uint32_t>(w.part) << 12);
}

uint64_t car_start(Env& env, const CarWindow& w, int exit_mode) {
  static const char* const kExitNames[] = {"keep", "flush", "discard"};
  must_write(env, reg::kCarCtrl, car_ctrl(w, exit_mode), "CAR_CTRL");
  write_addr(env, reg::kCarBaseLo, w.base, "CAR_BASE");
  if (!env.drain()) return 0;
  env.note("CAR entry: %d ways, window %s of %llu KiB, partition %d, %s exit", w.ways,
           hex(w.base).c_str(), static_cast<unsigned long long>(w.size / 1024), w.part,
           kExitNames[exit_mode]);
  const uint64_t start = env.cycle;
  env.model.pin(start);

  // A refused entry would only time out later: stop here
  if (!must_write(env, reg::kCarCmd, reg::kCarEnter, "CAR_CMD.ENTER")) {
    env.hung = true;
    return 0;
  }
  return start;
}

bool car_live(Env& env, const CarWindow& w, uint64_t start) {
  const uint64_t done = maint_wait(env, "CAR entry");
  env.model.unpin(start);
  if (!done) return false;
  env.note("window live %llu cycles after CAR_CMD.ENTER",
           static_cast<unsigned long long>(done - start));
  expect_reg(env, reg::kStatus, reg::kStatusCarLive | reg::kStatusCarBusy, reg::kStatusCarLive,
             "STATUS after CAR entry");
  const LineData zero{};
  for (uint64_t line = w.first(); line < w.end(); line++) env.model.set_line(line, zero);
  env.model.car_live(w.base, w.size, env.cycle);
  return true;
}

uint64_t car_losing_line(Env& env, const CarWindow& w, int slices_log2, int slice,
                         int after_set) {
  if (!backdoor_present()) {
    env.fault("the backdoor is needed to find the window line that lost its tag");
    return 0;
  }
  end_check_options().tag_errors = true;
  if (after_set < 0) arm_injection(env, slice, true, kTagBit0, 0, false);
  const uint64_t start = car_start(env, w, kExitKeep);
  if (!start) return 0;

  // Arm behind the walk
  if (after_set >= 0) {
    const uint64_t mark = car_window_line(w, slices_log2, slice, after_set);
    const int set = static_cast<int>(mark % kScSets);
    bool armed = false;
    for (int poll = 1; mark && !env.hung && env.cycle - start < 200000; poll++) {
      const AuditTag t = audit_tag(slice, set, 0);
      if (t.valid && t.part == static_cast<uint32_t>(w.part) && entry_line(t.tag, set) == mark) {
        env.note("preset of set %d seen in slice %d; arming the tag flip", set, slice);
        arm_injection(env, slice, true, kTagBit0, 0, false);
        armed = true;
        break;
      }
      if (poll % 256 == 0 && (env.apb_read(reg::kIrqStatus) & reg::kIrqMaintDone)) break;
      env.run(2);
    }
    if (!armed) {
      env.fault("the entry walk never preset the marked line: the test lost its aim");
      env.hung = true;
      return 0;
    }
  }
  if (!car_live(env, w, start)) return 0;
  if (env.apb_read(reg::kErrInj) & kInjArm) {
    env.fault("ERR_INJ.ARM still set after the CAR preset");
    disarm_injection(env);
    return 0;
  }

  // Find the window line of the slice that is no longer held
  std::vector<uint64_t> lost;
  for (uint64_t line = w.first(); line < w.end(); line++) {
    if (slice_of(line, slices_log2) == slice && home_way(slice, line) < 0) lost.push_back(line);
  }
  if (lost.size() != 1) {
    env.fault(std::to_string(lost.size()) +
              " window lines lost their tag to one injection: the test lost its aim");
    return 0;
  }
  env.note("window line %s (set %d, line %llu of its page, slice %d) lost its tag",
           hex(lost[0] * kLineBytes).c_str(), static_cast<int>(lost[0] % kScSets),
           static_cast<unsigned long long>(lost[0] % (4096 / kLineBytes)), slice);

  // Give the model DRAM's copy, which a miss of the line returns
  env.model.set_line(lost[0], env.ddr.read_line(lost[0]));
  return lost[0];
}

}  // namespace tb
