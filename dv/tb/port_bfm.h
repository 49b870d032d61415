// AXI4 manager model driving one subordinate port

#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <map>
#include <random>
#include <string>
#include <vector>

#include "pins.h"
#include "txn.h"

struct PortKnobs {
  // Probabilities in percent
  int ar_gap = 0;
  int aw_gap = 0;
  int w_gap = 0;
  int r_stall = 0;
  int b_stall = 0;
  int max_reads = kMaxOutstanding;
  int max_writes = kMaxOutstanding;
  // Percent of writes whose W beats are offered up to 8 cycles before their AW
  int w_first = 0;
};

class PortBfm {
 public:
  PortBfm(int port, uint64_t seed);

  void push(const TxnPtr& txn);
  // Offers the queued transaction's address no earlier than address_from, and its first W
  // beat no earlier than data_from; later transactions wait behind it in AXI order
  void hold(const TxnPtr& txn, uint64_t address_from, uint64_t data_from = 0);
  // Inputs for this cycle, from registered state only
  void drive(SubPins& pins, uint64_t cycle);
  // Handshakes seen at the clock edge
  void sample(const SubPins& pins, uint64_t cycle);
  void reset();

  bool idle() const;
  int reads_open() const { return reads_open_; }
  int writes_open() const { return writes_open_; }
  uint64_t r_beats() const { return r_beats_; }
  uint64_t oldest_open(uint64_t now) const;
  std::vector<std::string> describe_open() const;

  PortKnobs knobs;
  std::function<void(const TxnPtr&)> on_issue;
  std::function<void(const TxnPtr&)> on_accept;
  std::function<void(const TxnPtr&)> on_done;
  std::vector<std::string> faults;

 private:
  void fault(uint64_t cycle, const std::string& text);
  uint64_t offer_from(const TxnPtr& txn, bool data) const;

  int port_;
  std::mt19937_64 rng_;
  std::deque<TxnPtr> rd_queue_;
  std::deque<TxnPtr> wr_queue_;
  std::deque<TxnPtr> w_queue_;
  std::map<int, std::deque<TxnPtr>> rd_open_;
  std::map<int, std::deque<TxnPtr>> wr_open_;
  int reads_open_ = 0;
  int writes_open_ = 0;
  int w_beat_ = 0;
  uint64_t r_beats_ = 0;
  uint64_t serial_ = 0;
  std::map<const AxiTxn*, std::pair<uint64_t, uint64_t>> holds_;

  // Current drive decisions
  bool ar_on_ = false;
  bool aw_on_ = false;
  bool aw_held_ = false;
  uint64_t aw_release_ = 0;
  bool w_on_ = false;
  bool r_ready_ = false;
  bool b_ready_ = false;

  // Previous cycle's outputs for the stability checks
  SubPins last_{};
  bool have_last_ = false;
};
