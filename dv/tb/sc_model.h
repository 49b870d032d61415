// One-slice state model of set cooperation

#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "audit.h"

// The backdoor is linked only into builds that provide it
bool audit_available() __attribute__((weak));
AuditTag audit_tag(int slice, int set, int way) __attribute__((weak));
AuditRow audit_sct(int slice, int set) __attribute__((weak));
int audit_pressure(int slice, int set) __attribute__((weak));

// True when the build links the backdoor and it answers
bool backdoor_present();

constexpr int kScSets = 512;
constexpr int kScWays = 16;
constexpr int kScSlots = 4;
constexpr int kScCountMax = 18;

enum class ScOutcome { kHomeHit, kSecondaryHit, kMiss };

const char* outcome_name(ScOutcome outcome);

// What one access does in the slice
struct ScPrediction {
  ScOutcome outcome = ScOutcome::kMiss;
  int set = 0;
  int way = -1;
  // Probes run before the hit, or all of them on a miss
  int probes = 0;
  // Secondary hit: the destination that served it
  int hit_dest = -1;

  // Victim of the home set
  bool victim_valid = false;
  uint64_t victim_line = 0;
  bool victim_dirty = false;
  bool victim_was_retained = false;
  bool retained = false;
  int dest = -1;
  int dest_way = -1;
  int slot = -1;

  // Line displaced by the retention insert
  bool displaced_valid = false;
  uint64_t displaced_line = 0;
  bool displaced_dirty = false;

  // Memory traffic
  int mem_reads = 0;
  int mem_writes = 0;

  std::string describe() const;
};

class ScModel {
 public:
  struct Way {
    bool valid = false;
    bool retained = false;
    bool dirty = false;
    uint64_t line = 0;
    int src_set = 0;
    int part = 0;
  };
  struct Slot {
    bool valid = false;
    int dest = 0;
    int count = 0;
  };

  ScModel();
  void clear();

  // Step on one accepted allocating access, performed alone
  ScPrediction access(uint64_t line, int part, bool write, bool full_line = false);
  // Register the minimum, maximum, thresholds and lowest sets, as a completed sweep does
  void sweep();

  bool is_source(int set) const;
  bool is_destination(int set) const;
  int find_home(uint64_t line) const;
  // Retained copy of the line in a destination of its home set: set and way, or -1
  int find_retained(uint64_t line, int* way, int* probes) const;

  // Configuration
  std::array<uint32_t, 8> masks;
  uint32_t locked = 0;
  bool plru = false;
  bool ret_en = false;
  bool probe_par = false;
  int limit = 4;
  int alpha = 13;

  // State
  std::array<std::array<Way, kScWays>, kScSets> ways;
  std::array<uint32_t, kScSets> repl{};
  std::array<int, kScSets> pressure{};
  std::array<std::array<Slot, kScSlots>, kScSets> sct;

  // Registered by the last sweep
  bool swept = false;
  int min_p = 0;
  int max_p = 0;
  int64_t hpt64 = 0;
  int64_t lpt64 = 0;
  std::array<int, 4> low{};

  // Counters since the last clear
  uint64_t hits = 0;
  uint64_t misses = 0;
  uint64_t ret_inserts = 0;
  uint64_t ret_hits = 0;

 private:
  void touch(int set, int way);
  void insert_state(int set, int way);
  int choose(int set, uint32_t candidates);
  void count_down(int src, int dest);
  bool decide(int set, int* dest, int* slot);
  int rrpv(int set, int way) const;
  void set_rrpv(int set, int way, int value);
};

// Line address (PA[39:6]) of a tag entry
inline uint64_t entry_line(uint32_t tag, int set) {
  return (static_cast<uint64_t>(tag) << 9) | static_cast<uint64_t>(set);
}

// What the end-of-test audit may assume, set by the test
struct EndCheckOptions {
  // No mask was narrowed while lines of its partition were cached
  bool masks_stable = true;
  // Fail when the backdoor is missing, as tests with retention on do
  bool audit_required = false;
  // Tag errors were injected and may still sit in the array
  bool tag_errors = false;
};

EndCheckOptions& end_check_options();

class Env;
// Invariants of the idle block through the backdoor; a missing backdoor is a fault
void audit_invariants(Env& env, const char* when);
