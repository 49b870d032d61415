// DDR controller model behind the manager port

#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <map>
#include <random>
#include <set>
#include <string>
#include <unordered_map>
#include <vector>

#include "pins.h"

struct DdrKnobs {
  int lat_min = 60;
  int lat_max = 60;
  // Back-pressure in percent
  int ar_stall = 0;
  int aw_stall = 0;
  int w_stall = 0;
  // Let R beats of different IDs interleave
  bool interleave = false;
  // Cycles from the last W beat to B; 0 keeps the default of 8 to 39
  int b_lat_min = 0;
  int b_lat_max = 0;
  // Take an AW only once its two W beats are in, as a controller that waits for write data
  bool aw_after_w = false;
};

class DdrModel {
 public:
  explicit DdrModel(uint64_t seed);

  void drive(MgrPins& pins, bool mem_ready, uint64_t cycle);
  void sample(const MgrPins& pins, uint64_t cycle);
  // Drops everything in flight; data already written stays
  void reset();

  // Memory image
  LineData read_line(uint64_t line) const;
  void write_line(uint64_t line, const LineData& data);
  const std::unordered_map<uint64_t, LineData>& image() const { return mem_; }

  // Error injection: reads of the line return SLVERR while set, on the beats in `beats`
  // (bit 0 the low half)
  void set_error(uint64_t line, bool on, uint64_t cycle, int beats = 3);
  bool error_in(uint64_t line, uint64_t from, uint64_t to) const;
  // Writes of the line get BRESP SLVERR while set, and leave DRAM unchanged
  void set_write_error(uint64_t line, bool on) {
    if (on) {
      write_errors_.insert(line);
    } else {
      write_errors_.erase(line);
    }
  }

  // Lines whose write-back may carry AWUSER[0] (poison); any other poisoned write is a fault
  std::set<uint64_t> poison_ok;
  // Line and data of every poisoned write, in the order they were applied
  std::vector<std::pair<uint64_t, LineData>> poison_log;
  // Writes answered with an error
  uint64_t write_errors = 0;

  bool idle() const;
  uint64_t oldest_open(uint64_t now) const;

  DdrKnobs knobs;
  std::vector<std::string> faults;

  // Statistics
  uint64_t r_busy = 0;
  uint64_t reads = 0;
  uint64_t writes = 0;
  uint64_t max_reads_open = 0;
  uint64_t max_writes_open = 0;
  // Most reads open at once per slice (ARID[6:5])
  std::array<uint64_t, 4> max_slice_reads{};
  std::map<uint64_t, int> line_reads;
  // Line and strobes of every write, in the order they were applied
  std::vector<std::pair<uint64_t, uint64_t>> write_log;

  // Handshakes of every line, kept while log_events is set: 'R' an AR, 'W' an AW, 'B' a B
  struct Event {
    uint64_t cycle;
    uint64_t line;
    char kind;
  };
  bool log_events = false;
  std::vector<Event> events;

 private:
  struct Read {
    uint64_t line;
    uint8_t id;
    uint64_t ready_at;
    uint64_t t_accept;
    LineData data;
    bool err;
    int err_beats;
    int beat;
  };
  struct Write {
    uint64_t line;
    uint8_t id;
    uint64_t t_accept;
    int beats;
    LineData data;
    uint64_t strobes;
    uint64_t ready_at;
    bool poison;
  };

  void fault(uint64_t cycle, const std::string& text);
  bool line_writing(uint64_t line) const;

  std::mt19937_64 rng_;
  std::unordered_map<uint64_t, LineData> mem_;
  std::map<uint64_t, std::vector<std::pair<uint64_t, uint64_t>>> errors_;
  std::map<uint64_t, int> error_beats_;
  std::set<uint64_t> write_errors_;
  // W beats taken ahead of their AW: data, strobes and beats per line
  struct EarlyW {
    LineData data{};
    uint64_t strobes = 0;
    int beats = 0;
  };
  std::deque<EarlyW> early_w_;

  std::deque<Read> reads_;
  std::deque<Write> writes_;
  std::deque<size_t> w_order_;
  int current_read_ = -1;
  int current_b_ = -1;

  // Drive decisions for this cycle
  bool ar_ready_ = false;
  bool aw_ready_ = false;
  bool w_ready_ = false;
  bool mem_ready_ = false;
  int low_cycles_ = 0;

  MgrPins last_{};
  bool have_last_ = false;
  bool ar_hold_ok_ = false;
  bool aw_hold_ok_ = false;
  bool w_hold_ok_ = false;
};
