// Read-hit latency against the response crossbar

#include <algorithm>
#include <cstdio>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kSlicesLog2 = 2;
constexpr int kSlices = 1 << kSlicesLog2;
constexpr uint64_t kHitLimit = 16;
constexpr int kIdleCycles = 40;
// Cycles from planning a shot to the handshakes it aims at
constexpr uint64_t kLead = 8;
constexpr uint64_t kPageLines = 4096 / kLineBytes;
constexpr uint8_t kHitId = 1;
constexpr uint8_t kOtherId = 2;

// Traffic around the measured hit
enum Group { kAlone, kSamePort, kOtherPort, kOtherPortSameSlice, kGroups };
const char* const kGroupNames[] = {
    "alone",
    "with another slice's read on the same port, accepted 1 to 4 cycles earlier",
    "with another slice's read on another port, accepted 3 cycles earlier to 3 later",
    "with a read of the same slice on another port, accepted 3 cycles earlier to 3 later",
};

// One other read around the hit
struct Other {
  int port = 0;
  uint64_t line = 0;
  bool narrow = false;
  int offset = 0;
};

struct Tally {
  int shots = 0;
  int over = 0;
  int unloaded = 0;
  uint64_t worst = 0;
  int64_t worst_added = 0;
};

// Lines a burst of the kind touches, from `line` on
std::vector<uint64_t> kind_lines(const BurstKind& kind, uint64_t line) {
  std::set<uint64_t> lines;
  const uint64_t start = line * kLineBytes + kind.offset;
  for (const BeatLanes& beat : burst_beats(start, kind.len, kind.size, kind.burst)) {
    lines.insert(line_of(beat.addr));
  }
  return {lines.begin(), lines.end()};
}

class Probe {
 public:
  Probe(Env& env, int port) : env_(env), port_(port) {}

  // Place and warm the hit lines of every kind and two lines of every slice
  bool place() {
    const uint64_t area = 0x1000000ULL + (env_.seed << 20);
    const std::vector<BurstKind>& kinds = hit_kinds();
    std::vector<uint64_t> warm_lines;
    for (size_t k = 0; k < kinds.size(); k++) {
      const uint64_t line = area / kLineBytes + kPageLines * k + 5 + 3 * k;
      const std::vector<uint64_t> touched = kind_lines(kinds[k], line);
      if (touched.front() / kPageLines != touched.back() / kPageLines) {
        env_.fault(std::string(kinds[k].name) + " crosses a page: the test lost its aim");
        return false;
      }
      hit_lines_.push_back(line);
      warm_lines.insert(warm_lines.end(), touched.begin(), touched.end());
    }
    for (int slice = 0; slice < kSlices; slice++) {
      const int set = 300 + 7 * slice;
      other_lines_.push_back(line_in(kSlicesLog2, slice, set, 0x200 + env_.seed));
      warm_lines.push_back(other_lines_.back());
    }
    for (uint64_t line : warm_lines) {
      TxnPtr t = env_.read(port_, line * kLineBytes, 3, 4, kBurstIncr);
      t->expect_resp = kRespOkay;
    }
    if (!env_.drain()) return false;
    reads_after_warm_ = env_.ddr.reads;
    env_.note("%zu lines warmed through port %d", warm_lines.size(), port_);
    return true;
  }

  // Every shot of one kind
  void kind_round(size_t k) {
    const uint64_t line = hit_lines_[k];
    const int home = slice_of(line, kSlicesLog2);

    // Alone, after a read of each slice on the port
    uint64_t alone = 0;
    for (int prime = 0; prime < kSlices && !env_.hung; prime++) {
      TxnPtr t = env_.read(port_, other_lines_[prime] * kLineBytes, 3, 4, kBurstIncr, kOtherId);
      t->expect_resp = kRespOkay;
      if (!env_.wait_done(t)) return;
      alone = std::max(alone, shot(kAlone, k, nullptr, 0));
    }
    alone_[k] = alone;

    for (int step = 1; step < kSlices && !env_.hung; step++) {
      const int slice = (home + step) % kSlices;

      // Same port, the other read first
      for (int narrow = 0; narrow < 2; narrow++) {
        for (int offset = -1; offset >= -4; offset--) {
          Other o{port_, other_lines_[slice], narrow != 0, offset};
          shot(kSamePort, k, &o, alone);
        }
      }

      // Another port, either side of the hit's handshake
      const int other_port = (port_ + 1 + (step + static_cast<int>(k)) % 4) % kNumPorts;
      for (int offset = -3; offset <= 3; offset++) {
        Other o{other_port, other_lines_[slice], false, offset};
        shot(kOtherPort, k, &o, alone);
      }
    }

    // Another port, the hit's own slice
    const int other_port = (port_ + 1 + static_cast<int>(k) % 4) % kNumPorts;
    for (int offset = -3; offset <= 3; offset++) {
      Other o{other_port, other_lines_[home], false, offset};
      shot(kOtherPortSameSlice, k, &o, alone);
    }
  }

  void report() {
    for (size_t k = 0; k < hit_kinds().size(); k++) {
      env_.note("port %d, %s alone: %llu cycles", port_, hit_kinds()[k].name,
                static_cast<unsigned long long>(alone_[k]));
    }
    for (int g = 0; g < kGroups; g++) {
      const Tally& t = tally_[g];
      printf("MEASURE port %d, read hits %s: worst %llu cycles, %d of %d over %llu (%d of them "
             "unloaded), at most %lld cycles more than alone\n",
             port_, kGroupNames[g], static_cast<unsigned long long>(t.worst), t.over, t.shots,
             static_cast<unsigned long long>(kHitLimit), t.unloaded,
             static_cast<long long>(t.worst_added));
    }
    if (env_.ddr.reads != reads_after_warm_) {
      env_.fault(std::to_string(env_.ddr.reads - reads_after_warm_) +
                 " memory reads after the warm-up: the reads were not all hits");
    }
  }

 private:
  // One hit with at most one other read, after idle cycles; returns the hit's latency
  uint64_t shot(Group group, size_t k, const Other* other, uint64_t alone) {
    const BurstKind& kind = hit_kinds()[k];
    if (env_.hung) return 0;
    env_.run(kIdleCycles);
    const uint64_t zero = env_.cycle + kLead;
    const uint64_t addr = hit_lines_[k] * kLineBytes + kind.offset;

    // Queue the other read first when it goes ahead on the same port
    TxnPtr hit;
    TxnPtr next;
    auto queue_hit = [&] {
      hit = env_.read(port_, addr, kind.len, kind.size, kind.burst, kHitId);
      hit->expect_resp = kRespOkay;
      env_.port[port_]->hold(hit, zero);
    };
    auto queue_other = [&] {
      const uint64_t other_addr = other->line * kLineBytes + (other->narrow ? 8 : 0);
      next = other->narrow ? env_.read(other->port, other_addr, 0, 0, kBurstIncr, kOtherId)
                           : env_.read(other->port, other_addr, 3, 4, kBurstIncr, kOtherId);
      next->expect_resp = kRespOkay;
      const int64_t at = static_cast<int64_t>(zero) + other->offset;
      env_.port[other->port]->hold(next, static_cast<uint64_t>(at));
    };
    if (other && other->port == port_ && other->offset < 0) {
      queue_other();
      queue_hit();
    } else {
      queue_hit();
      if (other) queue_other();
    }
    if (!env_.wait_done(hit) || (next && !env_.wait_done(next))) return 0;
    if (!env_.drain()) return 0;

    // Handshakes where they were aimed
    const int64_t hit_at = static_cast<int64_t>(hit->t_accept) - static_cast<int64_t>(zero);
    const int64_t other_at =
        next ? static_cast<int64_t>(next->t_accept) - static_cast<int64_t>(zero) : 0;
    if (hit_at != 0 || (other && other_at != other->offset)) {
      env_.fault("port " + std::to_string(port_) + ", " + kind.name + ": AR accepted in cycle " +
                 std::to_string(hit_at) + ", the other read in cycle " + std::to_string(other_at) +
                 ": the test lost its aim");
      return 0;
    }

    // Unloaded: no other burst open from the hit's handshake to its first R beat
    const uint64_t latency = hit->t_first - hit->t_accept;
    const bool unloaded =
        !next || next->t_done < hit->t_accept || next->t_accept > hit->t_first;
    Tally& t = tally_[group];
    t.shots++;
    t.worst = std::max(t.worst, latency);
    if (group != kAlone) {
      t.worst_added = std::max(t.worst_added, static_cast<int64_t>(latency) -
                                                  static_cast<int64_t>(alone));
    }
    if (latency <= kHitLimit) return latency;

    t.over++;
    t.unloaded += unloaded ? 1 : 0;
    char buf[400];
    if (next) {
      snprintf(buf, sizeof(buf),
               "port %d, %s at %010llx (slice %d) %s: %llu cycles, AR in cycle %llu, first R beat "
               "in %llu; the %s read of %010llx (slice %d) on port %d accepted in cycle %lld, "
               "first R beat %llu, last %llu",
               port_, kind.name, static_cast<unsigned long long>(addr),
               slice_of(hit_lines_[k], kSlicesLog2), unloaded ? "unloaded" : "loaded",
               static_cast<unsigned long long>(latency),
               static_cast<unsigned long long>(hit->t_accept),
               static_cast<unsigned long long>(hit->t_first), other->narrow ? "one-byte" : "line",
               static_cast<unsigned long long>(next->addr), slice_of(other->line, kSlicesLog2),
               other->port, static_cast<long long>(other_at),
               static_cast<unsigned long long>(next->t_first - hit->t_accept),
               static_cast<unsigned long long>(next->t_done - hit->t_accept));
    } else {
      snprintf(buf, sizeof(buf),
               "port %d, %s at %010llx (slice %d) alone: %llu cycles, AR in cycle %llu, first R "
               "beat in %llu",
               port_, kind.name, static_cast<unsigned long long>(addr),
               slice_of(hit_lines_[k], kSlicesLog2), static_cast<unsigned long long>(latency),
               static_cast<unsigned long long>(hit->t_accept),
               static_cast<unsigned long long>(hit->t_first));
    }
    env_.note("%s", buf);

    // Only a hit with nothing else open must meet the limit
    if (unloaded) {
      env_.fault(std::string("unloaded read hit over ") + std::to_string(kHitLimit) +
                 " cycles: " + buf);
    }
    return latency;
  }

  Env& env_;
  int port_;
  std::vector<uint64_t> hit_lines_;
  std::vector<uint64_t> other_lines_;
  std::map<size_t, uint64_t> alone_;
  Tally tally_[kGroups];
  uint64_t reads_after_warm_ = 0;
};

// Read hits of every burst kind on one port (seeds 1 to 5 take ports 0 to 4), four slices:
// alone after a read of each slice, then with one other read of another slice on the same port
// or on another port, aimed so that its line halves reach the response crossbar around the
// hit's own. The limit applies to a hit with no other burst open from its AR handshake to its
// first R beat; the others are measured.
void test_probe_hit_xbar(Env& env) {
  const int port = static_cast<int>((env.seed - 1) % kNumPorts);
  if (!bring_up(env, true, kSlicesLog2)) return;
  Probe probe(env, port);
  if (!probe.place()) return;
  for (size_t k = 0; k < hit_kinds().size() && !env.hung; k++) {
    env.note("port %d: %s", port, hit_kinds()[k].name);
    probe.kind_round(k);
  }
  if (env.hung) return;
  probe.report();
}

}  // namespace

TestRegistrar reg_probe_hit_xbar("probe_hit_xbar", test_probe_hit_xbar);
