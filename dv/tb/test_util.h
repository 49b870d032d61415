// Helpers shared by the top-level tests

#pragma once

#include <array>
#include <cstdint>
#include <functional>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <utility>
#include <vector>

#include "env.h"
#include "tests.h"

namespace tb {

constexpr int kAllPorts = 0x1F;
constexpr uint64_t kWay = 32768;
constexpr int kParts = 8;

// Occupancy, miss and hit counters of every partition
struct Counters {
  std::array<int64_t, kParts> occupancy{};
  std::array<int64_t, kParts> misses{};
  std::array<int64_t, kParts> hits{};
};

Counters read_counters(Env& env);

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

// One read burst of the hit-latency tests, placed by its offset from a line boundary
struct BurstKind {
  const char* name;
  uint64_t offset;
  int len;
  int size;
  int burst;
};

// Aligned and unaligned INCR, WRAP, FIXED, narrow and two-line bursts
const std::vector<BurstKind>& hit_kinds();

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
                       const char* what, const std::set<uint64_t>& skip = {});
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

// Maintenance operations and scopes of MAINT_CMD
constexpr int kOpClean = 1;
constexpr int kOpInval = 2;
constexpr int kOpCleanInval = 3;
constexpr int kScopeRange = 0;
constexpr int kScopePart = 1;
constexpr int kScopeSetWay = 2;
constexpr int kScopeAll = 3;

// ERR_STATUS.KIND
constexpr int kKindData = 0;
constexpr int kKindTag = 1;
constexpr int kKindMemRead = 2;
constexpr int kKindMemWrite = 3;

// ERR_INJ fields
constexpr uint32_t kInjArm = 1u << 0;
constexpr uint32_t kInjTag = 1u << 1;
constexpr uint32_t kInjDouble = 1u << 4;

// Tag entry bits: tag 45:21, parity 20, valid 19, retained 18, source 17:9, partition 8:6
constexpr int kTagBit0 = 21;
constexpr int kTagPartBit0 = 6;

// Reads far in the future, for an alternative that stays legal
constexpr uint64_t kLater = ~0ULL >> 1;

// Writes PART_MASKn of partition `part`; a refusal is a fault
void set_mask(Env& env, int part, uint32_t mask);
// Register write that must be refused with PSLVERR and leave the register as it was
void must_refuse(Env& env, uint16_t addr, uint32_t value, const char* what);
// The register's bits under `mask` must read `value`, without PSLVERR
void expect_reg(Env& env, uint16_t addr, uint32_t mask, uint32_t value, const char* what);
// Writes a 40-bit address into a LO/HI register pair
void write_addr(Env& env, uint16_t lo, uint64_t addr, const char* what);

// Error log, as read from ERR_STATUS, ERR_LOC, ERR_ADDR and ERR_COUNT
struct ErrLog {
  uint32_t status = 0;
  uint32_t loc = 0;
  uint64_t addr = 0;
  uint32_t count = 0;
  bool valid() const { return status & 1; }
  bool overflow() const { return (status >> 1) & 1; }
  int kind() const { return static_cast<int>((status >> 2) & 7); }
  int slice() const { return static_cast<int>(loc & 3); }
  int set() const { return static_cast<int>((loc >> 4) & 0x1FF); }
  int way() const { return static_cast<int>((loc >> 16) & 0xF); }
  int syndrome() const { return static_cast<int>(loc >> 24); }
  uint32_t corrected() const { return count & 0xFFFF; }
  uint32_t uncorrectable() const { return count >> 16; }
};

ErrLog read_err_log(Env& env);
std::string describe(const ErrLog& log);
// Clears ERR_STATUS, ERR_COUNT and IRQ_STATUS.ERR
void clear_err_log(Env& env);
// ERR_COUNT must read these counts
void expect_err_counts(Env& env, const char* what, uint32_t corrected, uint32_t uncorrectable);
// IRQ_STATUS.ERR and o_irq_err must be as given, with IRQ_ENABLE.ERR set
void expect_irq_err(Env& env, bool on, const char* what);

// Arms ERR_INJ for the next data row (tag false) or tag entry written in the slice
void arm_injection(Env& env, int slice, bool tag, int bit_a, int bit_b, bool both);
// Polls ARM for up to `cycles`; true once it has cleared
bool injection_done(Env& env, uint64_t cycles = 16);
// Clears ARM of an injection that found no row
void disarm_injection(Env& env);
// Bit of a stored data row: position 0 to 71 of word w (data bits first, then its check byte)
int row_bit(int word, int position);

// Line of a set in one slice, the first from tag `tag` up
uint64_t line_in(int slices_log2, int slice, int set, uint64_t tag);
// Memory reads of the line so far
uint64_t reads_of(const Env& env, uint64_t line);
// Memory writes of the line, and poisoned ones, from a position of the DDR model's logs
int writes_of(const Env& env, uint64_t line, size_t from = 0);
int poisoned_writes_of(const Env& env, uint64_t line, size_t from = 0);
// DRAM must hold the value the model gives a read issued now, all writes done
int dram_check_now(Env& env, const std::vector<uint64_t>& lines, const char* what,
                   const std::set<int>& skip_words = {});

// Reads of the lines in the returned set may answer SLVERR or OKAY where a beat expects either
std::shared_ptr<std::set<uint64_t>> allow_either(Env& env);

// Runs a maintenance command to its MAINT_DONE; returns the start and done cycles (done 0 on
// a time-out)
std::pair<uint64_t, uint64_t> maint_run(Env& env, const MaintOp& op, const char* what);

// Cleans and invalidates each line by a range command, then checks it in DRAM
void flush_lines(Env& env, const std::vector<uint64_t>& lines, const char* what);

// Backdoor views of one slice; valid at any cycle, since they read the RAMs as stored
// Way of the home copy of the line in its set, or -1
int home_way(int slice, uint64_t line);
// Set and way of a retained copy of the line among the destinations of its home set's SCT row
bool find_retained(int slice, uint64_t line, int* set, int* way);
// Valid copies of the line in the slice: home set and every listed set (retained copies)
int copies_of(int slice, uint64_t line, const std::vector<int>& sets);
// Live pointers of a set's SCT row
int live_pointers(int slice, int set);

// Byte address as ten hex digits
std::string hex(uint64_t value);
// Data a read issued now must return, every write done
LineData line_now(Env& env, uint64_t line);
// Full-line writes of the lines, each answered before the next
bool boot_writes(Env& env, const std::vector<uint64_t>& lines);

// CAR_CTRL.EXIT
constexpr int kExitKeep = 0;
constexpr int kExitFlush = 1;
constexpr int kExitDiscard = 2;

// CAR window of `ways` locked ways in every enabled slice
struct CarWindow {
  uint64_t base = 0;
  uint64_t size = 0;
  int ways = 1;
  int part = 0;
  uint64_t first() const { return base / kLineBytes; }
  uint64_t end() const { return (base + size) / kLineBytes; }
};

// Window at or above `near`, aligned to the next power of two of its size
CarWindow car_window(int slices_log2, int ways, int part, uint64_t near);
// First window line of a set that a slice holds, or 0
uint64_t car_window_line(const CarWindow& w, int slices_log2, int slice, int set);
uint32_t car_ctrl(const CarWindow& w, int exit_mode);
// Programs the window and writes CAR_CMD.ENTER with the ports quiet; returns the start cycle,
// 0 on a refusal
uint64_t car_start(Env& env, const CarWindow& w, int exit_mode);
// Waits for the entry's MAINT_DONE; the model then holds the window as zeros, live
bool car_live(Env& env, const CarWindow& w, uint64_t start);
// Enters CAR in keep mode with a tag flip armed for one preset of the slice, and returns the
// window line that lost its tag, or 0. With after_set at -1 the flip is armed before
// CAR_CMD.ENTER, so the slice's first preset takes it. Otherwise it is armed once the backdoor
// shows the preset of that set, so that a walk in set order flips the next set's line.
uint64_t car_losing_line(Env& env, const CarWindow& w, int slices_log2, int slice,
                         int after_set = -1);

}  // namespace tb

// Corner-case tests, merged into the registry
const std::map<std::string, TestFn>& corner_tests();
