// DDR controller model behind the manager port

#include "ddr_model.h"

#include <cstdio>
#include <limits>

#include "axi_util.h"

namespace {
constexpr uint64_t kOpen = std::numeric_limits<uint64_t>::max();
constexpr int kMaxReads = 128;
// Cycles of low memory-ready after which no new transfer may start
constexpr int kReadyDelay = 4;
}  // namespace

DdrModel::DdrModel(uint64_t seed) : rng_(seed) {}

void DdrModel::fault(uint64_t cycle, const std::string& text) {
  char buf[64];
  snprintf(buf, sizeof(buf), "cycle %llu manager: ", static_cast<unsigned long long>(cycle));
  if (faults.size() < 20) faults.push_back(buf + text);
}

LineData DdrModel::read_line(uint64_t line) const {
  auto it = mem_.find(line);
  if (it != mem_.end()) return it->second;
  LineData data;
  for (int i = 0; i < kLineBytes; i++) data[i] = dram_init_byte(line * kLineBytes + i);
  return data;
}

void DdrModel::write_line(uint64_t line, const LineData& data) { mem_[line] = data; }

void DdrModel::set_error(uint64_t line, bool on, uint64_t cycle, int beats) {
  error_beats_[line] = beats;
  auto& spans = errors_[line];
  if (on) {
    if (spans.empty() || spans.back().second != kOpen) spans.emplace_back(cycle, kOpen);
  } else if (!spans.empty() && spans.back().second == kOpen) {
    spans.back().second = cycle;
  }
}

bool DdrModel::error_in(uint64_t line, uint64_t from, uint64_t to) const {
  auto it = errors_.find(line);
  if (it == errors_.end()) return false;
  for (const auto& [on, off] : it->second) {
    if (on <= to && off >= from) return true;
  }
  return false;
}

bool DdrModel::line_writing(uint64_t line) const {
  for (const Write& w : writes_) {
    if (w.line == line) return true;
  }
  return false;
}

bool DdrModel::idle() const { return reads_.empty() && writes_.empty() && early_w_.empty(); }

uint64_t DdrModel::oldest_open(uint64_t now) const {
  uint64_t oldest = now;
  for (const Read& r : reads_) oldest = std::min(oldest, r.t_accept);
  for (const Write& w : writes_) oldest = std::min(oldest, w.t_accept);
  return oldest;
}

void DdrModel::drive(MgrPins& pins, bool mem_ready, uint64_t cycle) {
  std::uniform_int_distribution<int> percent(0, 99);
  mem_ready_ = mem_ready;
  low_cycles_ = mem_ready ? 0 : low_cycles_ + 1;

  ar_ready_ = percent(rng_) >= knobs.ar_stall;
  aw_ready_ = percent(rng_) >= knobs.aw_stall;
  w_ready_ = !w_order_.empty() && percent(rng_) >= knobs.w_stall;
  if (knobs.aw_after_w) {
    aw_ready_ = aw_ready_ && !early_w_.empty() && early_w_.front().beats == 2;
    w_ready_ = percent(rng_) >= knobs.w_stall;
  }
  pins.arready = ar_ready_;
  pins.awready = aw_ready_;
  pins.wready = w_ready_;

  // Pick read data: keep a stalled beat, finish a started burst unless interleaving
  const bool r_held = have_last_ && last_.rvalid && !last_.rready;
  if (!r_held) {
    current_read_ = -1;
    std::vector<int> eligible;
    std::set<uint8_t> seen_ids;
    for (size_t i = 0; i < reads_.size(); i++) {
      const Read& r = reads_[i];
      if (seen_ids.count(r.id)) continue;
      seen_ids.insert(r.id);
      if (r.ready_at > cycle) continue;
      if (r.beat == 1 && !knobs.interleave) {
        eligible.assign(1, static_cast<int>(i));
        break;
      }
      eligible.push_back(static_cast<int>(i));
    }
    if (!eligible.empty()) {
      std::uniform_int_distribution<size_t> pick(0, eligible.size() - 1);
      current_read_ = eligible[pick(rng_)];
    }
  }
  pins.rvalid = current_read_ >= 0;
  if (current_read_ >= 0) {
    const Read& r = reads_[current_read_];
    pins.rid = r.id;
    for (int i = 0; i < kMgrBytes; i++) pins.rdata[i] = r.data[r.beat * kMgrBytes + i];
    pins.rresp = (r.err && ((r.err_beats >> r.beat) & 1)) ? kRespSlverr : kRespOkay;
    pins.rlast = r.beat == 1;
  }

  // Answer writes, oldest per ID, IDs in any order
  const bool b_held = have_last_ && last_.bvalid && !last_.bready;
  if (!b_held) {
    current_b_ = -1;
    std::vector<int> eligible;
    std::set<uint8_t> seen_ids;
    for (size_t i = 0; i < writes_.size(); i++) {
      const Write& w = writes_[i];
      if (seen_ids.count(w.id)) continue;
      seen_ids.insert(w.id);
      if (w.beats < 2 || w.ready_at > cycle) continue;
      eligible.push_back(static_cast<int>(i));
    }
    if (!eligible.empty()) {
      std::uniform_int_distribution<size_t> pick(0, eligible.size() - 1);
      current_b_ = eligible[pick(rng_)];
    }
  }
  pins.bvalid = current_b_ >= 0;
  if (current_b_ >= 0) {
    pins.bid = writes_[current_b_].id;
    pins.bresp = write_errors_.count(writes_[current_b_].line) ? kRespSlverr : kRespOkay;
  }
}

void DdrModel::sample(const MgrPins& pins, uint64_t cycle) {
  char buf[256];
  std::uniform_int_distribution<int> latency(knobs.lat_min, knobs.lat_max);

  // Check stability and the memory-ready rule
  const bool ar_new = pins.arvalid && !(have_last_ && last_.arvalid && !last_.arready);
  const bool aw_new = pins.awvalid && !(have_last_ && last_.awvalid && !last_.awready);
  const bool w_new = pins.wvalid && !(have_last_ && last_.wvalid && !last_.wready);
  if (have_last_ && last_.arvalid && !last_.arready &&
      (!pins.arvalid || pins.arid != last_.arid || pins.araddr != last_.araddr)) {
    fault(cycle, "AR changed or dropped before ready");
  }
  if (have_last_ && last_.awvalid && !last_.awready &&
      (!pins.awvalid || pins.awid != last_.awid || pins.awaddr != last_.awaddr)) {
    fault(cycle, "AW changed or dropped before ready");
  }
  if (have_last_ && last_.wvalid && !last_.wready &&
      (!pins.wvalid || pins.wdata != last_.wdata || pins.wstrb != last_.wstrb)) {
    fault(cycle, "W changed or dropped before ready");
  }
  if (low_cycles_ >= kReadyDelay && (ar_new || aw_new || w_new)) {
    fault(cycle, "AR, AW or W issued while memory-ready is low");
  }
  if (pins.rvalid && !pins.rready) fault(cycle, "RREADY low with R valid");

  // Check the ordering rules when a transfer is first offered: no read and no second write
  // of a line while a write of it awaits B. A read offered before the write's AW was taken
  // is ordered ahead of it, so its acceptance is not checked.
  if (ar_new && line_writing(pins.araddr >> 6)) {
    snprintf(buf, sizeof(buf), "AR of line %09llx offered while its write awaits B",
             static_cast<unsigned long long>(pins.araddr >> 6));
    fault(cycle, buf);
  }
  if (aw_new && line_writing(pins.awaddr >> 6)) {
    snprintf(buf, sizeof(buf), "AW of line %09llx offered while another write of it awaits B",
             static_cast<unsigned long long>(pins.awaddr >> 6));
    fault(cycle, buf);
  }
  last_ = pins;
  have_last_ = true;

  // Accept a read
  if (pins.arvalid && pins.arready) {
    const uint64_t line = pins.araddr >> 6;
    if (pins.arlen != 1 || pins.arsize != 5 || pins.arburst != kBurstIncr ||
        (pins.araddr & 63) != 0) {
      snprintf(buf, sizeof(buf), "AR addr %010llx len %d size %d burst %d is not one line",
               static_cast<unsigned long long>(pins.araddr), pins.arlen, pins.arsize,
               pins.arburst);
      fault(cycle, buf);
    }
    for (const Read& r : reads_) {
      if (r.id == pins.arid) {
        snprintf(buf, sizeof(buf), "ARID %02x reused while outstanding", pins.arid);
        fault(cycle, buf);
        break;
      }
    }
    if (reads_.size() >= kMaxReads) fault(cycle, "more than 128 reads outstanding");
    Read r;
    r.line = line;
    r.id = pins.arid;
    r.t_accept = cycle;
    r.ready_at = cycle + latency(rng_);
    r.data = read_line(line);
    r.err = error_in(line, cycle, cycle);
    r.err_beats = r.err ? error_beats_[line] : 0;
    r.beat = 0;
    reads_.push_back(r);
    reads++;
    if (log_events) events.push_back({cycle, line, 'R'});
    line_reads[line]++;
    if (reads_.size() > max_reads_open) max_reads_open = reads_.size();
    uint64_t same_slice = 0;
    for (const Read& open : reads_) same_slice += (open.id >> 5) == (pins.arid >> 5);
    uint64_t& slice_max = max_slice_reads[(pins.arid >> 5) & 3];
    if (same_slice > slice_max) slice_max = same_slice;
  }

  // Accept a write
  if (pins.awvalid && pins.awready) {
    const uint64_t line = pins.awaddr >> 6;
    if (pins.awlen != 1 || pins.awsize != 5 || pins.awburst != kBurstIncr ||
        (pins.awaddr & 63) != 0) {
      snprintf(buf, sizeof(buf), "AW addr %010llx len %d size %d burst %d is not one line",
               static_cast<unsigned long long>(pins.awaddr), pins.awlen, pins.awsize,
               pins.awburst);
      fault(cycle, buf);
    }
    if (pins.awuser && !poison_ok.count(line)) {
      snprintf(buf, sizeof(buf), "AWUSER poison set on line %09llx with no error injected",
               static_cast<unsigned long long>(line));
      fault(cycle, buf);
    }
    Write w;
    w.poison = pins.awuser;
    w.line = line;
    w.id = pins.awid;
    w.t_accept = cycle;
    w.beats = 0;
    w.data = read_line(line);
    w.strobes = 0;
    w.ready_at = 0;
    if (knobs.aw_after_w && !early_w_.empty()) {
      // The data came first: apply it now
      const EarlyW& early = early_w_.front();
      for (int i = 0; i < kLineBytes; i++) {
        if ((early.strobes >> i) & 1) w.data[i] = early.data[i];
      }
      w.strobes = early.strobes;
      w.beats = early.beats;
      w.ready_at = cycle + 8 + (rng_() % 32);
      early_w_.pop_front();
      writes_.push_back(w);
    } else {
      writes_.push_back(w);
      w_order_.push_back(writes_.size() - 1);
    }
    writes++;
    if (log_events) events.push_back({cycle, line, 'W'});
    if (writes_.size() > max_writes_open) max_writes_open = writes_.size();
  }

  // Gather write data ahead of the address
  if (knobs.aw_after_w && pins.wvalid && pins.wready) {
    if (early_w_.empty() || early_w_.back().beats == 2) early_w_.emplace_back();
    EarlyW& early = early_w_.back();
    for (int i = 0; i < kMgrBytes; i++) {
      if ((pins.wstrb >> i) & 1) {
        early.data[early.beats * kMgrBytes + i] = pins.wdata[i];
        early.strobes |= 1ULL << (early.beats * kMgrBytes + i);
      }
    }
    early.beats++;
    if (pins.wlast != (early.beats == 2)) {
      snprintf(buf, sizeof(buf), "WLAST %d on beat %d of a write ahead of its AW", pins.wlast,
               early.beats);
      fault(cycle, buf);
    }
  }

  // Gather write data in AW order
  if (!knobs.aw_after_w && pins.wvalid && pins.wready) {
    Write& w = writes_[w_order_.front()];
    for (int i = 0; i < kMgrBytes; i++) {
      if ((pins.wstrb >> i) & 1) {
        w.data[w.beats * kMgrBytes + i] = pins.wdata[i];
        w.strobes |= 1ULL << (w.beats * kMgrBytes + i);
      }
    }
    w.beats++;
    if (pins.wlast != (w.beats == 2)) {
      snprintf(buf, sizeof(buf), "WLAST %d on beat %d of line %09llx", pins.wlast, w.beats,
               static_cast<unsigned long long>(w.line));
      fault(cycle, buf);
    }
    if (w.beats == 2) {
      if (knobs.b_lat_max > 0) {
        std::uniform_int_distribution<int> b_latency(knobs.b_lat_min, knobs.b_lat_max);
        w.ready_at = cycle + b_latency(rng_);
      } else {
        w.ready_at = cycle + 8 + (rng_() % 32);
      }
      w_order_.pop_front();
    }
  }

  // Retire a read beat
  if (pins.rvalid && pins.rready && current_read_ >= 0) {
    r_busy++;
    Read& r = reads_[current_read_];
    r.beat++;
    if (r.beat == 2) {
      reads_.erase(reads_.begin() + current_read_);
    }
    current_read_ = -1;
  }

  // Apply a write once its B is taken
  if (pins.bvalid && pins.bready && current_b_ >= 0) {
    Write w = writes_[current_b_];
    writes_.erase(writes_.begin() + current_b_);
    for (size_t& index : w_order_) {
      if (index > static_cast<size_t>(current_b_)) index--;
    }
    if (pins.bresp != kRespOkay) {
      write_errors++;
    } else {
      mem_[w.line] = w.data;
    }
    write_log.emplace_back(w.line, w.strobes);
    if (log_events) events.push_back({cycle, w.line, 'B'});
    if (w.poison) poison_log.emplace_back(w.line, w.data);
    current_b_ = -1;
  }
}

void DdrModel::reset() {
  reads_.clear();
  writes_.clear();
  w_order_.clear();
  early_w_.clear();
  current_read_ = -1;
  current_b_ = -1;
  have_last_ = false;
  low_cycles_ = 0;
}
