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

  std::unordered_map<uint64_t, std::vector<Entry>> bytes_;
  std::unordered_map<uint64_t, LineData> image_;
  std::set<uint64_t> touched_;
  std::multiset<uint64_t> open_reads_;
  std::map<uint64_t, std::vector<uint64_t>> write_bytes_;
};
