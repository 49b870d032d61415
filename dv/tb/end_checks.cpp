// Checks at the end of every top-level test

#include <array>
#include <cstdarg>
#include <cstdio>
#include <cstring>
#include <map>
#include <set>
#include <string>
#include <tuple>

#include "axi_util.h"
#include "sc_model.h"
#include "run_args.h"
#include "tests.h"

namespace {

constexpr int kSlices = 4;
constexpr int kMaxReports = 24;

constexpr uint16_t kCarCtrl = 0x040;
constexpr uint16_t kCarBaseLo = 0x044;
constexpr uint16_t kCarBaseHi = 0x048;
constexpr uint32_t kCtrlRetEn = 1u << 4;
constexpr uint32_t kStatusCarLive = 1u << 4;

// Tests of other files that rewrite masks while lines of the partition are cached
const char* const kMaskRewriters[] = {
    "mask_shrink_pending", "masks_under_traffic", "rand_hot_masks", "hot_set",
    "mask_churn",          "one_line",            "review_mask_install", "way_alloc",
};

std::string test_name() { return run_plusarg("test"); }

class Audit {
 public:
  explicit Audit(Env& env) : env_(env) {}

  void report(const char* format, ...) __attribute__((format(printf, 2, 3)));
  void run(int slices_log2, bool check_masks, const std::array<uint32_t, 8>& masks,
           bool car_live, int car_ways, uint64_t car_base, uint64_t car_bytes, bool tag_errors);
  int faults = 0;

 private:
  Env& env_;
};

void Audit::report(const char* format, ...) {
  faults++;
  if (faults > kMaxReports) return;
  char buf[320];
  va_list args;
  va_start(args, format);
  vsnprintf(buf, sizeof(buf), format, args);
  va_end(args);
  env_.fault(std::string("audit: ") + buf);
}

void Audit::run(int slices_log2, bool check_masks, const std::array<uint32_t, 8>& masks,
                bool car_live, int car_ways, uint64_t car_base, uint64_t car_bytes,
                bool tag_errors) {
  // Copies of each line, retained lines by (source, destination), and the lines held
  std::map<std::pair<int, uint64_t>, int> copies;
  std::map<std::tuple<int, int, int>, int> retained;
  int lines = 0;
  int meta_errors = 0;

  // Walk every tag entry
  for (int slice = 0; slice < kSlices; slice++) {
    for (int set = 0; set < kScSets; set++) {
      for (int way = 0; way < kScWays; way++) {
        const AuditTag t = audit_tag(slice, set, way);
        if (t.meta_error) {
          meta_errors++;
          continue;
        }
        if (!t.valid) continue;
        lines++;
        const int home = t.retained ? static_cast<int>(t.src_set) : set;
        const uint64_t line = entry_line(t.tag, home);
        copies[{slice, line}]++;
        if (slice_of(line, slices_log2) != slice) {
          report("slice %d set %d way %d holds line %09llx, which hashes to slice %d", slice, set,
                 way, static_cast<unsigned long long>(line), slice_of(line, slices_log2));
        }
        if (t.retained) {
          retained[{slice, home, set}]++;
          if (home == set) report("slice %d set %d way %d: line retained in its own set", slice, set, way);
        }
        if (check_masks && t.part < 8 && !((masks[t.part] >> way) & 1)) {
          report("slice %d set %d way %d: line %09llx of partition %u outside its mask %04x", slice,
                 set, way, static_cast<unsigned long long>(line), t.part, masks[t.part]);
        }
        const uint64_t addr = line * kLineBytes;
        const bool in_window = addr >= car_base && addr < car_base + car_bytes;
        if (car_live && way < car_ways && !in_window) {
          report("slice %d set %d way %d: line %09llx allocated in a locked way", slice, set, way,
                 static_cast<unsigned long long>(line));
        }
      }
    }
  }
  if (meta_errors && !tag_errors) report("%d tag entries with an uncorrectable meta code", meta_errors);

  // One copy of a line per slice
  for (const auto& [key, count] : copies) {
    if (count > 1) {
      report("slice %d holds %d valid copies of line %09llx", key.first, count,
             static_cast<unsigned long long>(key.second));
    }
  }

  // Every pointer counts exactly the retained lines of its source in its destination
  std::set<std::tuple<int, int, int>> pointed;
  for (int slice = 0; slice < kSlices; slice++) {
    for (int set = 0; set < kScSets; set++) {
      const AuditRow row = audit_sct(slice, set);
      for (int j = 0; j < kScSlots; j++) {
        const AuditSlot& slot = row[j];
        if (!slot.valid) continue;
        const auto key = std::make_tuple(slice, set, static_cast<int>(slot.dest));
        if (!pointed.insert(key).second) {
          report("slice %d set %d: two pointers to destination %u", slice, set, slot.dest);
        }
        const auto found = retained.find(key);
        const int held = found == retained.end() ? 0 : found->second;
        if (static_cast<int>(slot.count) != held || slot.count == 0 ||
            slot.count > static_cast<uint32_t>(kScCountMax)) {
          report("slice %d set %d slot %d: pointer to set %u counts %u, %d lines retained there",
                 slice, set, j, slot.dest, slot.count, held);
        }
      }
    }
  }
  for (const auto& [key, count] : retained) {
    if (!pointed.count(key)) {
      report("slice %d: %d lines of set %d retained in set %d with no live pointer",
             std::get<0>(key), count, std::get<1>(key), std::get<2>(key));
    }
  }

  // Pressure stays in range
  for (int slice = 0; slice < kSlices; slice++) {
    for (int set = 0; set < kScSets; set++) {
      const int p = audit_pressure(slice, set);
      if (p < 0 || p > 15) report("slice %d set %d: pressure %d", slice, set, p);
    }
  }
  env_.note("audit: %d valid lines, %zu retained groups, %zu live pointers, %d faults", lines,
            retained.size(), pointed.size(), faults);
}

}  // namespace

EndCheckOptions& end_check_options() {
  static EndCheckOptions options;
  return options;
}

void end_of_test_checks(Env& env) {
  EndCheckOptions& options = end_check_options();
  if (env.hung) {
    env.note("end audit not run: the test did not finish");
    return;
  }
  const std::string name = test_name();
  for (const char* rewriter : kMaskRewriters) {
    if (name == rewriter) options.masks_stable = false;
  }

  // Retention on makes the backdoor a requirement
  bool err = false;
  const uint32_t ctrl = env.apb_read(reg::kCtrl, &err);
  const bool required = options.audit_required || (!err && (ctrl & kCtrlRetEn));
  if (!backdoor_present()) {
    if (required) {
      env.fault("end audit: audit not available in this build, and the test needs it");
    } else {
      env.note("end audit: audit not available in this build");
    }
    return;
  }

  audit_invariants(env, "at the end of the test");
}

void audit_invariants(Env& env, const char* when) {
  if (!backdoor_present()) {
    env.fault(std::string("audit not available in this build, needed ") + when);
    return;
  }

  // Audit the idle block
  if (!env.drain()) return;
  env.note("auditing the slices %s", when);
  const uint32_t ctrl = env.apb_read(reg::kCtrl);
  const int slices_log2 = static_cast<int>((ctrl >> reg::kCtrlSlicesShift) & 3);
  std::array<uint32_t, 8> masks{};
  for (int part = 0; part < 8; part++) masks[part] = env.apb_read(reg::kPartMask0 + 4 * part);
  const bool car_live = (env.apb_read(reg::kStatus) & kStatusCarLive) != 0;
  const int car_ways = static_cast<int>(env.apb_read(kCarCtrl) & 0x1F);
  const uint64_t car_base = env.apb_read(kCarBaseLo) |
                            (static_cast<uint64_t>(env.apb_read(kCarBaseHi) & 0xFF) << 32);
  const uint64_t car_bytes = static_cast<uint64_t>(car_ways) * (1ULL << slices_log2) * 32768;
  const EndCheckOptions& options = end_check_options();
  Audit audit(env);
  audit.run(slices_log2, options.masks_stable, masks, car_live, car_ways, car_base, car_bytes,
            options.tag_errors);
  if (audit.faults > kMaxReports) {
    env.note("audit: %d more faults not shown", audit.faults - kMaxReports);
  }
}
