// Shared helpers of the top-level tests

#include "tb_helpers.h"

#include <cstdio>

#include "axi_util.h"
#include "sc_model.h"

namespace tb {

// Registers

void set_mask(Env& env, int part, uint32_t mask) {
  char what[32];
  snprintf(what, sizeof(what), "PART_MASK%d", part);
  must_write(env, static_cast<uint16_t>(reg::kPartMask0 + 4 * part), mask, what);
}

void must_refuse(Env& env, uint16_t addr, uint32_t value, const char* what) {
  const uint32_t before = env.apb_read(addr);
  bool refused = !env.apb_write(addr, value);
  const uint32_t after = env.apb_read(addr);
  if (refused && after == before) return;
  char buf[200];
  snprintf(buf, sizeof(buf), "%s: illegal write of %08x to %03x %s (reads %08x, was %08x)", what,
           value, addr, refused ? "changed the register" : "accepted", after, before);
  env.fault(buf);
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

}  // namespace tb
