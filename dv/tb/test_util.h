// Helpers shared by the top-level tests

#pragma once

#include <cstdint>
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

}  // namespace tb

// Corner-case tests, merged into the registry
const std::map<std::string, TestFn>& corner_tests();
