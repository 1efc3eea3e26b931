#include <algorithm>
#include <cstdio>
#include <functional>
#include <sstream>
#include <utility>
#include <vector>

#include "../model/admission.h"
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

int finish_flow(Env& env, bool no_drops, bool every_counter = true) {
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.check_quiescent();
  if (every_counter) env.check_counters();
  else env.check_marked_counters();
  uint32_t may = reg::kIntLosslessDrop * (env.model().possible_lossless_drops() != 0);
  uint32_t must = 0;
  CounterExpectation counters = env.model().counters();
  if (counters.known_lossless_drops) must |= reg::kIntLosslessDrop;
  env.check_int_status(must, may);
  return env.finish(no_drops);
}

// xoff of one class, sampled in every cycle that the scenario runs
struct XoffTrace {
  Env& env;
  int input;
  int cls;
  int64_t start;
  std::vector<uint8_t> level;

  XoffTrace(Env& environment, int port, int lossless)
      : env(environment), input(port), cls(lossless), start(environment.cycle()) {}
  void step() {
    level.push_back(static_cast<uint8_t>((env.xoff_bits(input) >> cls) & 1));
    env.step();
  }
  void run(int64_t cycles) {
    for (int64_t index = 0; index < cycles; ++index) step();
  }
  bool run_until(const std::function<bool()>& done, int64_t limit, const char* what) {
    int64_t begin = env.cycle();
    while (!done()) {
      if (env.cycle() - begin > limit) {
        env.model().error("timed out after %lld cycles waiting for %s", static_cast<long long>(limit), what);
        return false;
      }
      step();
    }
    return true;
  }
  uint32_t read(uint32_t address) {
    while (env.access_busy()) step();
    env.start_access(false, address, 0);
    while (env.access_busy()) step();
    if (env.last_access().error) env.model().error("read of 0x%03x returned pslverr", address);
    return env.last_access().data;
  }
  bool at(int64_t cycle) const { return level[static_cast<size_t>(cycle - start)] != 0; }
  int64_t end() const { return start + static_cast<int64_t>(level.size()); }
};

struct Admission {
  uint64_t tag;
  int64_t first;
  int cls;
  Charge charge;
};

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
  // ECT on every cell, the lossless class marked above MARK_MIN, and its reserved cells
  bool ect = options.integer("ect", 0) != 0;
  int mark_min = options.integer("mark_min", -1);
  int reserved = options.integer("reserved", -1);
  int least_paused_marks = options.integer("least_paused_marks", 1);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  if (pool >= 0) shrink_pool(env, pool, headroom);
  if (reserved >= 0) env.set_reserved_min(kLossless, reserved);
  if (mark_min >= 0) {
    env.write(reg::kMarkCfg + 4 * kLossless, reg::mark_cfg(mark_min, 0, 0));
    env.write(reg::kMarkEnable, bit(kLossless));
  }
  configure_lossless(env, headroom, alpha_lossless, alpha_lossy);
  auto with_ect = [&](Header header) {
    header.ect = ect;
    return header;
  };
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
        lossy.push_back(env.send(input, with_ect(unicast(hot, kLossy))));
      if (flooding && env.random().chance(lossless_load)) {
        int output = lossless_dest == "hot" ? hot : env.random().below(kPorts);
        lossless.push_back(env.send(input, with_ect(unicast(output, kLossless))));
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
  if (mark_min < 0) return finish_flow(env, false);

  // the copies of the paused class that left while xoff was high throughout their dequeue window must be marked
  env.model().mark_judge();
  const MarkTally& marks = env.model().mark_tally();
  std::printf("RESULT %s MARK_MIN %d, copies marked for the pause %llu, ECT copies %llu, marked %llu\n",
              env.test_name.c_str(), mark_min, static_cast<unsigned long long>(marks.required_pause),
              static_cast<unsigned long long>(marks.copies), static_cast<unsigned long long>(marks.marked));
  if (marks.required_pause < static_cast<uint64_t>(least_paused_marks))
    env.model().error("%llu copies left with xoff high throughout their dequeue window, the case needs %d",
                      static_cast<unsigned long long>(marks.required_pause), least_paused_marks);
  return finish_flow(env, false, false);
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

// xoff of a lossless class sharing its input with a lossy class, against counts kept by the admission rules. Both
// outputs of the input are held behind egress buffers full of another input's cells, so no cell of the input is freed
// until the case lets one go.

int scenario_flow_xoff_exact(Env& env, Options& options) {
  std::string stimulus = options.text("stimulus", "flood");
  int slots = options.integer("slots", 600);
  int delay_cycles = options.integer("delay_cycles", 12 * kSlot);
  int headroom = options.integer("headroom", kBufferCells / 64);
  int alpha_lossless = options.integer("alpha_lossless", 6);
  int alpha_lossy = options.integer("alpha_lossy", 15);
  int hysteresis = options.integer("hysteresis", 8);
  int pool = options.integer("pool", -1);
  double lossless_load = options.number("lossless_load", 0.3);
  int step_slots = options.integer("step_slots", 24);
  if (!options.all_used()) return 1;
  bool planned = stimulus == "planned";
  if (!planned && stimulus != "flood") {
    env.model().error("stimulus=%s is neither flood nor planned", stimulus.c_str());
    return env.finish(false);
  }

  wait_sweep(env);
  const int input = 0;
  const int filler = 1;
  const int lossy_out = 1;
  const int lossless_out = 2;
  // tier 0, so the cells of the input pass the filler cells in the egress buffers
  const int filler_class = 0;
  if (pool >= 0) shrink_pool(env, pool, headroom);
  env.set_xon_hyst(hysteresis);
  configure_lossless(env, headroom, alpha_lossless, alpha_lossy);
  env.set_rx_gap(0.0);
  const ActiveConfig config = env.shadow();

  // fill both egress buffers, with spare filler cells to take any room that opens before the case lets a cell go
  env.tx(lossy_out).ready_probability = 0;
  env.tx(lossless_out).ready_probability = 0;
  for (int index = 0; index < kEgressCells + 4; ++index) {
    env.send(filler, unicast(lossy_out, filler_class));
    env.send(filler, unicast(lossless_out, filler_class));
  }
  wait_received(env, static_cast<int64_t>(2 * kEgressCells + 100) * 2 * kSlot);
  env.run(100 * kSlot);
  std::vector<int64_t> leaves;
  env.on_departure = [&](int output, uint64_t, int64_t) {
    if (output == lossless_out) leaves.push_back(env.cycle());
  };

  // stimulus
  XoffTrace trace(env, input, kLossless);
  std::vector<uint64_t> sent;
  bool both_planned = false;
  if (planned) {
    // Lossless cells go first until two lossy admissions would reach the limit, so that the admission that reaches it
    // is lossy and the headroom cells after it leave the class at its XON point once they are freed.
    AdmissionLedger plan(config);
    std::vector<int> order(static_cast<size_t>(config.reserved_min[kLossy]), kLossy);
    for (size_t index = 0; index < order.size(); ++index) plan.offer(kLossy);
    for (int guard = 0; guard < kBufferCells; ++guard) {
      AdmissionLedger trial = plan;
      trial.offer(kLossless);
      trial.offer(kLossy);
      trial.offer(kLossy);
      if (trial.at_limit(kLossless)) break;
      plan.offer(kLossless);
      order.push_back(kLossless);
    }
    for (int guard = 0; guard < 8 && !plan.at_limit(kLossless); ++guard) {
      plan.offer(kLossy);
      order.push_back(kLossy);
    }
    both_planned = plan.at_limit(kLossless) && plan.at_xon(kLossless) && order.back() == kLossy;
    for (int index = 0; index < headroom; ++index) {
      plan.offer(kLossless);
      order.push_back(kLossless);
    }
    env.rx(input).xoff_delay = -1;
    for (int cls : order) sent.push_back(env.send(input, unicast(cls == kLossy ? lossy_out : lossless_out, cls)));
    trace.run_until([&] { return env.sources_idle(); }, static_cast<int64_t>(order.size() + 100) * 2 * kSlot,
                    "the planned cells");
  } else {
    env.rx(input).xoff_delay = delay_cycles;
    env.per_slot = [&] {
      if (queued_of_class(env, input, kLossy) < 2) sent.push_back(env.send(input, unicast(lossy_out, kLossy)));
      if (env.random().chance(lossless_load)) sent.push_back(env.send(input, unicast(lossless_out, kLossless)));
    };
    trace.run(static_cast<int64_t>(slots) * kSlot);
    env.per_slot = nullptr;
    env.withdraw(input);
    trace.run_until([&] { return env.sources_idle(); }, 4 * kSlot, "the last started cell");
  }
  trace.run(4 * kSlot);

  // the admission rules in first-beat order
  std::vector<Admission> admissions;
  for (uint64_t tag : sent) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.first_cycle >= 0) admissions.push_back({tag, cell.first_cycle, cell.header.cls, Charge::Drop});
  }
  std::sort(admissions.begin(), admissions.end(),
            [](const Admission& a, const Admission& b) { return a.first < b.first; });
  AdmissionLedger ledger(config);
  std::vector<bool> after(admissions.size(), false);
  int rise = -1;
  bool both_at_rise = false;
  int64_t rise_use = 0;
  int64_t rise_shared = 0;
  int64_t rise_free = 0;
  int64_t rise_xon = 0;
  for (size_t index = 0; index < admissions.size(); ++index) {
    bool before = ledger.xoff(kLossless);
    admissions[index].charge = ledger.offer(admissions[index].cls);
    after[index] = ledger.xoff(kLossless);
    if (after[index] && !before && rise < 0) {
      rise = static_cast<int>(index);
      both_at_rise = ledger.at_xon(kLossless);
      rise_use = ledger.use(kLossless);
      rise_shared = ledger.shared(kLossless);
      rise_free = ledger.free_pool();
      rise_xon = ledger.xon_point(kLossless);
    }
  }
  uint32_t used = trace.read(reg::kBufUsed + 4 * input) & 0xFFFF;
  if (used != ledger.total())
    env.model().error("BUF_USED[%d] reads %u with no cell of the input freed, the admission rules give %lld", input, used,
                      static_cast<long long>(ledger.total()));
  if (rise < 0) {
    env.model().error("class %d never reached its limit, so xoff was not exercised", kLossless);
    env.tx(lossy_out).ready_probability = 1;
    env.tx(lossless_out).ready_probability = 1;
    env.on_departure = nullptr;
    return finish_flow(env, false);
  }
  const Admission& reach = admissions[static_cast<size_t>(rise)];
  std::printf("RESULT %s build=%s stimulus=%s reached the limit with a class %d admission (first beat at cycle %lld): "
              "use %lld, shared %lld, free pool %lld, XON point %lld, XON_HYST %d, also at the XON point %s\n",
              env.test_name.c_str(), kBuildName, stimulus.c_str(), reach.cls, static_cast<long long>(reach.first),
              static_cast<long long>(rise_use), static_cast<long long>(rise_shared), static_cast<long long>(rise_free),
              static_cast<long long>(rise_xon), hysteresis, both_at_rise ? "yes" : "no");
  if (planned && (!both_planned || !both_at_rise || reach.cls != kLossy))
    env.model().error("the planned cells did not bring class %d to its limit and its XON point with one lossy admission",
                      kLossless);

  // with no free at the input, xoff changes only at an admission, in the third cycle after its first beat
  const int64_t admit_end = trace.end();
  uint64_t mismatches = 0;
  size_t next = 0;
  bool expected = false;
  const Admission* last = nullptr;
  for (int64_t cycle = trace.start; cycle < admit_end; ++cycle) {
    while (next < admissions.size() && admissions[next].first + kXoffAdmitLatency <= cycle) {
      expected = after[next];
      last = &admissions[next];
      ++next;
    }
    if (trace.at(cycle) == expected) continue;
    if (++mismatches <= 5)
      env.model().error("xoff[%d][%d] is %d at cycle %lld with no cell of the input freed, expected %d from the "
                        "admission of the class %d cell whose first beat was at cycle %lld",
                        input, kLossless, trace.at(cycle), static_cast<long long>(cycle), expected, last ? last->cls : -1,
                        last ? static_cast<long long>(last->first) : -1LL);
  }
  int64_t headroom_used = ledger.head(kLossless);
  std::printf("RESULT %s admissions=%zu checked_cycles=%lld mismatches=%llu use=%lld head=%lld lossy_use=%lld "
              "BUF_USED=%u\n",
              env.test_name.c_str(), admissions.size(), static_cast<long long>(admit_end - trace.start),
              static_cast<unsigned long long>(mismatches), static_cast<long long>(ledger.use(kLossless)),
              static_cast<long long>(headroom_used), static_cast<long long>(ledger.use(kLossy)), used);
  if (headroom_used == 0)
    env.model().error("no cell of class %d was charged to the headroom, so no fall could be checked against it",
                      kLossless);

  // the lossy class drains, and xoff stays high while the headroom holds a cell
  int64_t drain_start = trace.end();
  if (!planned) {
    env.tx(lossy_out).ready_probability = 1;
    trace.run_until(
        [&] {
          for (const Admission& cell : admissions)
            if (cell.cls == kLossy && cell.charge != Charge::Drop && env.model().record(cell.tag).departed == 0)
              return false;
          return true;
        },
        static_cast<int64_t>(admissions.size() + 2 * kEgressCells + 200) * 2 * kSlot, "the lossy cells to leave");
    trace.run(3 * kSlot);
    for (const Admission& cell : admissions)
      if (cell.cls == kLossy && cell.charge != Charge::Drop) ledger.release(kLossy);
    for (int64_t cycle = drain_start; cycle < trace.end(); ++cycle)
      if (!trace.at(cycle)) {
        env.model().error("xoff[%d][%d] low at cycle %lld while %lld cells of the class are charged to its headroom",
                          input, kLossless, static_cast<long long>(cycle), static_cast<long long>(headroom_used));
        break;
      }
  }

  // the lossless cells leave one at a time, and xoff falls after the free that the rules name
  std::vector<uint64_t> queue;
  for (const Admission& cell : admissions)
    if (cell.cls == kLossless && cell.charge != Charge::Drop) queue.push_back(cell.tag);
  AdmissionLedger drained = ledger;
  size_t fall = 0;
  int held_at_xon = 0;
  for (size_t index = 0; index < queue.size() && fall == 0; ++index) {
    drained.release(kLossless);
    held_at_xon += drained.at_limit(kLossless) && drained.at_xon(kLossless);
    if (!drained.xoff(kLossless)) fall = index + 1;
  }
  if (fall == 0) {
    env.model().error("the admission rules never lower xoff as the class drains");
    fall = queue.size();
  }
  const CellRecord& falling = env.model().record(queue[fall - 1]);
  int64_t step_start = trace.end();
  int steps = 0;
  int64_t step_limit = static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000;
  // Once as many cells have left as the free needs, the output runs on, so that the freed cell is presented soon
  // after its free. Before that, each departure is followed by a pause in which an early fall would show.
  while (leaves.size() < fall && steps < static_cast<int>(fall) + 2 * kEgressCells + 20) {
    size_t count = leaves.size();
    env.tx(lossless_out).ready_probability = 1;
    bool left = trace.run_until([&] { return leaves.size() > count; }, step_limit, "a cell to leave the held output");
    ++steps;
    if (!left || leaves.size() >= fall) break;
    env.tx(lossless_out).ready_probability = 0;
    trace.run(static_cast<int64_t>(step_slots) * kSlot);
  }
  env.tx(lossless_out).ready_probability = 1;
  trace.run_until([&] { return !falling.departures.empty(); }, step_limit, "the cell whose free lowers xoff");
  trace.run(4 * kSlot);
  int64_t fall_cycle = -1;
  for (int64_t cycle = step_start; cycle < trace.end() && fall_cycle < 0; ++cycle)
    if (!trace.at(cycle)) fall_cycle = cycle;
  int64_t earliest = fall <= leaves.size() ? leaves[fall - 1] : -1;
  int64_t latest = falling.departures.empty() ? -1 : falling.departures.front().present + 2 * kSlot;
  std::printf("RESULT %s free %zu of %zu lowers xoff (XON point %lld, at the limit and the XON point at once after %d "
              "of the frees): the free follows cycle %lld, the cell is presented at cycle %lld, xoff fell at cycle %lld\n",
              env.test_name.c_str(), fall, queue.size(), static_cast<long long>(drained.xon_point(kLossless)),
              held_at_xon, static_cast<long long>(earliest), static_cast<long long>(latest - 2 * kSlot),
              static_cast<long long>(fall_cycle));
  if (earliest < 0 || latest < 0) {
    env.model().error("the cell whose free lowers xoff never left the held output");
  } else if (fall_cycle < 0) {
    env.model().error("xoff[%d][%d] never fell, the free of lossless cell %zu lowers it by cycle %lld", input,
                      kLossless, fall, static_cast<long long>(latest));
  } else if (fall_cycle <= earliest) {
    env.model().error("xoff[%d][%d] fell at cycle %lld, before the free of lossless cell %zu that the rules need, which "
                      "can only follow the departure at cycle %lld",
                      input, kLossless, static_cast<long long>(fall_cycle), fall, static_cast<long long>(earliest));
  } else if (fall_cycle > latest) {
    env.model().error("xoff[%d][%d] fell at cycle %lld, more than two slots after lossless cell %zu was freed, which was "
                      "before its presentation at cycle %lld",
                      input, kLossless, static_cast<long long>(fall_cycle), fall,
                      static_cast<long long>(latest - 2 * kSlot));
  }
  if (planned && held_at_xon == 0)
    env.model().error("the class never stood at its limit and its XON point at once while it drained");
  if (fall_cycle >= 0)
    for (int64_t cycle = fall_cycle; cycle < trace.end(); ++cycle)
      if (trace.at(cycle)) {
        env.model().error("xoff[%d][%d] rose again at cycle %lld with no cell arriving", input, kLossless,
                          static_cast<long long>(cycle));
        break;
      }

  // every decision of the rules against the ports
  env.tx(lossy_out).ready_probability = 1;
  env.tx(lossless_out).ready_probability = 1;
  env.drain(drain_limit());
  env.on_departure = nullptr;
  uint64_t wrong = 0;
  for (const Admission& cell : admissions) {
    bool departed = env.model().record(cell.tag).departed != 0;
    if (departed == (cell.charge != Charge::Drop)) continue;
    if (++wrong <= 5)
      env.model().error("the class %d cell with its first beat at cycle %lld was %s, the admission rules give %s",
                        cell.cls, static_cast<long long>(cell.first), departed ? "transmitted" : "not transmitted",
                        charge_name(cell.charge));
  }
  std::printf("RESULT %s decisions checked %zu, wrong %llu, drain steps %d\n", env.test_name.c_str(), admissions.size(),
              static_cast<unsigned long long>(wrong), steps);
  return finish_flow(env, false);
}

}  // namespace mv
