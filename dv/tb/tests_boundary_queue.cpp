// Slice boundary: a write-back queued in the memory port

#include <cstdint>

#include "axi_util.h"
#include "test_util.h"

namespace {

using namespace tb;

constexpr int kLatency = 100;
constexpr int kSlowB = 300;

// BR1: with the cache disabled, a second write-back of Y waits in the memory port for the B of
// the first, and a write-back of X from the same slice queues behind it. A read of X issued
// after X's B must return X's data, so X must stay visible to the slice's hazard compare until
// it has entered the write table.
void test_br1_queued_write_back(Env& env) {
  if (!bring_up(env, false, 2)) return;
  env.ddr.knobs.lat_min = env.ddr.knobs.lat_max = kLatency;
  env.ddr.knobs.b_lat_min = env.ddr.knobs.b_lat_max = kSlowB;

  int cases = 0;
  int aimed = 0;
  for (int gap = 0; gap <= 16 && !env.hung; gap++) {
    const uint64_t y = line_in(2, 0, 40 + gap, 0x500 + static_cast<uint64_t>(gap));
    const uint64_t x = line_in(2, 0, 80 + gap, 0x600 + static_cast<uint64_t>(gap));
    const size_t log_from = env.ddr.write_log.size();

    // Y twice, then X, each acknowledged once it is in the slice's write-back buffer
    auto w0 = env.write(0, y * kLineBytes, 3, 4, kBurstIncr, 1, 0);
    if (!env.wait_done(w0)) return;
    auto w1 = env.write(1, y * kLineBytes, 3, 4, kBurstIncr, 2, 0);
    if (!env.wait_done(w1)) return;
    auto wx = env.write(2, x * kLineBytes, 3, 4, kBurstIncr, 3, 0);
    if (!env.wait_done(wx)) return;

    // Read X after its B, while its write-back still waits behind Y's
    env.run(static_cast<uint64_t>(gap));
    auto rd = env.read(3, x * kLineBytes, 3, 4, kBurstIncr, -1, 0);
    while (rd->t_accept == 0 && !env.hung) env.run(1);
    if (writes_of(env, x, log_from) == 0) aimed++;
    if (!env.drain()) return;
    cases++;
  }
  env.note("%d of %d reads of X were accepted before X's write-back reached DRAM", aimed, cases);
  if (aimed == 0 && !env.hung) env.fault("no read of X met its queued write-back: the test lost its aim");
  env.readback();
}

TestRegistrar reg_br1("br1_queued_write_back", test_br1_queued_write_back);

}  // namespace
