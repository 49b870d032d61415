// AXI helpers shared by the models

#pragma once

#include <cstdint>
#include <vector>

#include "pins.h"

constexpr uint8_t kBurstFixed = 0;
constexpr uint8_t kBurstIncr = 1;
constexpr uint8_t kBurstWrap = 2;
constexpr uint8_t kRespOkay = 0;
constexpr uint8_t kRespSlverr = 2;

inline uint64_t line_of(uint64_t addr) { return addr >> 6; }

// Initial DRAM contents, a fixed function of the address
inline uint8_t dram_init_byte(uint64_t addr) {
  uint64_t x = addr * 0x9E3779B97F4A7C15ULL;
  x ^= x >> 29;
  x *= 0xBF58476D1CE4E5B9ULL;
  x ^= x >> 32;
  return static_cast<uint8_t>(x);
}

// Slice of a line address (PA[39:6]) for 1, 2 or 4 slices, as the package defines it
inline int slice_of(uint64_t line, int slices_log2) {
  auto bit = [line](int i) { return static_cast<int>((line >> i) & 1); };
  int fold2 = 0;
  for (int i = 11; i < 34; i += 2) {
    fold2 ^= bit(i);
    if (i + 1 < 34) fold2 ^= bit(i + 1) << 1;
  }
  int fold1 = 0;
  for (int i = 10; i < 34; i++) fold1 ^= bit(i);
  if (slices_log2 == 2) return static_cast<int>(line & 3) ^ static_cast<int>((line >> 9) & 3) ^ fold2;
  if (slices_log2 == 1) return bit(0) ^ bit(9) ^ fold1;
  return 0;
}

// One beat of a burst: its address and the byte lanes it uses
struct BeatLanes {
  uint64_t addr;
  int lower;
  int upper;
};

// Beat addresses and lanes as the AXI4 specification defines them
inline std::vector<BeatLanes> burst_beats(uint64_t start, int len, int size, int burst) {
  std::vector<BeatLanes> beats;
  const uint64_t bytes = 1ULL << size;
  const int count = len + 1;
  const uint64_t wrap_size = bytes * count;
  const uint64_t wrap_base = (start / wrap_size) * wrap_size;
  uint64_t addr = start;
  for (int n = 0; n < count; n++) {
    BeatLanes b;
    b.addr = addr;
    const uint64_t bus_base = addr & ~static_cast<uint64_t>(kSubBytes - 1);
    b.lower = static_cast<int>(addr - bus_base);
    const uint64_t beat_aligned = addr & ~(bytes - 1);
    b.upper = static_cast<int>(beat_aligned + bytes - 1 - bus_base);
    beats.push_back(b);
    if (burst == kBurstFixed) continue;
    addr = beat_aligned + bytes;
    if (burst == kBurstWrap && addr >= wrap_base + wrap_size) addr = wrap_base;
  }
  return beats;
}
