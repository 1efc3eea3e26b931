#include <algorithm>
#include <cstdio>
#include <sstream>
#include <utility>
#include <vector>

#include "Vmv_switch.h"
#include "ports.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"

namespace mv {

namespace {

// lossless class under test
constexpr int kLossless = 3;
// the flood takes the highest tier, so the lossless class backs up behind it
constexpr int kLossy = 7;

int queued_of_class(Env& env, int input, int cls) {
  int count = 0;
  for (const Frame& frame : env.rx(input).queue) count += (frame.bytes[0] & 7) == cls;
  return count;
}

// shared cells a class takes alone before the limit holds
int shared_limit(int pool, int alpha) {
  for (int64_t shared = 0; shared <= pool; ++shared)
    if (64 * shared >= (static_cast<int64_t>(pool - shared) << alpha)) return static_cast<int>(shared);
  return pool;
}

int default_pool(bool lossless, int headroom) {
  return kBufferCells - kClasses * (kBufferCells / 64) - (lossless ? headroom : 0);
}

// the six idle classes reserve what the pool must not hold, so the flood reaches its limits sooner
void shrink_pool(Env& env, int pool, int headroom) {
  int spare = std::max(0, kBufferCells - 2 * (kBufferCells / 64) - headroom - pool);
  int idle = 0;
  for (int cls = 0; cls < kClasses; ++cls) {
    if (cls == kLossless || cls == kLossy) continue;
    int share = spare / (kClasses - 2) + (idle == 0 ? spare % (kClasses - 2) : 0);
    env.set_reserved_min(cls, share);
    ++idle;
  }
}

int pool_cells(Env& env, int headroom) {
  int reserved = 0;
  for (int cls = 0; cls < kClasses; ++cls) reserved += env.shadow().reserved_min[cls];
  return std::max(0, kBufferCells - reserved - headroom);
}

void configure_lossless(Env& env, int headroom, int alpha_lossless, int alpha_lossy) {
  env.set_lossless(bit(kLossless));
  env.set_headroom(kLossless, headroom);
  env.set_alpha(kLossless, alpha_lossless);
  env.set_alpha(kLossy, alpha_lossy);
  env.apply_config();
}

struct LosslessTally {
  uint64_t offered = 0;
  uint64_t lost = 0;
  uint64_t lossy_offered = 0;
  uint64_t lossy_dropped = 0;
};

LosslessTally tally(Env& env, const std::vector<uint64_t>& lossless, const std::vector<uint64_t>& lossy) {
  LosslessTally result;
  for (uint64_t tag : lossless) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.first_cycle < 0) continue;
    ++result.offered;
    uint64_t wanted = cell.header.multicast ? cell.header_sets.front() : bit(cell.header.dest);
    if (cell.departed != wanted) {
      ++result.lost;
      if (result.lost <= 10)
        env.model().error("lossless cell %llu from input %d class %d left on 0x%llx, expected 0x%llx",
                          static_cast<unsigned long long>(tag), cell.input, cell.header.cls,
                          static_cast<unsigned long long>(cell.departed), static_cast<unsigned long long>(wanted));
    }
  }
  for (uint64_t tag : lossy) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.first_cycle < 0) continue;
    ++result.lossy_offered;
    result.lossy_dropped += cell.departed == 0;
  }
  return result;
}

// xoff of one class in phases 2 and 3 of the slot that starts with the copy of an apply
std::pair<bool, bool> apply_xoff(Env& env, int input, int cls) {
  ApbResult result = env.access(true, reg::kCtrl, reg::kCtrlApply);
  if (result.error) env.model().error("CTRL.APPLY write returned pslverr");
  env.model().apply(env.shadow(), result.done_cycle);
  int64_t copy = env.model().next_slot_start(result.done_cycle + 1);
  env.run(copy + 2 - env.cycle());
  bool before = (env.xoff_bits(input) >> cls) & 1;
  env.step();
  bool after = (env.xoff_bits(input) >> cls) & 1;
  return {before, after};
}

int finish_flow(Env& env, bool no_drops) {
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.check_quiescent();
  env.check_counters();
  uint32_t may = reg::kIntLosslessDrop * (env.model().possible_lossless_drops() != 0);
  uint32_t must = 0;
  CounterExpectation counters = env.model().counters();
  if (counters.known_lossless_drops) must |= reg::kIntLosslessDrop;
  env.check_int_status(must, may);
  return env.finish(no_drops);
}

}  // namespace

// a lossy flood and a lossless class on the same inputs, the line card acting on xoff after a delay

int scenario_flow_flood(Env& env, Options& options) {
  int slots = options.integer("slots", 3000);
  int delay_slots = options.integer("delay_slots", 8);
  int delay_cycles = options.integer("delay_cycles", delay_slots * kSlot);
  int headroom = options.integer("headroom", kBufferCells / 64);
  int alpha_lossless = options.integer("alpha_lossless", 6);
  int alpha_lossy = options.integer("alpha_lossy", 6);
  int pool = options.integer("pool", -1);
  double lossless_load = options.number("lossless_load", 0.2);
  std::string lossless_dest = options.text("lossless_dest", "hot");
  int lone_input = options.integer("lone_input", -1);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  if (pool >= 0) shrink_pool(env, pool, headroom);
  configure_lossless(env, headroom, alpha_lossless, alpha_lossy);
  for (int input = 0; input < kPorts; ++input) env.rx(input).xoff_delay = delay_cycles;
  env.set_rx_gap(0.0);
  const int hot = 0;

  std::vector<uint64_t> lossless;
  std::vector<uint64_t> lossy;
  int64_t xoff_slots = 0;
  int64_t xoff_rises = 0;
  std::vector<int> xoff_before(kPorts, 0);
  std::vector<std::vector<uint8_t>> xoff_at(kPorts);
  int64_t first_slot = -1;
  bool flooding = true;
  env.per_slot = [&] {
    if (first_slot < 0) first_slot = env.slot();
    for (int input = 0; input < kPorts; ++input) {
      xoff_at[input].push_back(static_cast<uint8_t>((env.xoff_bits(input) >> kLossless) & 1));
      if (flooding && input != lone_input && queued_of_class(env, input, kLossy) < 2)
        lossy.push_back(env.send(input, unicast(hot, kLossy)));
      if (flooding && env.random().chance(lossless_load)) {
        int output = lossless_dest == "hot" ? hot : env.random().below(kPorts);
        lossless.push_back(env.send(input, unicast(output, kLossless)));
      }
      int high = (env.xoff_bits(input) >> kLossless) & 1;
      xoff_slots += high;
      xoff_rises += high && !xoff_before[input];
      xoff_before[input] = high;
    }
  };
  env.run(static_cast<int64_t>(slots) * kSlot);
  flooding = false;
  const int64_t flood_end = env.cycle();
  for (int input = 0; input < kPorts; ++input) {
    // unstarted lossy cells are withdrawn, lossless ones stay to be sent when xoff falls
    RxSource& source = env.rx(input);
    bool started = source.in_cell || source.beat > 0 || source.presenting;
    std::deque<Frame> kept;
    for (size_t index = 0; index < source.queue.size(); ++index)
      if ((index == 0 && started) || (source.queue[index].bytes[0] & 7) == kLossless)
        kept.push_back(source.queue[index]);
    source.queue.swap(kept);
  }

  // xoff is still followed until the last lossless cell has started
  env.run_until([&] { return env.sources_idle(); }, drain_limit(), "the held lossless cells to start");
  env.per_slot = nullptr;
  env.drain(drain_limit());
  int64_t lost_after_flood = 0;
  for (uint64_t tag : lossless) {
    const CellRecord& cell = env.model().record(tag);
    lost_after_flood += cell.first_cycle >= flood_end && cell.departed == 0;
  }

  // lossless cells started in a slot that began with xoff high, in all and in the worst pause of any input
  int64_t started_paused = 0;
  int64_t worst_pause = 0;
  std::vector<std::vector<int>> starts(kPorts);
  for (int input = 0; input < kPorts; ++input) starts[input].assign(xoff_at[input].size(), 0);
  for (uint64_t tag : lossless) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.first_cycle < 0) continue;
    int64_t index = (cell.first_cycle - env.slot_origin()) / kSlot - first_slot;
    if (index >= 0 && index < static_cast<int64_t>(starts[cell.input].size())) ++starts[cell.input][index];
  }
  for (int input = 0; input < kPorts; ++input) {
    int64_t pause = 0;
    for (size_t index = 0; index < starts[input].size(); ++index) {
      if (!xoff_at[input][index]) {
        pause = 0;
        continue;
      }
      pause += starts[input][index];
      started_paused += starts[input][index];
      worst_pause = std::max(worst_pause, pause);
    }
  }

  LosslessTally result = tally(env, lossless, lossy);
  std::printf(
      "RESULT %s build=%s slots=%d delay_cycles=%d headroom=%d pool=%d alpha=%d,%d lossless_offered=%llu "
      "lossless_lost=%llu lost_after_flood=%lld lossy_offered=%llu lossy_dropped=%llu xoff_input_slots=%lld "
      "xoff_rises=%lld started_paused=%lld worst_pause=%lld xoff_checks=%llu xoff_must_high=%llu\n",
      env.test_name.c_str(), kBuildName, slots, delay_cycles, headroom, pool_cells(env, headroom), alpha_lossless,
      alpha_lossy, static_cast<unsigned long long>(result.offered), static_cast<unsigned long long>(result.lost),
      static_cast<long long>(lost_after_flood), static_cast<unsigned long long>(result.lossy_offered),
      static_cast<unsigned long long>(result.lossy_dropped), static_cast<long long>(xoff_slots),
      static_cast<long long>(xoff_rises), static_cast<long long>(started_paused), static_cast<long long>(worst_pause),
      static_cast<unsigned long long>(env.model().xoff_checks()),
      static_cast<unsigned long long>(env.model().xoff_must_high()));
  if (result.lossy_dropped == 0) env.model().error("the lossy flood lost nothing, so the buffer never filled");
  if (xoff_slots == 0) env.model().error("xoff never rose for the lossless class, so the case was not exercised");
  if (result.offered == 0) env.model().error("no lossless cell was offered");
  return finish_flow(env, false);
}

// the lossless class drains to zero under a lossy flood that leaves no free pool, and its xoff falls

int scenario_flow_drain_xon(Env& env, Options& options) {
  int cells = options.integer("cells", 80);
  int hysteresis = options.integer("hysteresis", 100);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_xon_hyst(hysteresis);
  configure_lossless(env, kBufferCells / 64, 6, 15);
  const int input = 0;
  const int lossless_out = 1;
  const int lossy_out = 2;
  env.tx(lossless_out).ready_probability = 0;
  env.tx(lossy_out).ready_probability = 0;
  env.set_rx_gap(0.0);

  std::vector<uint64_t> lossless;
  std::vector<uint64_t> lossy;
  // the stalled egress buffer takes E cells, the rest stay in the input buffer
  for (int index = 0; index < cells + kEgressCells; ++index)
    lossless.push_back(env.send(input, unicast(lossless_out, kLossless)));
  env.per_slot = [&] {
    if (queued_of_class(env, input, kLossy) < 2) lossy.push_back(env.send(input, unicast(lossy_out, kLossy)));
  };
  env.run_until([&] { return (env.xoff_bits(input) >> kLossless) & 1; }, static_cast<int64_t>(kBufferCells) * 4 * kSlot,
                "xoff of the lossless class");
  env.run(static_cast<int64_t>(kBufferCells) * 2 * kSlot);
  uint32_t used = buf_used(env, input);
  std::printf("RESULT %s BUF_USED=%u with the lossless class paused under the flood\n", env.test_name.c_str(), used);

  // With the line card held, clearing LOSSLESS lowers xoff in phase 3 of the slot of the copy, and setting it again
  // raises xoff in the same phase, because nothing has been freed and the class is still at its limit.
  env.set_rx_gap(1.0);
  uint32_t marks = env.shadow().lossless;
  env.set_lossless(marks & ~static_cast<uint32_t>(bit(kLossless)));
  std::pair<bool, bool> cleared = apply_xoff(env, input, kLossless);
  env.set_lossless(marks);
  std::pair<bool, bool> restored = apply_xoff(env, input, kLossless);
  env.set_rx_gap(0.0);
  if (!cleared.first || cleared.second)
    env.model().error("xoff[%d][%d] is %d in phase 2 and %d in phase 3 of the slot of an apply that clears LOSSLESS, "
                      "expected 1 and 0",
                      input, kLossless, cleared.first, cleared.second);
  if (restored.first || !restored.second)
    env.model().error("xoff[%d][%d] is %d in phase 2 and %d in phase 3 of the slot of an apply that sets LOSSLESS on "
                      "the class at its limit, expected 0 and 1",
                      input, kLossless, restored.first, restored.second);

  env.tx(lossless_out).ready_probability = 1;
  env.run_until(
      [&] {
        if (queued_of_class(env, input, kLossless) > 0) return false;
        for (uint64_t tag : lossless)
          if (env.model().record(tag).departed == 0) return false;
        return true;
      },
      static_cast<int64_t>(cells + kEgressCells) * 8 * kSlot + 40000, "every lossless cell to leave");
  env.run(3 * kSlot);
  if ((env.xoff_bits(input) >> kLossless) & 1)
    env.model().error("xoff[%d][%d] still high with the class drained under the lossy flood", input, kLossless);
  env.run(20 * kSlot);
  if ((env.xoff_bits(input) >> kLossless) & 1)
    env.model().error("xoff[%d][%d] high 20 slots after the class drained", input, kLossless);

  env.per_slot = nullptr;
  env.withdraw(input);
  env.tx(lossy_out).ready_probability = 1;
  LosslessTally result = tally(env, lossless, lossy);
  std::printf("RESULT %s lossless_offered=%llu lossless_lost=%llu\n", env.test_name.c_str(),
              static_cast<unsigned long long>(result.offered), static_cast<unsigned long long>(result.lost));
  return finish_flow(env, false);
}

// a fanout-8 lossless cell arrives at the threshold while xoff is asserted

int scenario_flow_fanout8(Env& env, Options& options) {
  int alpha = options.integer("alpha", 6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  int headroom = kBufferCells / 64;
  configure_lossless(env, headroom, alpha, 6);
  const int input = 0;
  const int group = 21;
  int fanout = std::min(8, kPorts);
  uint64_t bitmap = 0;
  for (int output = 0; output < fanout; ++output) bitmap |= bit(output);
  env.write_group(group, bitmap);
  for (int output = 0; output < fanout; ++output) env.tx(output).ready_probability = 0;
  env.set_rx_gap(0.0);

  std::vector<uint64_t> lossless;
  for (int index = 0; index < kBufferCells; ++index) lossless.push_back(env.send(input, multicast(group, kLossless)));
  env.run_until([&] { return (env.xoff_bits(input) >> kLossless) & 1; }, static_cast<int64_t>(kBufferCells) * 3 * kSlot,
                "xoff of the lossless class");
  env.run(40 * kSlot);
  uint32_t before = buf_used(env, input);
  int limit = kBufferCells / 64 + shared_limit(default_pool(true, headroom), alpha);
  std::printf("RESULT %s BUF_USED=%u at xoff, limit %d\n", env.test_name.c_str(), before, limit);
  if (static_cast<int>(before) < limit || static_cast<int>(before) > limit + 2)
    env.model().error("BUF_USED[%d] reads %u with xoff asserted, expected the limit %d plus at most 2 cells", input,
                      before, limit);

  // the line card misses the pause for exactly one more cell
  RxSource& source = env.rx(input);
  if (source.in_cell || source.beat > 0 || source.presenting)
    env.model().error("the line card is inside a cell with xoff asserted for 40 slots");
  env.rx(input).xoff_delay = -1;
  uint64_t late = source.queue.front().tag;
  env.run_until([&] { return env.model().record(late).first_cycle >= 0; }, 200 * kSlot, "the late fanout-8 cell");
  env.rx(input).xoff_delay = 0;
  env.run_until([&] { return env.model().record(late).last_cycle >= 0; }, 200 * kSlot, "the late fanout-8 cell");
  env.run(4 * kSlot);
  uint32_t after = buf_used(env, input);
  if (after != before + 1)
    env.model().error("BUF_USED[%d] went from %u to %u for one fanout-%d cell in the headroom", input, before, after,
                      fanout);
  if (!((env.xoff_bits(input) >> kLossless) & 1)) env.model().error("xoff fell while the class was over its limit");

  env.rx(input).xoff_delay = 0;
  for (int output = 0; output < fanout; ++output) env.tx(output).ready_probability = 1;
  env.drain(drain_limit());
  const CellRecord& cell = env.model().record(late);
  if (cell.departed != bitmap)
    env.model().error("the fanout-%d cell that arrived during xoff left on 0x%llx, expected 0x%llx", fanout,
                      static_cast<unsigned long long>(cell.departed), static_cast<unsigned long long>(bitmap));
  tally(env, lossless, {});
  return finish_flow(env, true);
}

// the dynamic threshold at the smallest and largest alpha, lossy and lossless

int scenario_flow_alpha(Env& env, Options& options) {
  std::string alphas = options.text("alphas", "0,15");
  int delay_slots = options.integer("delay_slots", 8);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  std::vector<int> values;
  std::stringstream stream(alphas);
  for (std::string item; std::getline(stream, item, ',');) values.push_back(std::stoi(item));
  const int input = 0;
  const int output = 1;
  int reserved = kBufferCells / 64;
  int headroom = kBufferCells / 64;
  env.set_rx_gap(0.0);

  for (int alpha : values) {
    env.set_lossless(0);
    env.set_alpha(kLossy, alpha);
    env.apply_config();
    env.tx(output).ready_probability = 0;
    int limit = reserved + shared_limit(default_pool(false, 0), alpha);
    for (int index = 0; index < limit + kEgressCells + 40; ++index) env.send(input, unicast(output, kLossy));
    wait_received(env, static_cast<int64_t>(limit + kEgressCells + 100) * 3 * kSlot);
    env.run(20 * kSlot);
    uint32_t used = buf_used(env, input);
    std::printf("RESULT %s lossy alpha=%d limit=%d BUF_USED=%u\n", env.test_name.c_str(), alpha, limit, used);
    if (static_cast<int>(used) != limit)
      env.model().error("lossy class at ALPHA %d holds %u cells, the limit is %d", alpha, used, limit);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());
  }

  std::vector<uint64_t> lossless;
  for (int alpha : values) {
    configure_lossless(env, headroom, alpha, 6);
    env.rx(input).xoff_delay = delay_slots * kSlot;
    env.tx(output).ready_probability = 0;
    int limit = reserved + shared_limit(default_pool(true, headroom), alpha);
    for (int index = 0; index < limit + kEgressCells + 100; ++index)
      lossless.push_back(env.send(input, unicast(output, kLossless)));
    env.run_until([&] { return (env.xoff_bits(input) >> kLossless) & 1; },
                  static_cast<int64_t>(limit + kEgressCells + 100) * 3 * kSlot, "xoff of the lossless class");
    env.run(static_cast<int64_t>(delay_slots + 20) * kSlot);
    uint32_t used = buf_used(env, input);
    std::printf("RESULT %s lossless alpha=%d limit=%d BUF_USED=%u\n", env.test_name.c_str(), alpha, limit, used);
    if (static_cast<int>(used) < limit || static_cast<int>(used) > limit + headroom)
      env.model().error("lossless class at ALPHA %d holds %u cells while paused, expected %d to %d", alpha, used, limit,
                        limit + headroom);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());
  }
  tally(env, lossless, {});
  return finish_flow(env, false);
}

// xoff of a fenced input shows the active lossless marks, whatever its counts, until reset

int scenario_flow_fenced(Env& env, Options& options) {
  int slots = options.integer("slots", 200);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 1;
  const int running = 0;
  const int stalled = 2;
  const int held = kPorts - 1;
  const int group = 9;
  // class 3 is paused when the fence comes, class 5 is lossless and idle, class 7 is lossy
  const int idle_lossless = 5;
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  env.set_lossless(static_cast<uint32_t>(bit(kLossless) | bit(idle_lossless)));
  env.apply_config();
  env.set_rx_gap(0.0);
  env.rx(victim).xoff_delay = 0;

  // class 3 of the victim reaches its limit behind a stalled output
  env.tx(stalled).ready_probability = 0;
  int limit = kBufferCells / 64 + shared_limit(default_pool(true, kBufferCells / 64) - kBufferCells / 64, 6);
  for (int index = 0; index < limit + kEgressCells + 40; ++index) env.send(victim, unicast(stalled, kLossless));
  env.run_until([&] { return (env.xoff_bits(victim) >> kLossless) & 1; },
                static_cast<int64_t>(limit + kEgressCells + 40) * 3 * kSlot, "xoff of the lossless class");
  env.run(8 * kSlot);
  uint32_t used = buf_used(env, victim);
  std::printf("RESULT %s class %d paused at BUF_USED=%u, xoff 0x%02x before the error\n", env.test_name.c_str(),
              kLossless, used, env.xoff_bits(victim));

  // a double-bit error in the count of a fanout-2 cell, read back when its first copy is served
  fill_egress(env, running, running, held, group, 0);
  env.inject_error(victim, reg::kMemRefCount, true);
  int64_t injected = env.cycle();
  env.send(victim, multicast(group, 0));

  // FENCED is read back to back, so the first read that shows the fence is at most one access after it rose
  int64_t fenced_at = -1;
  int64_t limit_cycle = env.cycle() + static_cast<int64_t>(kBufferCells) * 4 * kSlot;
  while (env.cycle() < limit_cycle) {
    ApbResult result = env.access(false, reg::kFenced, 0);
    if (result.error) env.model().error("FENCED read returned pslverr");
    if (result.data & bit(victim)) {
      fenced_at = result.done_cycle;
      break;
    }
  }
  if (fenced_at < 0) {
    env.model().error("FENCED never named input %d after the double-bit error", victim);
    return env.finish(false);
  }
  env.model().fence_seen(victim, fenced_at);
  env.withdraw(victim);
  env.tx(held).ready_probability = 1;
  std::printf("RESULT %s fenced %lld cycles after the injection, xoff 0x%02x\n", env.test_name.c_str(),
              static_cast<long long>(fenced_at - injected), env.xoff_bits(victim));

  // the fenced input keeps taking and dropping cells of every class while the marks change under it
  env.rx(victim).xoff_delay = -1;
  std::vector<uint32_t> marks = {static_cast<uint32_t>(bit(kLossless) | bit(6)), 0u, static_cast<uint32_t>(bit(kLossy)),
                                 static_cast<uint32_t>(bit(kLossless) | bit(idle_lossless))};
  std::vector<uint64_t> dropped;
  for (uint32_t mask : marks) {
    for (int index = 0; index < 8; ++index) dropped.push_back(env.send(victim, unicast(running, index % kClasses)));
    env.run(slots / 4 * kSlot);
    env.set_lossless(mask);
    env.apply_config();
    env.run(2 * kSlot);
    std::printf("RESULT %s LOSSLESS 0x%02x applied while fenced, xoff 0x%02x\n", env.test_name.c_str(), mask,
                env.xoff_bits(victim));
  }
  env.run(slots / 4 * kSlot);

  env.tx(stalled).ready_probability = 1;
  env.per_slot = nullptr;
  env.drain(drain_limit());
  for (uint64_t tag : dropped)
    if (env.model().record(tag).departed != 0) env.model().error("a cell offered to the fenced input was transmitted");
  env.check_quiescent();
  env.check_counters();
  uint32_t may = reg::kIntCorrected | reg::kIntLosslessDrop;
  env.check_int_status(reg::kIntUncorrectable, may);

  // after reset the input follows its counts again
  env.reset(3);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  if (env.xoff_bits(victim) != 0) env.model().error("xoff[%d] reads 0x%02x after reset", victim, env.xoff_bits(victim));
  std::vector<uint64_t> after;
  for (int output = 0; output < kPorts; ++output) after.push_back(env.send(victim, unicast(output, kLossy)));
  env.drain(drain_limit());
  for (uint64_t tag : after)
    if (env.model().record(tag).departed == 0) env.model().error("the input did not recover after reset");
  std::printf("RESULT %s fenced-input xoff checked on %llu input cycles\n", env.test_name.c_str(),
              static_cast<unsigned long long>(env.model().xoff_tally().fenced));
  if (env.model().xoff_tally().fenced == 0) env.model().error("xoff of the fenced input was never checked");
  return env.finish(false);
}

}  // namespace mv
