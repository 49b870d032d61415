// Transaction-level reference model of the architectural contract

#include "ref_model.h"

#include <algorithm>
#include <cstdio>
#include <limits>

#include "axi_util.h"

namespace {
constexpr uint64_t kPending = std::numeric_limits<uint64_t>::max();
// Cycles around a CAR exit in which an access may still see the window live
constexpr uint64_t kCarSkew = 16;
}

uint8_t RefModel::initial(uint64_t byte_addr) const {
  auto it = image_.find(line_of(byte_addr));
  if (it != image_.end()) return it->second[byte_addr & 63];
  return dram_init_byte(byte_addr);
}

// Write f lands after write e
bool RefModel::after(const Entry& f, const Entry& e) const {
  if (f.serial == e.serial) return false;
  if (f.ws > visible(e)) return true;
  if (std::find(f.before.begin(), f.before.end(), e.serial) != f.before.end()) return true;
  return f.port == e.port && f.id == e.id && f.serial > e.serial;
}

// A write visible before rs lands after e
bool RefModel::dominated(const std::vector<Entry>& hist, const Entry& e, uint64_t rs) const {
  for (const Entry& f : hist) {
    if (!f.final || f.dead || visible(f) >= rs) continue;
    if (after(f, e)) return true;
  }
  return false;
}

void RefModel::base_values(const std::vector<Entry>& hist, uint64_t rs, std::set<uint8_t>& out,
                           uint64_t byte_addr) const {
  bool any = false;
  for (const Entry& e : hist) {
    if (!e.final || e.dead || visible(e) >= rs) continue;
    any = true;
    if (!dominated(hist, e, rs)) out.insert(e.value);
  }
  if (!any) out.insert(initial(byte_addr));
}

std::set<uint8_t> RefModel::legal(uint64_t byte_addr, uint64_t rs, uint64_t re) const {
  std::set<uint8_t> values;
  auto it = bytes_.find(byte_addr);
  if (it == bytes_.end()) {
    values.insert(initial(byte_addr));
    return values;
  }
  base_values(it->second, rs, values, byte_addr);
  for (const Entry& e : it->second) {
    if (e.dead) continue;
    if (e.ws <= re && e.we >= rs && !dominated(it->second, e, rs)) values.insert(e.value);
  }
  return values;
}

// A read of [rs, re] returned got. When exactly one write can have supplied it, that write
// was visible by re, and every write finished before rs landed before it.
void RefModel::learn(uint64_t byte_addr, uint8_t got, uint64_t rs, uint64_t re) {
  auto it = bytes_.find(byte_addr);
  if (it == bytes_.end()) return;
  std::vector<Entry>& hist = it->second;
  bool any_base = false;
  std::set<uint64_t> sources;
  for (const Entry& e : hist) {
    if (e.dead) continue;
    const bool base = e.final && visible(e) < rs;
    any_base = any_base || base;
    const bool in_flight = e.ws <= re && e.we >= rs;
    if (!base && !in_flight) continue;
    if (dominated(hist, e, rs)) continue;
    if (e.value == got) sources.insert(e.serial);
  }
  if (sources.size() != 1) return;
  if (!any_base && initial(byte_addr) == got) return;
  const uint64_t serial = *sources.begin();
  Entry* source = nullptr;
  for (Entry& e : hist) {
    if (e.serial == serial && e.final) source = &e;
  }
  if (source == nullptr || source->value != got) return;
  if (re < source->seen) source->seen = re;
  for (const Entry& f : hist) {
    if (f.serial == serial || !f.final || f.dead || f.we >= rs) continue;
    if (std::find(source->before.begin(), source->before.end(), f.serial) ==
        source->before.end()) {
      source->before.push_back(f.serial);
    }
  }
}

std::set<uint8_t> RefModel::legal_now(uint64_t byte_addr, uint64_t now) const {
  return legal(byte_addr, now, now);
}

void RefModel::read_start(const AxiTxn& txn) { open_reads_.insert(txn.t_issue); }

void RefModel::write_start(const AxiTxn& txn) {
  const auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  std::map<uint64_t, size_t> last;
  std::vector<uint64_t>& list = write_bytes_[txn.serial];
  for (size_t n = 0; n < beats.size(); n++) {
    const uint64_t bus_base = beats[n].addr & ~static_cast<uint64_t>(kSubBytes - 1);
    for (int lane = beats[n].lower; lane <= beats[n].upper; lane++) {
      if (!((txn.wstrb[n] >> lane) & 1)) continue;
      const uint64_t byte_addr = bus_base + lane;
      std::vector<Entry>& hist = bytes_[byte_addr];
      hist.push_back(Entry{txn.wdata[n][lane], txn.t_issue, kPending, txn.port, txn.id, txn.serial,
                           false, false, kPending, {}});
      last[byte_addr] = hist.size() - 1;
      list.push_back(byte_addr);
      touched_.insert(line_of(byte_addr));
    }
  }
  for (auto& [byte_addr, index] : last) bytes_[byte_addr][index].final = true;
}

std::vector<std::string> RefModel::write_end(const AxiTxn& txn) {
  std::vector<std::string> faults;
  char buf[256];

  // Check the response
  int expect = txn.expect_resp;
  if (expect < 0) {
    const int refused = refusal(txn);
    if (refused == 1) expect = kRespSlverr;
    if (refused == 0) expect = kRespOkay;
  }
  if (expect >= 0 && txn.bresp != expect) {
    snprintf(buf, sizeof(buf),
             "write port %d id %d addr %010llx len %d: BRESP %d, expected %d (accepted %llu, "
             "last W %llu, done %llu)",
             txn.port, txn.id, static_cast<unsigned long long>(txn.addr), txn.len, txn.bresp,
             expect, static_cast<unsigned long long>(txn.t_accept),
             static_cast<unsigned long long>(txn.t_wlast),
             static_cast<unsigned long long>(txn.t_done));
    faults.push_back(buf);
  }

  // Retire the write's bytes; a refused write changes nothing
  auto it = write_bytes_.find(txn.serial);
  if (it == write_bytes_.end()) return faults;
  for (uint64_t byte_addr : it->second) {
    for (Entry& e : bytes_[byte_addr]) {
      if (e.serial != txn.serial) continue;
      e.we = txn.t_done;
      if (txn.bresp != kRespOkay) e.dead = true;
    }
  }
  std::set<uint64_t> unique(it->second.begin(), it->second.end());
  write_bytes_.erase(it);
  for (uint64_t byte_addr : unique) prune(byte_addr);
  return faults;
}

// Drop history that no read issued from now on can return
void RefModel::prune(uint64_t byte_addr) {
  auto it = bytes_.find(byte_addr);
  if (it == bytes_.end()) return;
  const uint64_t horizon = open_reads_.empty() ? kPending - 1 : *open_reads_.begin();
  std::vector<Entry>& hist = it->second;
  std::vector<Entry> kept;
  for (const Entry& e : hist) {
    if (e.we >= horizon) {
      kept.push_back(e);
      continue;
    }
    if (!e.final || e.dead) continue;
    bool dominated = false;
    for (const Entry& f : hist) {
      if (!f.final || f.dead || f.we >= horizon) continue;
      if (after(f, e)) {
        dominated = true;
        break;
      }
    }
    if (!dominated) kept.push_back(e);
  }
  hist.swap(kept);
}

std::vector<std::string> RefModel::read_end(const AxiTxn& txn) {
  std::vector<std::string> faults;
  char buf[512];
  auto open = open_reads_.find(txn.t_issue);
  if (open != open_reads_.end()) open_reads_.erase(open);

  const auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  const int refused = refusal(txn);
  std::map<uint64_t, int> line_resp;
  for (size_t n = 0; n < beats.size() && faults.size() < 8; n++) {
    const uint8_t resp = txn.rresp[n];
    const uint64_t bus_base = beats[n].addr & ~static_cast<uint64_t>(kSubBytes - 1);
    const uint64_t line = line_of(beats[n].addr);

    // Check the response code
    int expect = txn.expect_resp;
    if (n < txn.expect_beats.size()) expect = txn.expect_beats[n];
    if (expect < 0 && refused == 1) expect = kRespSlverr;
    bool error_allowed = expect == kRespSlverr || refused == 2;
    if (expect < 0 && line_error_in && line_error_in(line, txn.t_issue, txn.t_done)) {
      error_allowed = true;
    }
    if (expect < 0 && !error_allowed) expect = kRespOkay;
    if (expect >= 0 && resp != expect) {
      snprintf(buf, sizeof(buf),
               "read port %d id %d addr %010llx beat %zu: RRESP %d, expected %d (accepted %llu)",
               txn.port, txn.id, static_cast<unsigned long long>(txn.addr), n, resp, expect,
               static_cast<unsigned long long>(txn.t_accept));
      faults.push_back(buf);
      continue;
    }
    if (expect < 0 && resp != kRespOkay && resp != kRespSlverr) {
      snprintf(buf, sizeof(buf), "read port %d addr %010llx beat %zu: RRESP %d",
               txn.port, static_cast<unsigned long long>(txn.addr), n, resp);
      faults.push_back(buf);
      continue;
    }
    auto seen = line_resp.find(line);
    if (seen != line_resp.end() && seen->second != resp && refused != 2 &&
        txn.expect_beats.empty()) {
      snprintf(buf, sizeof(buf), "read port %d addr %010llx beat %zu: line %09llx mixes responses",
               txn.port, static_cast<unsigned long long>(txn.addr), n,
               static_cast<unsigned long long>(line));
      faults.push_back(buf);
    }
    line_resp[line] = resp;

    // Check that refused bursts return zero data
    if (resp != kRespOkay) {
      if (refused == 1) {
        for (int lane = 0; lane < kSubBytes; lane++) {
          if (txn.rdata[n][lane] != 0) {
            snprintf(buf, sizeof(buf), "read port %d addr %010llx beat %zu: SLVERR data not zero",
                     txn.port, static_cast<unsigned long long>(txn.addr), n);
            faults.push_back(buf);
            break;
          }
        }
      }
      continue;
    }

    // Check data byte by byte against the legal values
    for (int lane = beats[n].lower; lane <= beats[n].upper; lane++) {
      const uint64_t byte_addr = bus_base + lane;
      const std::set<uint8_t> values = legal(byte_addr, txn.t_issue, txn.t_done);
      const uint8_t got = txn.rdata[n][lane];
      bytes_checked++;
      if (values.count(got)) {
        learn(byte_addr, got, txn.t_issue, txn.t_done);
        continue;
      }
      if (alternative(byte_addr, got, txn.t_issue, txn.t_done)) continue;
      std::string expect_text;
      for (uint8_t v : values) {
        snprintf(buf, sizeof(buf), "%s%02x", expect_text.empty() ? "" : "|", v);
        expect_text += buf;
      }
      snprintf(buf, sizeof(buf),
               "read port %d id %d addr %010llx len %d size %d burst %d: byte %010llx is %02x, "
               "expected %s (issued %llu, done %llu)",
               txn.port, txn.id, static_cast<unsigned long long>(txn.addr), txn.len, txn.size,
               txn.burst, static_cast<unsigned long long>(byte_addr), got, expect_text.c_str(),
               static_cast<unsigned long long>(txn.t_issue),
               static_cast<unsigned long long>(txn.t_done));
      faults.push_back(buf);
      if (faults.size() >= 8) break;
    }
  }
  return faults;
}

void RefModel::resync(const std::unordered_map<uint64_t, LineData>& image) {
  bytes_.clear();
  write_bytes_.clear();
  open_reads_.clear();
  alternatives_.clear();
  car_.clear();
  image_ = image;
}

void RefModel::set_line(uint64_t line, const LineData& data) {
  for (int i = 0; i < kLineBytes; i++) bytes_.erase(line * kLineBytes + i);
  alternatives_.erase(line);
  image_[line] = data;
  touched_.insert(line);
}

void RefModel::allow_alternative(uint64_t line, uint64_t from, uint64_t to,
                                 const LineData& data) {
  alternatives_[line].push_back(Alternative{from, to, data});
}

bool RefModel::alternative(uint64_t byte_addr, uint8_t got, uint64_t rs, uint64_t re) const {
  auto it = alternatives_.find(line_of(byte_addr));
  if (it == alternatives_.end()) return false;
  for (const Alternative& a : it->second) {
    if (a.from <= re && a.to >= rs && a.data[byte_addr & 63] == got) return true;
  }
  return false;
}

void RefModel::car_live(uint64_t base, uint64_t size, uint64_t from) {
  car_.push_back(CarWindow{base, size, from, kPending, false});
}

void RefModel::car_end(uint64_t to, bool exact) {
  if (car_.empty() || car_.back().to != kPending) return;
  car_.back().to = to;
  car_.back().exact = exact;
}

int RefModel::inside_car(const AxiTxn& txn, uint64_t c) const {
  const auto beats = burst_beats(txn.addr, txn.len, txn.size, txn.burst);
  uint64_t low = kPending;
  uint64_t high = 0;
  for (const BeatLanes& b : beats) {
    low = std::min(low, line_of(b.addr));
    high = std::max(high, line_of(b.addr));
  }
  for (const CarWindow& w : car_) {
    if (c < w.from) continue;
    if (w.exact && c >= w.to) continue;
    if (w.to != kPending && c > w.to + kCarSkew) continue;
    const uint64_t first = w.base / kLineBytes;
    const uint64_t last = (w.base + w.size) / kLineBytes - 1;
    if (high < first || low > last) continue;
    if (low < first || high > last) return 2;
    if (w.to != kPending && !w.exact && c + kCarSkew >= w.to) return 2;
    return 1;
  }
  return 0;
}

int RefModel::refusal(const AxiTxn& txn) const {
  const int ready = mem_ready_at ? mem_ready_at(txn.t_accept) : 1;
  if (ready == 1) return 0;
  const int inside = inside_car(txn, txn.t_accept);
  if (inside == 1) return 0;
  if (ready == 0 && inside == 0) return 1;
  return 2;
}
