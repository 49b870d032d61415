// One-slice state model of set cooperation

#include "sc_model.h"

#include <algorithm>
#include <cstdio>

bool backdoor_present() { return audit_available != nullptr && audit_available(); }

const char* outcome_name(ScOutcome outcome) {
  switch (outcome) {
    case ScOutcome::kHomeHit:
      return "home hit";
    case ScOutcome::kSecondaryHit:
      return "secondary hit";
    default:
      return "miss";
  }
}

std::string ScPrediction::describe() const {
  char buf[320];
  int n = snprintf(buf, sizeof(buf), "%s in set %d way %d", outcome_name(outcome), set, way);
  if (outcome == ScOutcome::kSecondaryHit) {
    n += snprintf(buf + n, sizeof(buf) - n, " (destination %d after %d probes)", hit_dest, probes);
  }
  if (victim_valid) {
    n += snprintf(buf + n, sizeof(buf) - n, ", victim %09llx%s%s %s",
                  static_cast<unsigned long long>(victim_line), victim_dirty ? " dirty" : "",
                  victim_was_retained ? " retained" : "",
                  retained ? "kept" : "evicted");
    if (retained) {
      n += snprintf(buf + n, sizeof(buf) - n, " in set %d way %d (slot %d)", dest, dest_way, slot);
    }
  }
  if (displaced_valid) {
    snprintf(buf + n, sizeof(buf) - n, ", displacing %09llx%s",
             static_cast<unsigned long long>(displaced_line), displaced_dirty ? " dirty" : "");
  }
  return buf;
}

ScModel::ScModel() { clear(); }

void ScModel::clear() {
  masks.fill(0xFFFF);
  for (auto& set : ways) set.fill(Way{});
  for (auto& row : sct) row.fill(Slot{});
  repl.fill(0);
  pressure.fill(0);
  swept = false;
  hits = misses = ret_inserts = ret_hits = 0;
}

int ScModel::rrpv(int set, int way) const {
  return static_cast<int>((repl[set] >> (2 * way)) & 3);
}

void ScModel::set_rrpv(int set, int way, int value) {
  repl[set] = (repl[set] & ~(3u << (2 * way))) | (static_cast<uint32_t>(value) << (2 * way));
}

// Point the PLRU path away from the way, or give it SRRIP value 0
void ScModel::touch(int set, int way) {
  if (!plru) {
    set_rrpv(set, way, 0);
    return;
  }
  int node = 0;
  int lo = 0;
  int hi = kScWays;
  while (hi - lo > 1) {
    const int mid = (lo + hi) / 2;
    if (way < mid) {
      repl[set] |= 1u << node;
      node = 2 * node + 1;
      hi = mid;
    } else {
      repl[set] &= ~(1u << node);
      node = 2 * node + 2;
      lo = mid;
    }
  }
}

void ScModel::insert_state(int set, int way) {
  if (plru) {
    touch(set, way);
  } else {
    set_rrpv(set, way, 2);
  }
}

int ScModel::choose(int set, uint32_t candidates) {
  candidates &= 0xFFFF;
  if (candidates == 0) return -1;
  for (int w = 0; w < kScWays; w++) {
    if (((candidates >> w) & 1) && !ways[set][w].valid) return w;
  }

  // Walk the tree, turning wherever the pointed half holds no candidate
  if (plru) {
    auto any = [candidates](int from, int to) {
      for (int w = from; w < to; w++) {
        if ((candidates >> w) & 1) return true;
      }
      return false;
    };
    int node = 0;
    int lo = 0;
    int hi = kScWays;
    while (hi - lo > 1) {
      const int mid = (lo + hi) / 2;
      bool lower = ((repl[set] >> node) & 1) == 0;
      if (lower && !any(lo, mid)) lower = false;
      if (!lower && !any(mid, hi)) lower = true;
      if (lower) {
        node = 2 * node + 1;
        hi = mid;
      } else {
        node = 2 * node + 2;
        lo = mid;
      }
    }
    return lo;
  }

  // Age every candidate so that the highest reaches 3
  int top = 0;
  for (int w = 0; w < kScWays; w++) {
    if ((candidates >> w) & 1) top = std::max(top, rrpv(set, w));
  }
  if (top < 3) {
    for (int w = 0; w < kScWays; w++) {
      if ((candidates >> w) & 1) set_rrpv(set, w, rrpv(set, w) + 3 - top);
    }
  }
  for (int w = 0; w < kScWays; w++) {
    if (((candidates >> w) & 1) && rrpv(set, w) == 3) return w;
  }
  return -1;
}

void ScModel::sweep() {
  min_p = *std::min_element(pressure.begin(), pressure.end());
  max_p = *std::max_element(pressure.begin(), pressure.end());
  hpt64 = 64LL * max_p - static_cast<int64_t>(alpha) * (max_p - min_p);
  lpt64 = 64LL * min_p + static_cast<int64_t>(alpha) * (max_p - min_p);
  std::vector<std::pair<int, int>> order;
  for (int s = 0; s < kScSets; s++) order.emplace_back(pressure[s], s);
  std::partial_sort(order.begin(), order.begin() + 4, order.end());
  for (int i = 0; i < 4; i++) low[i] = order[i].second;
  swept = true;
}

bool ScModel::is_source(int set) const { return swept && 64LL * pressure[set] > hpt64; }

bool ScModel::is_destination(int set) const { return swept && 64LL * pressure[set] < lpt64; }

int ScModel::find_home(uint64_t line) const {
  const int set = static_cast<int>(line & (kScSets - 1));
  for (int w = 0; w < kScWays; w++) {
    const Way& e = ways[set][w];
    if (e.valid && !e.retained && e.line == line) return w;
  }
  return -1;
}

int ScModel::find_retained(uint64_t line, int* way, int* probes) const {
  const int set = static_cast<int>(line & (kScSets - 1));
  int done = 0;
  for (const Slot& slot : sct[set]) {
    if (!slot.valid) continue;
    done++;
    for (int w = 0; w < kScWays; w++) {
      const Way& e = ways[slot.dest][w];
      if (e.valid && e.retained && e.src_set == set && e.line == line) {
        if (way) *way = w;
        if (probes) *probes = done;
        return slot.dest;
      }
    }
  }
  if (probes) *probes = done;
  return -1;
}

// Return one line's count to its source's pointer, freeing the pointer at zero
void ScModel::count_down(int src, int dest) {
  for (Slot& slot : sct[src]) {
    if (!slot.valid || slot.dest != dest) continue;
    slot.count--;
    if (slot.count <= 0) slot = Slot{};
    return;
  }
}

// Steps 2 and 3 of the retention decision: the pointer slot and destination to use
bool ScModel::decide(int set, int* dest, int* slot) {
  int best = -1;
  for (int j = 0; j < limit; j++) {
    const Slot& e = sct[set][j];
    if (!e.valid) continue;
    if (best < 0 || pressure[e.dest] < pressure[sct[set][best].dest]) best = j;
  }
  if (best >= 0 && is_destination(sct[set][best].dest)) {
    *slot = best;
    *dest = sct[set][best].dest;
    return true;
  }
  int free_slot = -1;
  for (int j = 0; j < limit && free_slot < 0; j++) {
    if (!sct[set][j].valid) free_slot = j;
  }
  if (free_slot < 0) return false;
  for (int candidate : low) {
    if (candidate == set || !is_destination(candidate)) continue;
    bool taken = false;
    for (const Slot& e : sct[set]) taken = taken || (e.valid && e.dest == candidate);
    if (taken) continue;
    sct[set][free_slot] = Slot{true, candidate, 0};
    *slot = free_slot;
    *dest = candidate;
    return true;
  }
  return false;
}

ScPrediction ScModel::access(uint64_t line, int part, bool write, bool full_line) {
  ScPrediction out;
  const int set = static_cast<int>(line & (kScSets - 1));
  out.set = set;

  // Registered values of the sweep that ran while the slice was idle
  sweep();

  // Home hit
  const int home = find_home(line);
  if (home >= 0) {
    out.outcome = ScOutcome::kHomeHit;
    out.way = home;
    touch(set, home);
    if (write) ways[set][home].dirty = true;
    pressure[set] = std::max(0, pressure[set] - 1);
    hits++;
    return out;
  }
  pressure[set] = std::min(15, pressure[set] + 1);
  misses++;

  // Secondary hit, served in place
  int dest_way = -1;
  const int dest = find_retained(line, &dest_way, &out.probes);
  if (dest >= 0) {
    out.outcome = ScOutcome::kSecondaryHit;
    out.hit_dest = dest;
    out.way = dest_way;
    touch(dest, dest_way);
    if (write) ways[dest][dest_way].dirty = true;
    ret_hits++;
    return out;
  }

  // Miss: the select pass runs after the fill, by which time a sweep has seen this miss
  out.outcome = ScOutcome::kMiss;
  out.mem_reads = full_line ? 0 : 1;
  if (!full_line) sweep();
  const int way = choose(set, masks[part] & ~locked);
  out.way = way;
  if (way < 0) {
    // No-allocate path: a dirty (written) line goes straight to memory
    if (write) out.mem_writes++;
    return out;
  }
  Way victim = ways[set][way];
  if (victim.valid) {
    out.victim_valid = true;
    out.victim_line = victim.line;
    out.victim_dirty = victim.dirty;
    out.victim_was_retained = victim.retained;
    if (victim.retained) count_down(victim.src_set, set);
    int slot = -1;
    int to = -1;
    if (ret_en && !victim.retained && is_source(set) && decide(set, &to, &slot)) {
      const int into = choose(to, masks[victim.part] & ~locked);
      if (into >= 0) {
        sct[set][slot].count++;
        out.retained = true;
        out.dest = to;
        out.dest_way = into;
        out.slot = slot;
        const Way gone = ways[to][into];
        if (gone.valid) {
          out.displaced_valid = true;
          out.displaced_line = gone.line;
          out.displaced_dirty = gone.dirty;
          if (gone.dirty) out.mem_writes++;
          if (gone.retained) count_down(gone.src_set, to);
        }
        Way kept = victim;
        kept.retained = true;
        kept.src_set = set;
        ways[to][into] = kept;
        insert_state(to, into);
        ret_inserts++;
      } else if (sct[set][slot].count == 0) {
        sct[set][slot] = Slot{};
      }
    }
    if (!out.retained && victim.dirty) out.mem_writes++;
  }
  ways[set][way] = Way{true, false, write, line, set, part};
  insert_state(set, way);
  return out;
}
