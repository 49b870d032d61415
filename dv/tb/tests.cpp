// Top-level tests

#include "tests.h"

#include <algorithm>
#include <cstdio>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

void random_run(Env& env, bool enable, int slices_log2, bool stress, int per_port,
                bool plru = false) {
  if (!bring_up(env, enable, slices_log2)) return;
  if (plru && !env.configure(enable, slices_log2, true)) return;
  if (stress) stress_knobs(env);
  TrafficShape shape;
  shape.lines = 384;
  shape.conflict_sets = 4;
  shape.random_part = true;
  push_random(env, per_port, shape);
  shape.base = 0x12340000;
  shape.conflict_sets = 0;
  shape.max_len = 63;
  push_random(env, per_port / 4, shape);
  if (!env.drain()) return;
  env.note("%llu reads and %llu writes done, %llu memory reads and %llu memory writes",
           static_cast<unsigned long long>(env.reads_done),
           static_cast<unsigned long long>(env.writes_done),
           static_cast<unsigned long long>(env.ddr.reads),
           static_cast<unsigned long long>(env.ddr.writes));
  if (!enable) check_dram(env);
  env.readback();
}

// Tests

void test_smoke(Env& env) {
  if (!bring_up(env, false, 2)) return;
  env.write(0, 0x1000, 3);
  env.read(0, 0x1000, 3);
  env.write(1, 0x2008, 0, 2);
  env.read(2, 0x2000, 3);
  env.drain();
  env.configure(true, 2);
  env.write(0, 0x3000, 3);
  env.read(0, 0x3000, 3);
  env.read(4, 0x3000, 0, 3);
  env.drain();
  env.readback();
}

// Smoke with the cache enabled from the start
void test_smoke_enabled(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.write(0, 0x3000, 3);
  env.read(0, 0x3000, 3);
  env.read(4, 0x3000, 0, 3);
  env.drain();
  env.readback();
}

void test_regs(Env& env) {
  env.set_mem_ready(true);
  env.reset();
  bool err = false;
  auto expect = [&](uint16_t addr, uint32_t value, const char* name) {
    const uint32_t got = env.apb_read(addr, &err);
    if (got != value || err) {
      char buf[128];
      snprintf(buf, sizeof(buf), "%s reads %08x (PSLVERR %d), expected %08x", name, got, err,
               value);
      env.fault(buf);
    }
  };
  expect(reg::kId, 0x50544C43, "ID");
  expect(reg::kVersion, 0x00010000, "VERSION");
  expect(reg::kCtrl, 2u << 1, "CTRL");
  expect(reg::kScCfg, 13u | (4u << 8), "SC_CFG");
  for (int n = 0; n < 8; n++) expect(reg::kPartMask0 + 4 * n, 0xFFFF, "PART_MASKn");
  expect(reg::kIrqEnable, 0, "IRQ_ENABLE");

  // Refused accesses change nothing and read zero
  const uint32_t unmapped = env.apb_read(0x7F0, &err);
  if (!err || unmapped != 0) env.fault("unmapped read not refused with zero data");
  if (env.apb_write(0x7F0, 1)) env.fault("unmapped write not refused");
  if (env.apb_write(reg::kPartMask0 + 8, 0)) env.fault("empty mask accepted");
  expect(reg::kPartMask0 + 8, 0xFFFF, "PART_MASK2 after refused write");
  if (env.apb_write(reg::kPartMask0 + 8, 0x00F0, 0x3)) env.fault("partial PSTRB accepted");
  expect(reg::kPartMask0 + 8, 0xFFFF, "PART_MASK2 after partial strobe");
  if (env.apb_write(reg::kCtrl, 3u << 1)) env.fault("CTRL.SLICES 3 accepted");
  expect(reg::kCtrl, 2u << 1, "CTRL after refused write");
  if (env.apb_write(reg::kScCfg, 13u | (5u << 8))) env.fault("SCT_LIMIT 5 accepted");
  if (!env.apb_write(reg::kPartMask0 + 8, 0x0101)) env.fault("legal mask refused");
  expect(reg::kPartMask0 + 8, 0x0101, "PART_MASK2");

  // Status after initialization
  env.wait_init();
  const uint32_t status = env.apb_read(reg::kStatus);
  const uint32_t want = reg::kStatusInitDone | reg::kStatusMemReady | reg::kStatusIdle |
                        reg::kStatusEmpty;
  if ((status & 0x7F) != want) {
    char buf[96];
    snprintf(buf, sizeof(buf), "STATUS reads %08x after initialization, expected %08x", status,
             want);
    env.fault(buf);
  }
  if (env.pins.irq_err || env.pins.irq_maint) env.fault("interrupt raised after reset");
}

void test_rand_disabled(Env& env) { random_run(env, false, 2, false, 200); }
void test_rand_s1(Env& env) { random_run(env, true, 0, false, 400); }
void test_rand_s2(Env& env) { random_run(env, true, 1, false, 400); }
void test_rand_s4(Env& env) { random_run(env, true, 2, false, 400); }
void test_rand_stress_s4(Env& env) { random_run(env, true, 2, true, 300); }
void test_rand_stress_disabled(Env& env) { random_run(env, false, 2, true, 200); }
void test_rand_plru(Env& env) { random_run(env, true, 2, true, 300, true); }
// Long run, ending with bursts of up to 256 beats
void test_rand_long(Env& env) {
  random_run(env, true, 2, true, 1500);
  TrafficShape shape;
  shape.base = 0x40000000;
  shape.lines = 2048;
  shape.max_len = 255;
  shape.fixed = false;
  push_random(env, 20, shape);
  if (!env.drain()) return;
  env.readback();
}

// Hot lines in one slice while masks change
void test_rand_hot_masks(Env& env) {
  if (!bring_up(env, true, 0)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 48;
  shape.conflict_sets = 2;
  shape.max_len = 7;
  shape.random_part = true;
  push_random(env, 300, shape);
  while (!env.hung) {
    bool busy = false;
    for (auto& bfm : env.port) busy = busy || !bfm->idle();
    if (!busy) break;
    env.run(100);
    const uint32_t mask = 1u << (env.rng() % 16) | 1u << (env.rng() % 16);
    env.apb_write(reg::kPartMask0 + 4 * static_cast<int>(env.rng() % 8), mask);
  }
  env.drain();
  env.readback();
}

// Few hot lines shared by all ports: requests meet on one line all the time
void test_rand_hot(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  env.ddr.knobs.lat_max = 150;
  TrafficShape shape;
  shape.lines = 24;
  shape.max_len = 7;
  shape.random_part = true;
  push_random(env, 300, shape);
  if (!env.drain()) return;
  env.readback();
}

// Random masks written while partitioned traffic runs
void test_masks_under_traffic(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 1024;
  shape.conflict_sets = 4;
  shape.random_part = true;
  push_random(env, 200, shape);
  int writes = 0;
  while (!env.hung) {
    bool busy = false;
    for (auto& bfm : env.port) busy = busy || !bfm->idle();
    if (!busy) break;
    env.run(300);
    const int part = static_cast<int>(env.rng() % 8);
    uint32_t mask = static_cast<uint32_t>(env.rng() & 0xFFFF);
    if ((env.rng() % 3) == 0) mask = 1u << (env.rng() % 16);
    if (mask == 0) mask = 0x8000;
    env.note("partition %d mask %04x", part, mask);
    if (!env.apb_write(reg::kPartMask0 + 4 * part, mask)) env.fault("legal mask write refused");
    writes++;
  }
  env.note("%d mask writes under traffic", writes);
  env.drain();
  env.readback();

  // Hits never depend on the mask: read held lines through a one-way partition
  for (int part = 0; part < 8; part++) env.apb_write(reg::kPartMask0 + 4 * part, 0xFFFF);
  std::vector<uint64_t> held;
  for (int i = 0; i < 32; i++) held.push_back(0x5000000 / kLineBytes + i * 7);
  warm(env, 0, held);
  env.apb_write(reg::kPartMask0 + 4 * 6, 0x0001);
  const uint64_t before = env.ddr.reads;
  for (uint64_t line : held) env.read(1, line * kLineBytes, 3, 4, kBurstIncr, -1, 6);
  env.drain();
  if (env.ddr.reads != before) env.fault("a hit depended on the partition mask");
}

// A mask shrinks to one way while 32 misses of its partition are pending
void test_mask_shrink_pending(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  const uint8_t part = 3;
  std::vector<TxnPtr> reads;
  for (int t = 1; t <= 32; t++) {
    reads.push_back(env.read(0, 5 * kLineBytes + t * kWay, 3, 4, kBurstIncr, t, part));
  }
  uint64_t start = env.cycle;
  while (env.ddr.reads < 32 && env.cycle - start < 2000) env.step();
  env.note("%llu misses pending at the DDR model", static_cast<unsigned long long>(env.ddr.reads));
  if (env.ddr.reads < 32) env.fault("32 misses never reached memory together");
  if (!env.apb_write(reg::kPartMask0 + 4 * part, 1u << 8)) env.fault("mask write refused");
  env.drain();

  // Only way 8 could take them: at most one survives per slice
  const uint64_t before = env.ddr.reads;
  for (int t = 1; t <= 32; t++) env.read(1, 5 * kLineBytes + t * kWay, 3, 4, kBurstIncr, t, part);
  env.drain();
  const uint64_t misses = env.ddr.reads - before;
  env.note("re-read of the 32 lines: %llu misses (at least 28 expected)",
           static_cast<unsigned long long>(misses));
  if (misses < 28) env.fault("more lines kept than the one-way mask allows");
  env.readback();
}

// DR4: a fill with RRESP error; reads get SLVERR, merged bytes reach DRAM
void test_mem_error_fill(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 200;
  for (int i = 0; i < 4; i++) {
    const uint64_t line = 0x40000 + i * 0x111;
    const uint64_t addr = line * kLineBytes;
    env.ddr.set_error(line, true, env.cycle);
    auto rd = env.read(0, addr, 3, 4, kBurstIncr);
    rd->expect_resp = kRespSlverr;
    env.run(2 + i);
    auto wr = env.write(1 + (i % 4), addr + 16, 0, 4, kBurstIncr, -1, 0, false);
    wr->expect_resp = kRespOkay;
    env.drain();
    env.ddr.set_error(line, false, env.cycle);

    // The merged bytes are in DRAM even though the fill failed
    const LineData dram = env.ddr.read_line(line);
    for (int lane = 0; lane < kSubBytes; lane++) {
      if (!((wr->wstrb[0] >> lane) & 1)) continue;
      if (dram[16 + lane] != wr->wdata[0][lane]) {
        env.fault("write merged into a failed fill did not reach DRAM (DR4)");
        break;
      }
    }
    auto again = env.read(2, addr, 3, 4, kBurstIncr);
    again->expect_resp = kRespOkay;
    env.drain();
  }
  env.readback();
}

// DR5: two full-line writes of one line with the cache disabled
void test_dr5_disabled_writes(Env& env) {
  if (!bring_up(env, false, 2)) return;
  env.ddr.knobs.lat_min = 60;
  env.ddr.knobs.lat_max = 120;
  for (int i = 0; i < 32; i++) {
    const uint64_t addr = 0x800000 + static_cast<uint64_t>(i) * 0x1040;
    const int id = i % 8;
    env.write(0, addr, 3, 4, kBurstIncr, id);
    auto second = env.write(0, addr, 3, 4, kBurstIncr, (i & 1) ? id : id + 8);
    env.drain();
    const LineData dram = env.ddr.read_line(line_of(addr));
    const bool same_id = (i & 1) != 0;
    if (same_id) {
      bool newer = true;
      for (int n = 0; n < 4; n++) {
        for (int lane = 0; lane < kSubBytes; lane++) {
          if (dram[n * 16 + lane] != second->wdata[n][lane]) newer = false;
        }
      }
      if (!newer) {
        int count = 0;
        for (const auto& [line, strobes] : env.ddr.write_log) count += line == line_of(addr);
        char buf[160];
        snprintf(buf, sizeof(buf),
                 "line %09llx: DRAM kept the older of two same-ID full-line writes after %d "
                 "memory writes of it (DR5)",
                 static_cast<unsigned long long>(line_of(addr)), count);
        env.fault(buf);
      }
    }
  }
  check_dram(env);
  env.readback();
}

// DR1: FIXED write bursts to one line, cached and uncached
void test_dr1_fixed_writes(Env& env) {
  for (int enable = 0; enable < 2; enable++) {
    if (!bring_up(env, enable != 0, 2)) return;
    for (int i = 0; i < 16; i++) {
      const uint64_t addr = 0x2000000 + 0x100000 * enable + static_cast<uint64_t>(i) * 0x2040 + (i % 4) * 16;
      const uint64_t line = line_of(addr);
      const int size = (i % 3 == 0) ? 2 : 4;
      env.write(0, addr + ((i % 3 == 0) ? 4 : 0), 15, size, kBurstFixed, -1, 0, (i & 1) != 0);
      env.drain();
      auto rd = env.read(1, line * kLineBytes, 3, 4, kBurstIncr);
      env.drain();
      if (enable && env.ddr.line_reads[line] != 1) {
        char buf[128];
        snprintf(buf, sizeof(buf), "line %09llx fetched %d times for one FIXED burst (DR1)",
                 static_cast<unsigned long long>(line), env.ddr.line_reads[line]);
        env.fault(buf);
      }
    }
    if (!enable) check_dram(env);
    env.readback();
  }
}

// Review case: a read and a partial write to one absent line, cycles apart
void test_rd_wr_same_line(Env& env) {
  if (!bring_up(env, true, 2)) return;
  int n = 0;
  for (int gap = 0; gap <= 4; gap++) {
    for (int order = 0; order < 2; order++) {
      for (int ports = 0; ports < 2; ports++) {
        const uint64_t line = 0x90000 + static_cast<uint64_t>(n++) * 0x203;
        const uint64_t addr = line * kLineBytes;
        const int first = 0;
        const int second = ports ? 3 : 0;
        if (order == 0) {
          env.read(first, addr, 3, 4, kBurstIncr);
        } else {
          env.write(first, addr + 8, 1, 3, kBurstIncr, -1, 0, false);
        }
        env.run(gap);
        if (order == 0) {
          env.write(second, addr + 8, 1, 3, kBurstIncr, -1, 0, false);
        } else {
          env.read(second, addr, 3, 4, kBurstIncr);
        }
        env.drain();
        auto check = env.read(4, addr, 3, 4, kBurstIncr);
        env.drain();
        if (env.ddr.line_reads[line] != 1) {
          char buf[128];
          snprintf(buf, sizeof(buf), "line %09llx fetched %d times (gap %d, order %d)",
                   static_cast<unsigned long long>(line), env.ddr.line_reads[line], gap, order);
          env.fault(buf);
        }
      }
    }
  }
  env.readback();
}

// DR7: the slice count changes only while disabled, empty and idle
void test_slice_change(Env& env) {
  env.set_mem_ready(true);
  env.reset();
  env.wait_init();
  bool err = false;

  // Disabled, empty, idle: legal
  if (!env.apb_write(reg::kCtrl, 1u << 1)) env.fault("slice change refused while disabled, empty, idle");
  if (env.apb_read(reg::kCtrl, &err) != (1u << 1)) env.fault("CTRL.SLICES did not change to two");

  // Idle fails while traffic is in flight
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 400;
  for (int i = 0; i < 16; i++) env.read(0, 0x100000 + i * 0x1000, 15, 4, kBurstIncr);
  env.run(60);
  if (env.apb_write(reg::kCtrl, 2u << 1)) env.fault("slice change accepted with requests in flight (DR7)");
  if (env.apb_read(reg::kCtrl) != (1u << 1)) env.fault("refused CTRL write changed CTRL");
  env.drain();
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 60;

  // Enabled: illegal; written ENABLE 1 with a change: illegal
  env.configure(true, 1);
  if (env.apb_write(reg::kCtrl, (2u << 1) | 1)) env.fault("slice change accepted while enabled");
  if (env.apb_write(reg::kCtrl, 2u << 1)) env.fault("slice change accepted while enabled");
  if (env.apb_read(reg::kCtrl) != ((1u << 1) | 1)) env.fault("refused CTRL write changed CTRL");

  // Disabled but holding lines: illegal
  TrafficShape shape;
  shape.lines = 256;
  push_random(env, 20, shape);
  env.drain();
  env.configure(false, 1);
  const uint32_t status = env.apb_read(reg::kStatus);
  if (status & reg::kStatusEmpty) env.fault("STATUS.EMPTY set with lines cached");
  if (!(status & reg::kStatusIdle)) env.fault("STATUS.IDLE clear with nothing in flight");
  if (env.apb_write(reg::kCtrl, 2u << 1)) env.fault("slice change accepted with lines cached (DR7)");

  // Traffic still sees one memory image
  push_random(env, 20, shape);
  env.drain();
  env.readback();

  // After reset: change to one slice and run
  env.reset();
  env.wait_init();
  if (!env.configure(true, 0)) env.fault("one-slice configuration refused");
  push_random(env, 40, shape);
  env.drain();
  env.readback();
}

// DR12: five ports of random read hits with back-pressure
void test_five_port_hits(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 640; i++) lines.push_back(0x30000 + i);
  warm(env, 0, lines);
  const uint64_t misses = env.ddr.reads;
  for (auto& bfm : env.port) bfm->knobs.r_stall = 25;
  for (int i = 0; i < 300; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      const uint64_t line = lines[env.rng() % lines.size()];
      const int size = static_cast<int>(env.rng() % 5);
      const uint64_t offset = (env.rng() % 64) & ~((1ULL << size) - 1);
      const uint64_t addr = line * kLineBytes + offset;
      const int len = page_len(addr, static_cast<int>(env.rng() % 8), size);
      env.read(p, addr, len, size, kBurstIncr);
    }
  }
  env.drain();
  if (env.ddr.reads != misses) env.fault("read hits went to memory");
}

// Reset in mid-traffic, then an access offered in the first cycle after reset
void test_reset_mid_traffic(Env& env) {
  if (!bring_up(env, true, 2)) return;
  stress_knobs(env);
  TrafficShape shape;
  shape.lines = 512;
  shape.conflict_sets = 8;
  push_random(env, 100, shape);
  env.run(3000);
  env.note("reset with traffic in flight");
  env.reset(5);
  for (auto& bfm : env.port) bfm->knobs = PortKnobs{};
  auto rd = env.read(0, 0x5000, 3, 4, kBurstIncr);
  auto wr = env.write(1, 0x6000, 3, 4, kBurstIncr);
  if (!env.wait_done(rd) || !env.wait_done(wr)) return;
  env.note("first accesses accepted %llu and %llu cycles after reset",
           static_cast<unsigned long long>(rd->t_accept - env.reset_release),
           static_cast<unsigned long long>(wr->t_accept - env.reset_release));
  if (rd->t_issue != env.reset_release || wr->t_issue != env.reset_release) {
    env.fault("first accesses were not offered in the first cycle after reset");
  }
  env.drain();
  const uint32_t ctrl = env.apb_read(reg::kCtrl);
  if (ctrl != (2u << 1)) env.fault("CTRL not at its reset value after a mid-traffic reset");
  env.configure(true, 2);
  push_random(env, 60, shape);
  env.drain();
  env.readback();
}

// Memory-ready low: every access SLVERR, nothing on the manager port
void test_mem_not_ready(Env& env) {
  if (!bring_up(env, true, 2, false)) return;
  if (env.apb_read(reg::kStatus) & reg::kStatusMemReady) env.fault("STATUS.MEM_READY set");
  TrafficShape shape;
  shape.lines = 256;
  push_random(env, 40, shape);
  env.drain();
  if (env.ddr.reads || env.ddr.writes) env.fault("manager traffic while memory is not ready");
  env.set_mem_ready(true);
  env.run(10);
  if (!(env.apb_read(reg::kStatus) & reg::kStatusMemReady)) env.fault("STATUS.MEM_READY clear");
  push_random(env, 20, shape);
  env.drain();

  // Memory-ready falls with the block quiet: refused again, then served once it rises
  env.set_mem_ready(false);
  env.run(10);
  const uint64_t reads = env.ddr.reads;
  const uint64_t writes = env.ddr.writes;
  push_random(env, 10, shape);
  env.drain();
  if (env.ddr.reads != reads || env.ddr.writes != writes) {
    env.fault("manager traffic after memory-ready fell");
  }
  env.set_mem_ready(true);
  env.run(10);
  env.readback();
}

// Target: unloaded read hit latency
void test_perf_hit_latency(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 16; i++) lines.push_back(0x7000 + i * 3);
  warm(env, 0, lines);
  uint64_t worst = 0;
  uint64_t total = 0;
  for (uint64_t line : lines) {
    env.run(50);
    auto rd = env.read(0, line * kLineBytes, 3, 4, kBurstIncr, 1);
    if (!env.wait_done(rd)) return;
    const uint64_t latency = rd->t_first - rd->t_accept;
    worst = std::max(worst, latency);
    total += latency;
  }
  printf("MEASURE read hit latency: worst %llu cycles, mean %.1f (target at most 16)\n",
         static_cast<unsigned long long>(worst), static_cast<double>(total) / lines.size());
  if (worst > 16) env.fault("read hit latency above 16 cycles");
}

// Target: five ports of random 64-byte read hits get 90% of their R beats
void test_perf_hit_bandwidth(Env& env) {
  if (!bring_up(env, true, 2)) return;
  std::vector<uint64_t> lines;
  for (int i = 0; i < 2048; i++) lines.push_back(0x60000 + i);
  warm(env, 0, lines);
  for (int i = 0; i < 1600; i++) {
    for (int p = 0; p < kNumPorts; p++) {
      env.read(p, lines[env.rng() % lines.size()] * kLineBytes, 3, 4, kBurstIncr);
    }
  }
  env.run(500);
  std::vector<uint64_t> start;
  for (auto& bfm : env.port) start.push_back(bfm->r_beats());
  const uint64_t window = 4000;
  env.run(window);
  double worst = 1.0;
  for (int p = 0; p < kNumPorts; p++) {
    const double share = static_cast<double>(env.port[p]->r_beats() - start[p]) / window;
    printf("MEASURE port %d R-channel beats: %.1f%% of cycles\n", p, 100.0 * share);
    worst = std::min(worst, share);
  }
  printf("MEASURE five-port read hits: worst port %.1f%% (target at least 90%%)\n", 100.0 * worst);
  if (worst < 0.90) env.fault("read hit bandwidth below 90% on a port");
  env.drain();
}

// Target: two ports of streaming misses keep the memory R channel 85% busy
void test_perf_miss_stream(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 150;
  for (int i = 0; i < 160; i++) {
    for (int p = 0; p < 2; p++) {
      const uint64_t base = 0x4000000ULL * (p + 1);
      env.read(p, base + static_cast<uint64_t>(i) * 1024, 63, 4, kBurstIncr, i % 4);
    }
  }
  env.run(1500);
  const uint64_t start = env.ddr.r_busy;
  const uint64_t window = 6000;
  env.run(window);
  const double busy = static_cast<double>(env.ddr.r_busy - start) / window;
  printf("MEASURE streaming misses at 150-cycle latency: memory R channel busy %.1f%% "
         "(target at least 85%%), %llu reads outstanding at most\n",
         100.0 * busy, static_cast<unsigned long long>(env.ddr.max_reads_open));
  if (busy < 0.85) env.fault("memory read channel below 85% busy");
  env.drain();
}

// Capacity of one (slice, set): 16 lines stay, a 17th forces a miss, for 1, 2 and 4 slices
void test_slice_capacity(Env& env) {
  for (int slices_log2 = 0; slices_log2 <= 2; slices_log2++) {
    if (!bring_up(env, true, slices_log2)) return;
    const int target = (1 << slices_log2) - 1;
    const uint64_t set = 7 + 8 * slices_log2;
    std::vector<uint64_t> lines;
    for (uint64_t tag = 1; lines.size() < 17; tag++) {
      const uint64_t line = (tag << 9) | set;
      if (slice_of(line, slices_log2) == target) lines.push_back(line);
    }
    auto pass = [&](size_t count) {
      const uint64_t before = env.ddr.reads;
      for (size_t i = 0; i < count; i++) {
        auto rd = env.read(0, lines[i] * kLineBytes, 3, 4, kBurstIncr, 1);
        if (!env.wait_done(rd)) return -1;
      }
      return static_cast<int>(env.ddr.reads - before);
    };
    pass(16);
    const int kept = pass(16);
    pass(17);
    const int thrash = pass(17);
    env.note("%d slices: 16 lines of one slice and set re-read with %d misses, 17 with %d",
             1 << slices_log2, kept, thrash);
    if (kept != 0) env.fault("16 lines of one slice and set did not all stay");
    if (thrash < 1) env.fault("17 lines of one slice and set all stayed: slice hash differs");
  }
}

// Same-ID reads return in order across slices, hits behind misses
void test_same_id_order(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = 300;
  std::vector<uint64_t> hot;
  for (int i = 0; i < 8; i++) hot.push_back(0x700000 / kLineBytes + i);
  warm(env, 0, hot);
  for (int round = 0; round < 8; round++) {
    for (int i = 0; i < 8; i++) {
      const uint64_t miss = 0x900000 + static_cast<uint64_t>(round * 8 + i) * 0x1040;
      env.read(round % 5, miss, 3, 4, kBurstIncr, 9);
      env.read(round % 5, hot[i] * kLineBytes, 3, 4, kBurstIncr, 9);
      env.write(round % 5, miss + 0x40000, 0, 4, kBurstIncr, 9, 0, false);
      env.write(round % 5, hot[i] * kLineBytes + 16, 0, 4, kBurstIncr, 9, 0, false);
    }
  }
  env.drain();
  env.readback();
}

// Directed single accesses, one at a time, each waited for
void directed_steps(Env& env, bool enable) {
  if (!bring_up(env, enable, 2)) return;
  struct Step {
    const char* name;
    bool write;
    uint64_t addr;
    int len;
    int size;
    int burst;
    bool full;
    // Memory reads expected with the cache enabled, or -1 to skip
    int enabled_reads;
  };
  const uint64_t base = enable ? 0x100000 : 0x200000;
  const Step steps[] = {
      {"read miss, one line", false, base + 0x0000, 3, 4, kBurstIncr, true, 1},
      {"read hit of that line", false, base + 0x0000, 3, 4, kBurstIncr, true, 0},
      {"full-line write, absent line", true, base + 0x1000, 3, 4, kBurstIncr, true, 0},
      {"read of the written line", false, base + 0x1000, 3, 4, kBurstIncr, true, 0},
      {"partial write, absent line", true, base + 0x2010, 0, 4, kBurstIncr, false, -1},
      {"read of the partly written line", false, base + 0x2000, 3, 4, kBurstIncr, true, 0},
      {"partial write hit", true, base + 0x0008, 0, 3, kBurstIncr, true, 0},
      {"read after the partial write hit", false, base + 0x0000, 3, 4, kBurstIncr, true, 0},
      {"narrow unaligned read", false, base + 0x0005, 6, 1, kBurstIncr, true, 0},
      {"narrow write", true, base + 0x3003, 2, 0, kBurstIncr, true, 1},
      {"WRAP read of 4 beats", false, base + 0x4020, 3, 4, kBurstWrap, true, 1},
      {"WRAP write of 8 beats", true, base + 0x5040, 7, 3, kBurstWrap, true, 0},
      {"FIXED write of 4 beats", true, base + 0x6004, 3, 2, kBurstFixed, true, 1},
      {"FIXED read of 4 beats", false, base + 0x6004, 3, 2, kBurstFixed, true, 0},
      {"two-line INCR read", false, base + 0x7020, 3, 4, kBurstIncr, true, 2},
      {"two-line INCR write", true, base + 0x8020, 3, 4, kBurstIncr, true, 2},
      {"16-line INCR read", false, base + 0x9000, 63, 4, kBurstIncr, true, 16},
  };
  for (const Step& step : steps) {
    const uint64_t cycle = env.cycle;
    const uint64_t reads_before = env.ddr.reads;
    TxnPtr t = step.write
                   ? env.write(0, step.addr, step.len, step.size, step.burst, 5, 0, step.full)
                   : env.read(0, step.addr, step.len, step.size, step.burst, 5);
    if (!env.wait_done(t, 5000)) {
      env.fault(std::string("directed step hung: ") + step.name);
      return;
    }
    env.note("%s: %llu cycles", step.name, static_cast<unsigned long long>(env.cycle - cycle));
    if (!env.drain()) return;

    // Caching contract: hits read no memory, a disabled cache reads every touched line
    const int reads = static_cast<int>(env.ddr.reads - reads_before);
    const auto beats = burst_beats(step.addr, step.len, step.size, step.burst);
    const int lines = static_cast<int>(line_of(beats.back().addr) - line_of(beats.front().addr)) + 1;
    const int expect = enable ? step.enabled_reads : (step.write ? -1 : lines);
    if (expect >= 0 && reads != expect) {
      char buf[160];
      snprintf(buf, sizeof(buf), "%s: %d memory reads, expected %d with the cache %s", step.name,
               reads, expect, enable ? "enabled" : "disabled");
      env.fault(buf);
    }
  }

  // A write and a read of one line offered together
  auto wr = env.write(0, base + 0xA000, 3, 4, kBurstIncr, 6);
  auto rd = env.read(0, base + 0xA000, 3, 4, kBurstIncr, 7);
  if (!env.wait_done(wr, 5000) || !env.wait_done(rd, 5000)) {
    env.fault("directed step hung: full-line write and read of one line together");
    return;
  }
  env.drain();

  // A full-line write, a read on the same port and a narrow read on another, together
  for (int i = 0; i < 4; i++) {
    const uint64_t addr = base + 0xB000 + 0x40 * i;
    auto w = env.write(0, addr, 3, 4, kBurstIncr, 8 + i);
    auto r0 = env.read(0, addr, 3, 4, kBurstIncr, 16 + i);
    auto r4 = env.read(4, addr, 0, 3, kBurstIncr, 24 + i);
    if (!env.wait_done(w, 5000) || !env.wait_done(r0, 5000) || !env.wait_done(r4, 5000)) {
      env.fault("directed step hung: full-line write, read and narrow read of one line together");
      return;
    }
    env.drain();
  }
  env.readback();
}

void test_directed_disabled(Env& env) { directed_steps(env, false); }
void test_directed_enabled(Env& env) { directed_steps(env, true); }

// One port stops taking R and B: the other ports must still complete
void test_stalled_port(Env& env) {
  if (!bring_up(env, true, 2)) return;
  env.port[0]->knobs.r_stall = 100;
  env.port[0]->knobs.b_stall = 100;
  for (int p = 1; p < kNumPorts; p++) {
    env.port[p]->knobs.r_stall = 60;
    env.port[p]->knobs.b_stall = 60;
  }
  TrafficShape shape;
  shape.lines = 256;
  shape.conflict_sets = 4;
  shape.max_len = 31;
  push_random(env, 120, shape);
  const uint64_t start = env.cycle;
  bool others_done = false;
  while (!env.hung && env.cycle - start < 100000) {
    others_done = true;
    for (int p = 1; p < kNumPorts; p++) others_done = others_done && env.port[p]->idle();
    if (others_done) break;
    env.run(64);
  }
  env.note("other ports %s while port 0 stalled, port 0 holds %d reads and %d writes",
           others_done ? "finished" : "blocked", env.port[0]->reads_open(),
           env.port[0]->writes_open());
  if (!others_done && !env.hung) env.fault("a port that stops taking responses blocks the others");
  env.port[0]->knobs = PortKnobs{};
  if (!env.drain()) return;
  env.readback();
}

// Harness check on the design: DRAM changed behind the model must be reported
void test_backdoor(Env& env) {
  if (!bring_up(env, true, 2)) return;
  const uint64_t line = 0x123456;
  LineData data = env.ddr.read_line(line);
  data[5] ^= 0x01;
  env.ddr.write_line(line, data);
  env.read(0, line * kLineBytes, 3, 4, kBurstIncr);
  env.drain();
}

// Harness self-test on the behavioural memory
void test_selftest(Env& env) {
  env.set_mem_ready(false);
  env.reset();
  TrafficShape shape;
  shape.lines = 64;
  push_random(env, 10, shape);
  env.drain();
  env.set_mem_ready(true);
  env.run(10);
  stress_knobs(env);
  shape.max_len = 63;
  push_random(env, 200, shape);
  env.drain();
  check_dram(env);
  env.readback();
}

}  // namespace

std::map<std::string, TestFn>& extra_tests() {
  static std::map<std::string, TestFn> tests;
  return tests;
}

const std::map<std::string, TestFn>& test_registry() {
  static std::map<std::string, TestFn> tests = {
      {"smoke", test_smoke},
      {"smoke_enabled", test_smoke_enabled},
      {"directed_disabled", test_directed_disabled},
      {"directed_enabled", test_directed_enabled},
      {"regs", test_regs},
      {"rand_disabled", test_rand_disabled},
      {"rand_s1", test_rand_s1},
      {"rand_s2", test_rand_s2},
      {"rand_s4", test_rand_s4},
      {"rand_stress_s4", test_rand_stress_s4},
      {"rand_stress_disabled", test_rand_stress_disabled},
      {"rand_hot", test_rand_hot},
      {"slice_capacity", test_slice_capacity},
      {"same_id_order", test_same_id_order},
      {"rand_plru", test_rand_plru},
      {"rand_long", test_rand_long},
      {"rand_hot_masks", test_rand_hot_masks},
      {"masks_under_traffic", test_masks_under_traffic},
      {"mask_shrink_pending", test_mask_shrink_pending},
      {"mem_error_fill", test_mem_error_fill},
      {"dr5_disabled_writes", test_dr5_disabled_writes},
      {"dr1_fixed_writes", test_dr1_fixed_writes},
      {"rd_wr_same_line", test_rd_wr_same_line},
      {"slice_change", test_slice_change},
      {"five_port_hits", test_five_port_hits},
      {"reset_mid_traffic", test_reset_mid_traffic},
      {"mem_not_ready", test_mem_not_ready},
      {"perf_hit_latency", test_perf_hit_latency},
      {"perf_hit_bandwidth", test_perf_hit_bandwidth},
      {"perf_miss_stream", test_perf_miss_stream},
      {"selftest", test_selftest},
      {"backdoor", test_backdoor},
      {"stalled_port", test_stalled_port},
  };
  static const bool merged = [] {
    for (const auto& [name, fn] : corner_tests()) tests.emplace(name, fn);
    for (const auto& [name, fn] : extra_tests()) tests.emplace(name, fn);
    return true;
  }();
  (void)merged;
  return tests;
}
