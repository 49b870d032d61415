// Transaction-level reference model of the architectural contract

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "pins.h"
#include "txn.h"

class RefModel {
 public:
  // Memory-ready at a cycle as the block saw it: 0 low, 1 high, 2 either
  std::function<int(uint64_t)> mem_ready_at;
  // True when a memory read error on the line may have been seen in [from, to]
  std::function<bool(uint64_t, uint64_t, uint64_t)> line_error_in;

  void read_start(const AxiTxn& txn);
  // Keep every write a read issued at cycle t could return, until unpin
  void pin(uint64_t t) { open_reads_.insert(t); }
  void unpin(uint64_t t) {
    auto it = open_reads_.find(t);
    if (it != open_reads_.end()) open_reads_.erase(it);
  }
  void write_start(const AxiTxn& txn);
  // Checks a finished transaction; returns the faults found
  std::vector<std::string> read_end(const AxiTxn& txn);
  std::vector<std::string> write_end(const AxiTxn& txn);

  // Legal values of a byte for a read issued now, all writes done
  std::set<uint8_t> legal_now(uint64_t byte_addr, uint64_t now) const;
  // Lines any write has touched
  const std::set<uint64_t>& touched_lines() const { return touched_; }
  // Forget history and take a new memory image, after a reset
  void resync(const std::unordered_map<uint64_t, LineData>& image);

  // Legal values of a byte for a read issued at rs and finished at re
  std::set<uint8_t> legal_between(uint64_t byte_addr, uint64_t rs, uint64_t re) const {
    return legal(byte_addr, rs, re);
  }
  // Forget one line's history and give it new contents; no write to it may be open
  void set_line(uint64_t line, const LineData& data);
  // Reads of the line that overlap [from, to] may also return `data`
  void allow_alternative(uint64_t line, uint64_t from, uint64_t to, const LineData& data);

  // CAR window [base, base + size) live from cycle `from` until car_end
  void car_live(uint64_t base, uint64_t size, uint64_t from);
  // Without `exact`, bursts accepted within a few cycles of `to` may see the window either
  // way. With it, as after a keep exit, bursts accepted in cycle `to` or later see no window
  // and earlier ones see it live.
  void car_end(uint64_t to, bool exact = false);
  // 1 when every line of the burst lies in a window live at cycle c, 0 when none does,
  // 2 when it is not known (a partial overlap, or within a few cycles of an exit)
  int inside_car(const AxiTxn& txn, uint64_t c) const;
  // 1 when the burst must be refused with SLVERR (memory not ready, outside the live
  // window), 0 when it must not, 2 when either is legal
  int refusal(const AxiTxn& txn) const;
  uint64_t bytes_checked = 0;

 private:
  struct Entry {
    uint8_t value;
    uint64_t ws;
    uint64_t we;
    int port;
    int id;
    uint64_t serial;
    bool final;
    bool dead;
    // Completion of a read that returned this write, and writes known to land before it
    uint64_t seen;
    std::vector<uint64_t> before;
  };

  uint8_t initial(uint64_t byte_addr) const;
  // The write is known to be visible from this cycle
  static uint64_t visible(const Entry& e) { return e.we < e.seen ? e.we : e.seen; }
  bool after(const Entry& f, const Entry& e) const;
  bool dominated(const std::vector<Entry>& hist, const Entry& e, uint64_t rs) const;
  // Narrows the history with what a read that returned `got` proves
  void learn(uint64_t byte_addr, uint8_t got, uint64_t rs, uint64_t re);
  void base_values(const std::vector<Entry>& hist, uint64_t rs, std::set<uint8_t>& out,
                   uint64_t byte_addr) const;
  std::set<uint8_t> legal(uint64_t byte_addr, uint64_t rs, uint64_t re) const;
  void prune(uint64_t byte_addr);
  bool alternative(uint64_t byte_addr, uint8_t got, uint64_t rs, uint64_t re) const;

  std::unordered_map<uint64_t, std::vector<Entry>> bytes_;
  std::unordered_map<uint64_t, LineData> image_;
  std::set<uint64_t> touched_;
  std::multiset<uint64_t> open_reads_;
  std::map<uint64_t, std::vector<uint64_t>> write_bytes_;

  struct Alternative {
    uint64_t from;
    uint64_t to;
    LineData data;
  };
  std::unordered_map<uint64_t, std::vector<Alternative>> alternatives_;

  struct CarWindow {
    uint64_t base;
    uint64_t size;
    uint64_t from;
    uint64_t to;
    bool exact;
  };
  std::vector<CarWindow> car_;
};
