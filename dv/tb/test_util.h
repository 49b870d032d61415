// Helpers shared by the top-level tests

#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <string>
#include <vector>

#include "env.h"
#include "tests.h"

namespace tb {

constexpr int kAllPorts = 0x1F;
constexpr uint64_t kWay = 32768;

// Reset, wait for initialization and set the mode
bool bring_up(Env& env, bool enable, int slices_log2, bool mem_ready = true);
void push_random(Env& env, int per_port, const TrafficShape& shape, int ports = kAllPorts);
// Random gaps and stalls on every port, 60 to 400 cycles of memory latency
void stress_knobs(Env& env);
// With nothing cached, DRAM must hold every byte the model allows
void check_dram(Env& env);
// Longest INCR burst from addr that stays inside its 4 KiB page
int page_len(uint64_t addr, int len, int size);
// Warm lines into the cache with one read each
void warm(Env& env, int p, const std::vector<uint64_t>& lines);

// Lines of one set in one slice, from tag `first` up
std::vector<uint64_t> slice_set_lines(int slices_log2, int slice, int set, int count,
                                      uint64_t first);
// CTRL value with the cache enabled
uint32_t ctrl_word(int slices_log2, bool plru, bool retain, bool parallel);
// A register write that must be accepted; a refusal is a fault
bool must_write(Env& env, uint16_t addr, uint32_t value, const char* what);
// True while any port has a transaction queued or open
bool any_port_busy(Env& env);

// Kinds of access drawn by line_txn, in percent; the rest are INCR reads
struct LineMix {
  int full_write = 15;
  int partial_write = 25;
  int narrow_write = 10;
  int wrap_read = 8;
  int fixed_read = 5;
};

// One access inside one line, with the given ID or a random one
TxnPtr line_txn(Env& env, int port, uint64_t line, uint8_t part, const LineMix& mix, int id = -1);

// Maintenance command of MAINT_CMD: OP 1 clean, 2 invalidate, 3 both; SCOPE 0 range,
// 1 partition, 2 set/way, 3 all
struct MaintOp {
  int op = 3;
  int scope = 3;
  uint64_t first = 0;
  uint64_t last = 0;
  int part = 0;
  int set = 0;
  int way = 0;
  int slice = 0;
};

// Starts the command and pins the model at the start; returns the start cycle
uint64_t maint_begin(Env& env, const MaintOp& op);
// Waits for IRQ_STATUS.MAINT_DONE and clears it; returns the cycle it was seen, 0 on time-out
uint64_t maint_wait(Env& env, const char* what, uint64_t timeout = 200000);
// The same, calling `each` between polls, to keep traffic going
uint64_t maint_wait(Env& env, const char* what, const std::function<void()>& each,
                    uint64_t timeout = 200000);
// Every DRAM byte of the lines must be one a read over [from, to] could return
int dram_check_between(Env& env, const std::vector<uint64_t>& lines, uint64_t from, uint64_t to,
                       const char* what);
// Clean and invalidate the whole cache; DRAM must then hold every byte written, the cache
// must be empty and every occupancy counter zero
void clean_invalidate_all(Env& env);

// Keeps about `depth` requests open on each chosen port, drawn from a list of lines with
// random partitions below `parts`
class LineFeeder {
 public:
  LineFeeder(Env& env, std::vector<uint64_t> lines, int ports, int depth, int parts = 4)
      : env_(env), lines_(std::move(lines)), ports_(ports), depth_(depth), parts_(parts) {}
  void top_up();
  LineMix mix;
  int pushed = 0;

 private:
  Env& env_;
  std::vector<uint64_t> lines_;
  int ports_;
  int depth_;
  int parts_;
  std::vector<std::vector<TxnPtr>> open_;
};

// A valid tag entry read through the backdoor
struct HeldLine {
  int slice = 0;
  int set = 0;
  int way = 0;
  uint64_t line = 0;
  bool retained = false;
  int source = 0;
  int part = 0;
  bool dirty = false;
};

// Every valid entry of the enabled slices; the block must be idle
std::vector<HeldLine> held_lines(int slices_log2);

}  // namespace tb

// Corner-case tests, merged into the registry
const std::map<std::string, TestFn>& corner_tests();
