#include <algorithm>
#include <cstdio>
#include <string>
#include <vector>

#include "Vmv_switch.h"
#include "ports.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"
#include "traffic.h"

namespace mv {

namespace {

const CellKind kMalformedKinds[] = {CellKind::HeaderCheck, CellKind::Reserved, CellKind::DestRange, CellKind::Length,
                                    CellKind::Keep,        CellKind::User,     CellKind::EarlyEnd,  CellKind::LateEnd};

int finish_counted(Env& env, bool no_drops, uint32_t must, uint32_t may) {
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.wait_flush_done(flush_limit());
  env.check_quiescent();
  env.check_counters();
  CounterExpectation counters = env.model().counters();
  for (int input = 0; input < kPorts; ++input)
    if (counters.malformed[input].low) must |= reg::kIntMalformed;
  for (int output = 0; output < kPorts; ++output)
    if (!env.model().out_periods(output).empty()) must |= reg::kIntFlushDone;
  env.check_int_status(must, may);
  return env.finish(no_drops);
}

// mixed traffic with arrivals on every input in every slot, malformed cells, drops and a flush

struct MixedSource {
  Env& env;
  double load;
  double malformed;
  double multicast_share;
  int groups;

  void slot(bool every_slot) {
    Random& random = env.random();
    for (int input = 0; input < kPorts; ++input) {
      if (every_slot ? env.rx(input).queue.size() >= 2 : !random.chance(load)) continue;
      Header header = random.chance(multicast_share) ? multicast(random.below(groups), random.below(kClasses))
                                                : unicast(random.below(kPorts), random.below(kClasses));
      header.length = random.range(1, kPayloadMax);
      CellKind kind = random.chance(malformed) ? kMalformedKinds[random.below(8)] : CellKind::Good;
      env.push_frame(input, env.make_frame(input, header, kind));
    }
  }
};

int run_counter_traffic(Env& env, Options& options, bool every_slot) {
  int slots = options.integer("slots", 2000);
  double load = options.number("load", 0.7);
  double malformed = options.number("malformed", 0.05);
  double multicast_share = options.number("multicast", 0.3);
  int stall_slots = options.integer("stall_slots", 400);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int groups = 8;
  for (int group = 0; group < groups; ++group) env.write_group(group, random_bitmap(env.random(), 2 + group % 6));
  env.write(reg::kIntEnable, reg::kIntMalformed | reg::kIntFlushDone);
  MixedSource source{env, load, malformed, multicast_share, groups};
  env.set_rx_gap(every_slot ? 0.0 : 0.05);
  env.set_tx_ready(every_slot ? 1.0 : 0.8);
  env.per_slot = [&] { source.slot(every_slot); };

  // a stalled output fills the buffers until admission drops
  const int stalled = 0;
  const int flushed = kPorts - 1;
  env.tx(stalled).ready_probability = 0;
  env.run(static_cast<int64_t>(stall_slots) * kSlot);
  env.tx(stalled).ready_probability = every_slot ? 1.0 : 0.8;
  env.run(static_cast<int64_t>(slots / 4) * kSlot);

  // flush under the arrival load, then return to service
  change_outputs(env, bit(flushed), 0);
  env.wait_flush_done(flush_limit());
  env.run(static_cast<int64_t>(slots / 4) * kSlot);
  change_outputs(env, 0, bit(flushed));
  env.run(static_cast<int64_t>(slots / 2) * kSlot);
  env.per_slot = nullptr;
  int result = finish_counted(env, false, 0, 0);

  // clearing the sticky bits drops irq
  env.write(reg::kIntStatus, reg::kIntAll);
  env.expect_read(reg::kIntStatus, 0, "INT_STATUS after a clear with the block idle");
  env.run(2);
  if (env.top().irq) env.model().error("irq high after INT_STATUS was cleared");
  return result || env.model().errors() != 0;
}

// A cell that has left its input is in the egress buffer within three slots, so four slots after every BUF_USED reads
// zero all the cells of a stalled output wait there together. The bound comes from the crossbar timing in the
// microarchitecture, because the interface specification gives none.
const int kCrossingSlots = 4;

int64_t wait_inputs_empty(Env& env, const std::vector<uint64_t>& tags) {
  env.run_until(
      [&] {
        for (uint64_t tag : tags)
          if (env.model().record(tag).last_cycle < 0) return false;
        return true;
      },
      4000 * kSlot, "the cells to be received");

  // one slot on, admission has charged every cell and none can have left its input yet
  env.run(kSlot);
  env.run_until(
      [&] {
        for (int input = 0; input < kPorts; ++input)
          if (buf_used(env, input) != 0) return false;
        return true;
      },
      static_cast<int64_t>(kBufferCells) * kSlot, "every cell to leave its input");
  int64_t empty = env.cycle();
  env.run(kCrossingSlots * kSlot);
  return empty;
}

// every copy of the higher tier leaves before any of the lower tier, except the cell presented while the port stalled
void check_tier_order(Env& env, const std::vector<uint64_t>& high_tags, const std::vector<uint64_t>& low_tags,
                      const char* what) {
  struct Leaving {
    int64_t cycle;
    int input;
    int cls;
  };
  std::vector<Leaving> high;
  std::vector<Leaving> low;
  for (uint64_t tag : high_tags)
    for (const Departure& departure : env.model().record(tag).departures)
      high.push_back({departure.cycle, env.model().record(tag).input, env.model().record(tag).header.cls});
  for (uint64_t tag : low_tags)
    for (const Departure& departure : env.model().record(tag).departures)
      low.push_back({departure.cycle, env.model().record(tag).input, env.model().record(tag).header.cls});
  auto earlier = [](const Leaving& left, const Leaving& right) { return left.cycle < right.cycle; };
  std::sort(high.begin(), high.end(), earlier);
  std::sort(low.begin(), low.end(), earlier);
  if (high.empty() || low.empty()) {
    env.model().error("%s: no cell of one tier left", what);
    return;
  }
  if (high.front().cycle < low.front().cycle)
    high.erase(high.begin());
  else
    low.erase(low.begin());
  if (high.empty() || low.empty() || high.back().cycle < low.front().cycle) return;

  env.model().error("%s: the class %d cell of input %d (lower tier) left at cycle %lld, before the class %d cell of "
                    "input %d (higher tier) at %lld",
                    what, low.front().cls, low.front().input, static_cast<long long>(low.front().cycle), high.back().cls,
                    high.back().input, static_cast<long long>(high.back().cycle));
  std::vector<Leaving> order = high;
  order.insert(order.end(), low.begin(), low.end());
  std::sort(order.begin(), order.end(), earlier);
  std::string classes;
  for (const Leaving& leaving : order) classes += static_cast<char>('0' + leaving.cls);
  std::printf("RESULT %s %s: classes in departure order after the presented cell %s\n", env.test_name.c_str(), what,
              classes.c_str());
}

uint32_t reset_tiers() {
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) tiers |= static_cast<uint32_t>(cls) << (3 * cls);
  return tiers;
}

// class 0 on the top tier and class 7 on the bottom one
uint32_t swapped_tiers() {
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) tiers |= static_cast<uint32_t>(cls == 0 ? 7 : cls == 7 ? 0 : cls) << (3 * cls);
  return tiers;
}

// corrected counters of the input zero, uncorrectable ones zero but for the given memory, which counts one
void expect_error_counts(Env& env, int input, int memory) {
  env.run(16 * kSlot);
  for (int index = 0; index < reg::kMemories; ++index) {
    uint64_t corrected = env.read_counter(reg::kSetCorrected, input, index);
    uint64_t uncorrectable = env.read_counter(reg::kSetUncorrectable, input, index);
    uint64_t expected = index == memory ? 1 : 0;
    if (corrected != 0 || uncorrectable != expected)
      env.model().error("input %d memory %d counts %llu corrected and %llu uncorrectable errors, expected 0 and %llu",
                        input, index, static_cast<unsigned long long>(corrected),
                        static_cast<unsigned long long>(uncorrectable), static_cast<unsigned long long>(expected));
  }
}

}  // namespace

int scenario_counters_mixed(Env& env, Options& options) { return run_counter_traffic(env, options, false); }

int scenario_counters_full_load(Env& env, Options& options) { return run_counter_traffic(env, options, true); }

// STAT_LOW follows the events under traffic, STAT_HIGH holds the latched half, STAT_CLEAR zeroes every set

int scenario_stat_read(Env& env, Options& options) {
  int reads = options.integer("reads", 60);
  double load = options.number("load", 0.6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input)
      if (env.random().chance(load)) env.send(input, unicast(env.random().below(kPorts), env.random().below(2)));
  };
  env.run(200 * kSlot);
  int64_t window = 16 * kSlot;
  for (int index = 0; index < reads; ++index) {
    int output = env.random().below(kPorts);
    int cls = env.random().below(2);
    env.write(reg::kStatSelect, reg::stat_select(reg::kSetServed, output, cls));
    int64_t start = env.cycle();
    uint32_t low = env.read(reg::kStatLow);
    int64_t done = env.last_access().done_cycle;
    // the next selection must not disturb the latched half
    env.write(reg::kStatSelect, reg::stat_select(reg::kSetMalformed, (output + 1) % kPorts, 0));
    uint32_t high = env.read(reg::kStatHigh);
    uint64_t value = low | (static_cast<uint64_t>(high) << 32);
    uint64_t lower = env.model().served_since(output, cls, start - window);
    uint64_t upper = env.model().served_since(output, cls, done);
    if (value < lower || value > upper)
      env.model().error("served counter of output %d class %d read %llu at cycle %lld, expected %llu to %llu", output,
                        cls, static_cast<unsigned long long>(value), static_cast<long long>(done),
                        static_cast<unsigned long long>(lower), static_cast<unsigned long long>(upper));
    env.run(env.random().range(1, 20) * kSlot);
  }
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.check_counters();

  // clear with the block idle, written again while it runs, with a STAT_LOW read during the clear
  int busy_output = 0;
  for (int output = 0; output < kPorts; ++output)
    if (env.model().served_since(output, 1, env.cycle()) > env.model().served_since(busy_output, 1, env.cycle()))
      busy_output = output;
  uint64_t before = env.model().served_since(busy_output, 1, env.cycle());
  env.write(reg::kStatSelect, reg::stat_select(reg::kSetServed, busy_output, 1));
  env.write(reg::kCtrl, reg::kCtrlStatClear);
  uint32_t clearing = env.read(reg::kStatus);
  if (!(clearing & reg::kStatusClearRunning))
    env.model().error("STATUS reads 0x%x after the first STAT_CLEAR write, so the second write did not fall inside the clear",
                      clearing);
  ApbResult again = env.access(true, reg::kCtrl, reg::kCtrlStatClear);
  if (again.error) env.model().error("CTRL.STAT_CLEAR written during a clear returned pslverr");
  uint32_t during = env.read(reg::kStatLow);
  uint32_t during_high = env.read(reg::kStatHigh);
  if ((during != 0 && during != before) || during_high != 0)
    env.model().error("STAT_LOW read during a clear returned %u with STAT_HIGH %u, expected %llu or zero", during,
                      during_high, static_cast<unsigned long long>(before));
  int still_clearing = 0;
  while (env.read(reg::kCtrl) & reg::kCtrlStatClear) {
    ++still_clearing;
    if (env.last_access().done_cycle - 1 > again.done_cycle + Model::kStatClearCycles) {
      env.model().error("CTRL.STAT_CLEAR reads 1 %lld cycles after the second write",
                        static_cast<long long>(env.last_access().done_cycle - 1 - again.done_cycle));
      break;
    }
  }
  std::printf("RESULT %s CTRL.STAT_CLEAR reads of 1 after the STAT_LOW read: %d\n", env.test_name.c_str(),
              still_clearing);
  if (still_clearing == 0)
    env.model().error("the clear was done by the end of the STAT_LOW read, so the read during a clear was not exercised");
  env.expect_read(reg::kStatus, reg::kStatusSweepDone, "STATUS after the counter clear");
  for (int set = 0; set < reg::kStatSets; ++set)
    for (int port = 0; port < kPorts; port += std::max(1, kPorts / 4)) {
      uint64_t value = env.read_counter(set, port, 0);
      if (value != 0) env.model().error("counter set %d port %d reads %llu after STAT_CLEAR", set, port, static_cast<unsigned long long>(value));
    }
  for (int output = 0; output < kPorts; ++output) env.send(output, unicast((output + 1) % kPorts, 1));
  env.drain(drain_limit());
  env.check_counters();
  return env.finish(true);
}

// a double-bit error in one protected memory of one input under traffic on every input

int scenario_ecc_double(Env& env, Options& options) {
  int memory = options.integer("memory", reg::kMemRefCount);
  double load = options.number("load", 0.3);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 1;
  const int quiet = 2;
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  env.set_rx_gap(0.02);
  // every other input keeps sending to every output but the quiet one
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input) {
      if (input == victim || !env.random().chance(load)) continue;
      int output = env.random().below(kPorts);
      if (output == quiet) output = (output + 1) % kPorts;
      env.send(input, unicast(output, env.random().below(kClasses)));
    }
  };

  // bring the victim's memory to a state in which the next written word is read back
  if (memory == reg::kMemFreeList) {
    for (int index = 0; index < kBufferCells + 32; ++index) env.send(victim, unicast(quiet, index % 4));
    wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
    env.run(40 * kSlot);
  } else if (memory == reg::kMemRefCount) {
    fill_egress(env, 0, 0, quiet, 9, 5);
  } else if (memory == reg::kMemNextPointer) {
    env.tx(quiet).ready_probability = 0;
    for (int index = 0; index < kEgressCells + 8; ++index) env.send(victim, unicast(quiet, 0));
    wait_received(env, static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000);
    env.run(10 * kSlot);
  }
  env.inject_error(victim, memory, true);
  int64_t injected = env.cycle();
  if (memory == reg::kMemFreeList) {
    for (int index = 0; index < kBufferCells + 32; ++index) env.send(victim, unicast(quiet, index % 4));
  } else if (memory == reg::kMemNextPointer) {
    for (int index = 0; index < 8; ++index) env.send(victim, unicast(quiet, 0));
    wait_received(env, 40 * kSlot + 4000);
    env.tx(quiet).ready_probability = 1;
  } else {
    send_split(env, victim, 0, quiet, 9, 2);
  }
  env.run_until([&] { return env.read(reg::kFenced) & bit(victim); }, static_cast<int64_t>(kBufferCells) * 4 * kSlot,
                "FENCED to name the input");
  if (env.read(reg::kFenced) & bit(victim)) env.model().fence_seen(victim, env.cycle());
  std::printf("RESULT %s memory=%d fenced %lld cycles after the injection\n", env.test_name.c_str(), memory,
              static_cast<long long>(env.cycle() - injected));
  env.withdraw(victim);
  env.expect_read(reg::kFenced, static_cast<uint32_t>(bit(victim)), "FENCED");
  uint32_t first = env.read(reg::kEccFirst);
  if (!(first & reg::kEccFirstValid) || reg::ecc_first_memory(first) != memory ||
      reg::ecc_first_input(first) != victim || reg::ecc_first_address(first) >= kBufferCells)
    env.model().error("ECC_FIRST reads 0x%08x, expected valid, memory %d, input %d, address below %d", first, memory,
                      victim, kBufferCells);
  if (!env.top().irq) env.model().error("irq low with INT_STATUS[0] enabled after the uncorrectable error");

  // the fenced input drops and keeps its buffers, the others carry on
  uint32_t held = buf_used(env, victim);
  std::vector<uint64_t> dropped;
  for (int index = 0; index < 20; ++index) dropped.push_back(env.send(victim, unicast(index % kPorts, index % kClasses)));
  env.run(200 * kSlot);
  env.per_slot = nullptr;
  env.drain(drain_limit());
  if (buf_used(env, victim) != held)
    env.model().error("BUF_USED[%d] moved from %u to %u while the input was fenced", victim, held, buf_used(env, victim));
  for (uint64_t tag : dropped)
    if (env.model().record(tag).departed != 0) env.model().error("a cell offered to the fenced input was transmitted");
  env.check_counters();
  env.check_int_status(reg::kIntUncorrectable, reg::kIntCorrected);

  env.reset(3);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  env.expect_read(reg::kEccFirst, 0, "ECC_FIRST after reset");
  std::vector<uint64_t> after;
  for (int output = 0; output < kPorts; ++output) after.push_back(env.send(victim, unicast(output, 1)));
  env.drain(drain_limit());
  for (uint64_t tag : after)
    if (env.model().record(tag).departed == 0) env.model().error("the input did not recover after reset");
  env.check_buffers_free();
  env.check_counters();
  return env.finish(false);
}

// single-bit errors in every protected memory are corrected and counted exactly

int scenario_ecc_single(Env& env, Options& options) {
  int repeats = options.integer("repeats", 3);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 0;
  const int output = 1;
  env.write(reg::kIntEnable, reg::kIntCorrected);
  env.set_rx_gap(0.0);
  std::vector<uint64_t> tags;

  for (int index = 0; index < kBufferCells + 32; ++index) tags.push_back(env.send(victim, unicast(output, index % 4)));
  wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
  env.drain(drain_limit());
  uint64_t injected = 0;
  for (int repeat = 0; repeat < repeats; ++repeat) {
    // count word of a fanout-2 cell served in two slots: written at the enqueue, read at the first decrement
    fill_egress(env, kPorts - 1, output, kPorts - 2, 9, 5);
    env.inject_error(victim, reg::kMemRefCount, false);
    tags.push_back(send_split(env, victim, output, kPorts - 2, 9, 1));
    env.drain(drain_limit());

    // next pointer: written deep in a long queue, read by a head refill
    env.tx(output).ready_probability = 0;
    for (int index = 0; index < kEgressCells + 8; ++index) tags.push_back(env.send(victim, unicast(output, 2)));
    wait_received(env, static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000);
    env.run(10 * kSlot);
    env.inject_error(victim, reg::kMemNextPointer, false);
    for (int index = 0; index < 8; ++index) tags.push_back(env.send(victim, unicast(output, 2)));
    wait_received(env, 100 * kSlot);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());

    // free list: a recycled pointer is read when it is handed out again
    env.write(reg::kIntStatus, reg::kIntCorrected);
    env.inject_error(victim, reg::kMemFreeList, false);
    size_t batch = tags.size();
    for (int index = 0; index < kBufferCells + 32; ++index) tags.push_back(env.send(victim, unicast(output, 3)));

    // After the drain every pointer handed out has been freed, so the flipped word is the first one freed after
    // the injection. Pointers are reused in the order freed, so the cell at index C of the batch takes it.
    uint64_t taker = tags[batch + kBufferCells];
    env.run_until([&] { return env.top().irq != 0; }, static_cast<int64_t>(kBufferCells) * 3 * kSlot,
                  "irq from the corrected free-list word");
    int64_t rise = env.cycle();
    int64_t taken = env.model().record(taker).first_cycle;
    std::printf("RESULT %s free-list word taken by the cell with first beat at %lld, irq at %lld\n",
                env.test_name.c_str(), static_cast<long long>(taken), static_cast<long long>(rise));
    if (taken < 0 || rise != taken + 4)
      env.model().error("irq from the corrected free-list word rose at cycle %lld, expected %lld (first beat %lld + 4)",
                        static_cast<long long>(rise), static_cast<long long>(taken + 4), static_cast<long long>(taken));

    // ECC_CORRECTED counts the word from t + 6, so a read with penable at t + 5 must not see it yet
    int lead = repeat % 2 == 0 ? 1 : 2;
    int64_t penable = (taken >= 0 ? taken : rise - 4) + 4 + lead;
    if (env.cycle() > penable - 1)
      env.model().error("the ECC_CORRECTED read can no longer have penable in cycle %lld", static_cast<long long>(penable));
    env.run(penable - 1 - env.cycle());
    env.start_access(false, reg::kEccCorrected, 0);
    while (env.access_busy()) env.step();
    uint64_t counted = injected + 2 + (lead >= 2 ? 1 : 0);
    if (env.last_access().data != counted)
      env.model().error("ECC_CORRECTED read with penable at t + %d returned %u, expected %llu", 4 + lead,
                        env.last_access().data, static_cast<unsigned long long>(counted));
    wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
    env.drain(drain_limit());
    for (size_t index = batch; index <= batch + kBufferCells; ++index)
      if (env.model().record(tags[index]).departed == 0)
        env.model().error("a cell ahead of the free-list word's taker was not admitted, so the taker is unknown");
    injected += 3;
  }
  env.expect_read(reg::kFenced, 0, "FENCED after single-bit errors");
  uint32_t corrected = env.read(reg::kEccCorrected);
  std::printf("RESULT %s injected=%llu ECC_CORRECTED=%u\n", env.test_name.c_str(),
              static_cast<unsigned long long>(injected), corrected);
  if (corrected != injected) env.model().error("ECC_CORRECTED reads %u, %llu single-bit errors were injected", corrected,
                                               static_cast<unsigned long long>(injected));
  for (uint64_t tag : tags)
    if (env.model().record(tag).departed == 0) {
      env.model().error("cell %llu was lost with only single-bit errors injected", static_cast<unsigned long long>(tag));
      break;
    }

  // Three flips whose words are never read, so none of them counts: a free-list word that fewer than C allocations
  // follow, the count written by the only decrement of a unicast cell, and a link written into a queue that never
  // holds four cells. Each cell waits behind a full egress buffer, so that it is queued before the flip.
  const int stalled = kPorts - 2;
  env.inject_error(victim, reg::kMemFreeList, false);
  fill_egress(env, kPorts - 1, output, stalled, 9, 5);
  std::vector<uint64_t> unread;
  unread.push_back(env.send(victim, unicast(stalled, 4)));
  env.run_until([&] { return env.model().record(unread.back()).last_cycle >= 0; }, 100 * kSlot, "the unicast cell");

  // The count is written in the enqueue slot, and the cell leaves no earlier than L slots after it, so an injection
  // completing four cycles into the next slot falls between the two writes.
  int64_t queued = env.model().next_slot_start(env.model().record(unread.back()).last_cycle + kEnqueueDelay);
  access_done_at(env, true, reg::kErrInject, reg::err_inject(reg::kMemRefCount, victim, false), queued + kSlot + 4);
  env.run(10 * kSlot);
  env.tx(stalled).ready_probability = 1;
  env.drain(drain_limit());
  fill_egress(env, kPorts - 1, output, stalled, 9, 5);
  for (int index = 0; index < 2; ++index) unread.push_back(env.send(victim, unicast(stalled, 6)));
  wait_received(env, 100 * kSlot);
  env.run(10 * kSlot);
  env.inject_error(victim, reg::kMemNextPointer, false);
  unread.push_back(env.send(victim, unicast(stalled, 6)));
  wait_received(env, 100 * kSlot);
  env.run(10 * kSlot);
  env.tx(stalled).ready_probability = 1;
  env.drain(drain_limit());
  for (uint64_t tag : unread)
    if (env.model().record(tag).departed == 0) env.model().error("a cell sent after the unread flips was lost");
  env.expect_read(reg::kEccCorrected, static_cast<uint32_t>(injected), "ECC_CORRECTED after three flips never read");

  env.check_buffers_free();
  env.check_counters();
  env.check_int_status(reg::kIntCorrected, 0);
  if (!env.top().irq) env.model().error("irq low with INT_STATUS[1] enabled");

  // STAT_CLEAR clears the corrected counters and keeps ECC_CORRECTED
  env.stat_clear();
  env.expect_read(reg::kEccCorrected, static_cast<uint32_t>(injected), "ECC_CORRECTED after STAT_CLEAR");
  for (int memory = 0; memory < reg::kMemories; ++memory) {
    uint64_t value = env.read_counter(reg::kSetCorrected, victim, memory);
    if (value != 0)
      env.model().error("corrected counter of input %d memory %d reads %llu after STAT_CLEAR", victim, memory,
                        static_cast<unsigned long long>(value));
  }
  return env.finish(true);
}

// shadow configuration under traffic, refusals, back-to-back accesses

int scenario_registers_shadow(Env& env, Options& options) {
  if (!options.all_used()) return 1;

  wait_sweep(env);

  // BUF_USED counts an admitted cell from the third cycle after its first beat
  const int counted_input = 2;
  for (int lead = 2; lead <= 3; ++lead) {
    uint64_t tag = env.send(counted_input, unicast(0, 1));
    env.run_until([&] { return env.model().record(tag).first_cycle >= 0; }, 100 * kSlot, "the first beat of the cell");
    int64_t first = env.model().record(tag).first_cycle;
    env.run(first + lead - 1 - env.cycle());
    env.start_access(false, reg::kBufUsed + 4 * counted_input, 0);
    while (env.access_busy()) env.step();
    uint32_t expected = lead >= 3 ? 1 : 0;
    if ((env.last_access().data & 0xFFFF) != expected)
      env.model().error("BUF_USED[%d] read with penable %d cycles after the first beat returned %u, expected %u",
                        counted_input, lead, env.last_access().data & 0xFFFF, expected);
    env.drain(drain_limit());
  }

  // Classes 2 and 6 share tier 7 and the rest share tier 0. Each tier keeps its own turn, so class 2 served first
  // moves only the turn of tier 7, and class 7 presented later moves only that of tier 0.
  const int drr_output = 4;
  uint32_t two_tiers = 7u << (3 * 2) | 7u << (3 * 6);
  env.write(reg::kClassTier, two_tiers);
  env.apply_config();
  std::string drr_arrivals;
  env.on_crossbar_first = [&](int output, const uint8_t* header, int64_t) {
    if (output == drr_output) drr_arrivals += static_cast<char>('0' + decode_header(header).cls);
  };
  auto drr_round = [&](int presented_class, const std::vector<std::pair<int, int>>& senders, const char* expected,
                       const char* what) {
    env.tx(drr_output).ready_probability = 0;
    uint64_t presented = env.send(0, unicast(drr_output, presented_class));
    wait_inputs_empty(env, {presented});
    drr_arrivals.clear();
    std::vector<uint64_t> tags;
    for (const auto& sender : senders) tags.push_back(env.send(sender.first, unicast(drr_output, sender.second)));
    wait_inputs_empty(env, tags);
    env.run(4 * kSlot);
    std::printf("RESULT %s %s: classes in crossbar arrival order %s\n", env.test_name.c_str(), what,
                drr_arrivals.c_str());
    if (drr_arrivals.size() != senders.size())
      env.model().error("%s: %zu cells reached egress buffer %d from the crossbar, expected %zu", what,
                        drr_arrivals.size(), drr_output, senders.size());
    if (drr_arrivals == expected)
      env.model().error("%s: the cells reached egress buffer %d in the expected departure order %s, so the turn was "
                        "not exercised",
                        what, drr_output, expected);
    env.tx(drr_output).ready_probability = 1;
    env.drain(drain_limit());
    std::vector<std::pair<int64_t, int>> order;
    for (uint64_t tag : tags)
      for (const Departure& departure : env.model().record(tag).departures)
        order.emplace_back(departure.cycle, env.model().record(tag).header.cls);
    std::sort(order.begin(), order.end());
    std::string classes;
    for (const auto& entry : order) classes += static_cast<char>('0' + entry.second);
    std::printf("RESULT %s %s: classes in departure order %s\n", env.test_name.c_str(), what, classes.c_str());
    if (classes != expected)
      env.model().error("%s: the cells left in class order %s, expected %s", what, classes.c_str(), expected);
  };

  // the output grants from input 1 on after the presented cell of input 0, so the cells arrive against the order
  drr_round(2, {{1, 4}, {2, 3}, {3, 1}, {4, 0}}, "0134", "tier 0 after class 2 of tier 7, the first turns after reset");
  drr_round(7, {{1, 2}, {2, 6}}, "62", "tier 7 after class 7 of tier 0");
  env.on_crossbar_first = nullptr;
  env.write(reg::kClassTier, reset_tiers());
  env.apply_config();

  // reset values of the flow-control and flush registers
  env.expect_read(reg::kXonHyst, 8, "XON_HYST");
  env.expect_read(reg::kAlpha, 0x66666666u, "ALPHA");
  for (int cls = 0; cls < 4; ++cls) env.expect_read(reg::kHeadroom + 4 * cls, kBufferCells / 64, "HEADROOM");
  env.expect_read(reg::kStatSelect, 0, "STAT_SELECT");
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE");
  env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY");
  env.expect_error(true, reg::kOutActive, 0, "write to OUT_ACTIVE");
  env.expect_error(true, reg::kFlushBusy, 0xFF, "write to FLUSH_BUSY");
  env.expect_error(true, reg::kStatLow, 0, "write to STAT_LOW");
  env.expect_error(true, reg::kStatHigh, 0, "write to STAT_HIGH");
  const uint32_t unlisted[] = {0x00C, 0x03C, 0x088, 0x08C, 0x0C8, 0x0CC, 0x0FC};
  for (uint32_t address : unlisted) {
    env.expect_error(false, address, 0, "read of an unlisted address");
    env.expect_error(true, address, 0x1, "write of an unlisted address");
  }

  // addresses that are not a multiple of 4 are unlisted, and ERR_INJECT reads as zero
  const uint32_t unaligned[] = {0x001, 0x022, 0x036, 0x0D5, 0x102};
  for (uint32_t address : unaligned) {
    env.expect_error(false, address, 0, "read of an unaligned address");
    env.expect_error(true, address, 0x1, "write of an unaligned address");
  }
  env.expect_read(reg::kOutEnable, static_cast<uint32_t>(kPortMask), "OUT_ENABLE after unaligned writes");
  env.expect_read(reg::kXonHyst, 8, "XON_HYST after unaligned writes");
  ApbResult inject_read = env.access(false, reg::kErrInject, 0);
  if (inject_read.error || inject_read.data != 0)
    env.model().error("ERR_INJECT read returned 0x%08x with pslverr %d, expected zero without pslverr", inject_read.data,
                      inject_read.error);

  // a refused quantum keeps the old value
  env.write(reg::kDrrQuantum + 4 * 2, 300);
  env.expect_error(true, reg::kDrrQuantum + 4 * 2, 0, "DRR_QUANTUM write of 0");
  env.expect_read(reg::kDrrQuantum + 4 * 2, 300, "DRR_QUANTUM after a refused write");
  env.write(reg::kDrrQuantum + 4 * 2, 256);

  // an apply with a lossless class without reserved cells is refused and copies nothing
  env.set_reserved_min(1, 0);
  env.set_lossless(bit(1));
  env.set_out_enable(kPortMask & ~bit(1));
  ApbResult refused = env.access(true, reg::kCtrl, reg::kCtrlApply);
  if (!refused.error) env.model().error("APPLY with LOSSLESS[1] and RESERVED_MIN[1] zero was not refused");
  env.run(3 * kSlot);
  env.expect_read(reg::kCtrl, 0, "CTRL after a refused apply");
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE after a refused apply");
  env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY after a refused apply");
  env.set_reserved_min(1, kBufferCells / 64);
  env.set_lossless(0);
  env.set_out_enable(kPortMask);
  env.apply_config();

  // A RESERVED_MIN or LOSSLESS write that would leave class 1 lossless without reserved cells, with penable while an
  // apply is pending, is refused and leaves both the shadow and the active set as they were.
  {
    const int marked = 1;
    const int unmarked = 2;
    env.set_lossless(bit(marked));
    env.set_reserved_min(unmarked, 0);
    env.apply_config();
    const ActiveConfig before = env.shadow();
    env.poll_flush = false;
    for (int round = 0; round < 2; ++round) {
      int64_t copy = env.model().next_slot_start(env.cycle() + 3 * kSlot);
      ApbResult pending = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, copy - kSlot + 1);
      env.model().apply(env.shadow(), pending.done_cycle);
      env.run(copy - 3 - env.cycle());
      bool accepted = round == 0 ? env.set_reserved_min(marked, 0)
                                 : env.set_lossless(static_cast<uint32_t>(bit(marked) | bit(unmarked)));
      const char* what = round == 0 ? "RESERVED_MIN[1] write of 0" : "LOSSLESS write marking class 2";
      std::printf("RESULT %s %s with penable at %+lld from the copy at %lld: %s\n", env.test_name.c_str(), what,
                  static_cast<long long>(env.last_access().done_cycle - 1 - copy), static_cast<long long>(copy),
                  accepted ? "accepted" : "refused");
      if (accepted) env.model().error("%s while an apply was pending was not refused", what);
      env.run(2 * kSlot);
    }
    env.poll_flush = true;
    env.expect_read(reg::kReservedMin + 4 * marked, static_cast<uint32_t>(before.reserved_min[marked]),
                    "RESERVED_MIN[1] after a refused write");
    env.expect_read(reg::kLossless, before.lossless, "LOSSLESS after a refused write");
    env.set_reserved_min(unmarked, kBufferCells / 64);
    env.set_lossless(0);
    env.apply_config();
  }

  // a shadow write alone changes nothing, the apply lands on a slot start
  env.set_out_enable(kPortMask & ~bit(2));
  env.run(20 * kSlot);
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE before the apply");
  ApbResult apply = env.access(true, reg::kCtrl, reg::kCtrlApply);
  env.model().apply(env.shadow(), apply.done_cycle);
  ApbResult early = env.access(false, reg::kOutActive, 0);
  int64_t slot_start = env.model().next_slot_start(apply.done_cycle + 1);
  bool changed = !(early.data & bit(2));
  if (early.done_cycle < slot_start && changed)
    env.model().error("OUT_ACTIVE changed at cycle %lld, before the slot start at %lld", static_cast<long long>(early.done_cycle),
                      static_cast<long long>(slot_start));
  env.wait_flush_done(flush_limit());
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask & ~bit(2)), "OUT_ACTIVE after the apply");
  change_outputs(env, 0, bit(2));

  // with an apply pending, a shadow write whose pready is in the slot-start cycle of the copy waits for the next
  // apply, and one a cycle earlier is copied
  const int late = 5;
  int64_t target = env.model().next_slot_start(env.cycle() + 3 * kSlot);
  ApbResult pending = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, target - kSlot);
  env.model().apply(env.shadow(), pending.done_cycle);
  access_done_at(env, true, reg::kOutEnable, static_cast<uint32_t>(kPortMask & ~bit(late)), target);
  env.run(2 * kSlot);
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask),
                  "OUT_ACTIVE after an OUT_ENABLE write with pready in the slot-start cycle of the copy");
  env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY after an OUT_ENABLE write with pready in the slot-start cycle");
  env.set_out_enable(kPortMask);
  target = env.model().next_slot_start(env.cycle() + 3 * kSlot);
  pending = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, target - kSlot);
  access_done_at(env, true, reg::kOutEnable, static_cast<uint32_t>(kPortMask & ~bit(late)), target - 1);
  env.shadow().out_enable = kPortMask & ~bit(late);
  env.model().apply(env.shadow(), pending.done_cycle);
  env.run(2 * kSlot);
  if (env.read(reg::kOutActive) & bit(late))
    env.model().error("OUT_ACTIVE[%d] still high after an OUT_ENABLE write with pready before the slot start of the copy",
                      late);
  env.wait_flush_done(flush_limit());
  change_outputs(env, 0, bit(late));

  // tiers: class 7 goes first, and swapped tiers take effect only with the apply
  const int output = 3;
  auto order_test = [&](bool high_first, const char* what) {
    env.tx(output).ready_probability = 0;
    std::vector<uint64_t> low_tags;
    std::vector<uint64_t> high_tags;
    for (int index = 0; index < 20; ++index) {
      low_tags.push_back(env.send(index % kPorts, unicast(output, 0)));
      high_tags.push_back(env.send((index + 1) % kPorts, unicast(output, 7)));
    }
    std::vector<uint64_t> tags = low_tags;
    tags.insert(tags.end(), high_tags.begin(), high_tags.end());
    wait_inputs_empty(env, tags);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());
    if (high_first)
      check_tier_order(env, high_tags, low_tags, what);
    else
      check_tier_order(env, low_tags, high_tags, what);
  };
  order_test(true, "reset tiers");
  env.write(reg::kClassTier, swapped_tiers());
  order_test(true, "tiers written but not applied");
  env.apply_config();
  order_test(false, "tiers applied");

  // quanta and rate settings applied in mid-traffic
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input)
      if (env.random().chance(0.5)) env.send(input, unicast(env.random().below(kPorts), env.random().below(kClasses)));
  };
  env.run(200 * kSlot);
  for (int cls = 0; cls < kClasses; ++cls) env.write(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(64 + 100 * cls));
  env.write(reg::kRateCfg, 0x01000066);
  env.write(reg::kAgeLimit, 64);
  env.apply_config();
  env.run(300 * kSlot);
  env.write(reg::kRateCfg, 0x000100C2);
  env.apply_config();
  env.run(300 * kSlot);
  env.per_slot = nullptr;

  // back to back: every setup phase follows the previous access phase
  for (int index = 0; index < 16; ++index) {
    uint32_t value = static_cast<uint32_t>(env.random().range(1, 4000));
    env.write(reg::kXonHyst, value);
    env.expect_read(reg::kXonHyst, value, "XON_HYST back to back");
    env.expect_read(reg::kId, reg::kIdValue, "ID back to back");
  }
  env.write(reg::kXonHyst, 8);
  env.drain(drain_limit());
  env.check_buffers_free();
  if (env.model().dropped_cells() != 0)
    env.model().error("%llu cells were dropped before the memory errors",
                      static_cast<unsigned long long>(env.model().dropped_cells()));

  // Injections that name memory 3 or an input of N or more flip nothing. Input 1, where a truncated field would
  // point, writes and reads back a word of every memory, its free list beside that of the free-list error below.
  const int alias_input = 1;
  const int alias_output = 4;
  env.write(reg::kErrInject, reg::err_inject(3, alias_input, true));
  if (kPorts < 32)
    for (int memory = 0; memory < reg::kMemories; ++memory)
      env.write(reg::kErrInject, reg::err_inject(memory, kPorts + alias_input, true));
  // a fence there would hold its cells for good, so it is reported before the drain waits for them
  auto alias_clean = [&](uint64_t tag) {
    env.run_until([&] { return env.model().record(tag).departed != 0 || (env.read(reg::kFenced) & bit(alias_input)); },
                  static_cast<int64_t>(kBufferCells) * 4 * kSlot, "the last cell of input 1 to leave");
    uint32_t now = env.read(reg::kFenced);
    if (!(now & bit(alias_input))) return true;
    env.model().error("FENCED reads 0x%x with ECC_FIRST 0x%08x after injections naming memory 3 or an input of N or "
                      "more",
                      now, env.read(reg::kEccFirst));
    return false;
  };
  env.tx(alias_output).ready_probability = 0;
  uint64_t alias_tag = 0;
  for (int index = 0; index < kEgressCells + 12; ++index) alias_tag = env.send(alias_input, unicast(alias_output, 0));
  wait_received(env, static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000);
  env.run(10 * kSlot);
  env.tx(alias_output).ready_probability = 1;
  if (!alias_clean(alias_tag)) return env.finish(false);
  env.drain(drain_limit());

  // a double-bit error in each memory, each at its own input, fences that input and counts in that memory alone
  const int count_input = 3;
  const int link_input = 5;
  const int list_input = 2;
  uint64_t fenced = 0;
  auto fence_found = [&](int input, int memory) {
    env.run_until([&] { return (env.read(reg::kFenced) & bit(input)) != 0; },
                  static_cast<int64_t>(kBufferCells) * 4 * kSlot, "FENCED to name the input");
    env.model().fence_seen(input, env.cycle());
    env.withdraw(input);
    env.drain(drain_limit());
    fenced |= bit(input);
    env.expect_read(reg::kFenced, static_cast<uint32_t>(fenced), "FENCED");
    uint32_t first = env.read(reg::kEccFirst);
    if (!(first & reg::kEccFirstValid) || reg::ecc_first_memory(first) != reg::kMemRefCount ||
        reg::ecc_first_input(first) != count_input)
      env.model().error("ECC_FIRST reads 0x%08x after the error in memory %d of input %d, expected the first one, "
                        "memory %d of input %d",
                        first, memory, input, reg::kMemRefCount, count_input);
    expect_error_counts(env, input, memory);
  };

  env.inject_error(count_input, reg::kMemRefCount, true);
  env.send(count_input, unicast(0, 1));
  fence_found(count_input, reg::kMemRefCount);

  env.tx(6).ready_probability = 0;
  for (int index = 0; index < kEgressCells + 8; ++index) env.send(link_input, unicast(6, 0));
  wait_received(env, static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000);
  env.run(10 * kSlot);
  env.inject_error(link_input, reg::kMemNextPointer, true);
  for (int index = 0; index < 8; ++index) env.send(link_input, unicast(6, 0));
  wait_received(env, 100 * kSlot);
  env.tx(6).ready_probability = 1;
  fence_found(link_input, reg::kMemNextPointer);

  env.inject_error(list_input, reg::kMemFreeList, true);
  for (int index = 0; index < kBufferCells + 16; ++index) {
    env.send(list_input, unicast(7, 2));
    alias_tag = env.send(alias_input, unicast(alias_output, index % 4));
  }
  if (!alias_clean(alias_tag)) return env.finish(false);
  fence_found(list_input, reg::kMemFreeList);
  wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
  env.drain(drain_limit());
  env.expect_read(reg::kFenced, static_cast<uint32_t>(fenced),
                  "FENCED after injections naming memory 3 or an input of N or more");
  env.expect_read(reg::kEccCorrected, 0, "ECC_CORRECTED after injections naming memory 3 or an input of N or more");
  expect_error_counts(env, alias_input, -1);
  env.check_counters();
  env.check_int_status(reg::kIntUncorrectable, reg::kIntFlushDone);

  env.reset(3);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  return env.finish(false);
}

// a lower-tier cell queued behind the cell held on a stalled port, then higher-tier cells

int scenario_egress_tier_stall(Env& env, Options& options) {
  int high_cells = options.integer("high_cells", 3);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int output = 3;
  env.tx(output).ready_probability = 0;
  std::vector<uint64_t> low_tags;
  for (int index = 0; index < 2; ++index) {
    low_tags.push_back(env.send(0, unicast(output, 0)));
    wait_inputs_empty(env, {low_tags.back()});
  }
  std::vector<uint64_t> high_tags;
  for (int index = 0; index < high_cells; ++index) high_tags.push_back(env.send(1 + index % (kPorts - 1), unicast(output, 7)));
  int64_t empty = wait_inputs_empty(env, high_tags);
  env.run(16 * kSlot);
  std::printf("RESULT %s inputs empty at cycle %lld, port started at %lld\n", env.test_name.c_str(),
              static_cast<long long>(empty), static_cast<long long>(env.cycle()));

  env.tx(output).ready_probability = 1;
  env.drain(drain_limit());
  check_tier_order(env, high_tags, low_tags, "cells behind a stalled port");
  env.check_buffers_free();
  return env.finish(true);
}

// the reset tiers are applied while class 0 cells leave back to back and a class 7 cell waits behind them

int scenario_tier_apply_ready(Env& env, Options& options) {
  int cells = options.integer("cells", 6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int output = 3;
  const int late_input = kPorts - 1;
  int failures = 0;
  for (int offset = -kSlot - 1; offset <= 3; ++offset) {
    env.write(reg::kClassTier, swapped_tiers());
    env.apply_config();

    // the class 0 cells reach the stalled port first, so one of them is presented before the class 7 cell arrives
    env.tx(output).ready_probability = 0;
    std::vector<uint64_t> low_tags;
    for (int index = 0; index < cells; ++index) low_tags.push_back(env.send(index % late_input, unicast(output, 0)));
    wait_inputs_empty(env, low_tags);
    uint64_t high_tag = env.send(late_input, unicast(output, 7));
    wait_inputs_empty(env, {high_tag});
    if (env.model().egress_cells(output) != static_cast<size_t>(cells + 1))
      env.model().error("offset %d: the cell stream brought %zu cells to output %d, %d were sent", offset,
                        env.model().egress_cells(output), output, cells + 1);
    env.write(reg::kClassTier, reset_tiers());

    // the port restarts two cells ahead of the boundary, which lies offset cycles before the slot start of the copy
    int64_t target = env.model().next_slot_start(env.cycle() + 4 * kSlot + 8);
    int64_t boundary = target - offset;
    int64_t release = boundary - 2 * kSlot;
    int64_t write_start = target - kSlot / 2 - 2;
    bool released = false;
    bool written = false;
    while (!released || !written) {
      if (env.cycle() == release) {
        env.tx(output).ready_probability = 1;
        released = true;
      }
      if (env.cycle() == write_start) {
        env.start_access(true, reg::kCtrl, reg::kCtrlApply);
        written = true;
      }
      env.step();
    }
    env.run_until([&] { return !env.access_busy(); }, 20, "the apply write");
    if (env.last_access().error) env.model().error("CTRL.APPLY write returned pslverr");
    int64_t done = env.last_access().done_cycle;
    env.model().apply(env.shadow(), done);
    int64_t copy = env.model().next_slot_start(done + 1);
    env.drain(drain_limit());

    const CellRecord& high = env.model().record(high_tag);
    if (high.departures.size() != 1) {
      env.model().error("offset %d: the class 7 cell left %zu times", offset, high.departures.size());
      continue;
    }
    int64_t high_present = high.departures[0].present;
    std::vector<int64_t> low_present;
    for (uint64_t tag : low_tags)
      for (const Departure& departure : env.model().record(tag).departures) low_present.push_back(departure.present);
    std::sort(low_present.begin(), low_present.end());

    // old tiers before the copy, either order in its first three cycles, new tiers from then on
    int errors = env.model().errors();
    for (int64_t present : low_present) {
      if (present >= copy + 3 && present < high_present)
        env.model().error("offset %d: class 0 cell presented at cycle %lld, %lld cycles after the copy at %lld, ahead "
                          "of the class 7 cell presented at %lld",
                          offset, static_cast<long long>(present), static_cast<long long>(present - copy),
                          static_cast<long long>(copy), static_cast<long long>(high_present));
      if (high_present < copy && present > high_present)
        env.model().error("offset %d: class 7 cell presented at cycle %lld, before the copy at %lld, ahead of a class 0 "
                          "cell presented at %lld",
                          offset, static_cast<long long>(high_present), static_cast<long long>(copy),
                          static_cast<long long>(present));
    }
    if (env.model().errors() != errors) ++failures;

    std::string order(low_present.size() + 1, '0');
    order[std::count_if(low_present.begin(), low_present.end(), [&](int64_t present) { return present < high_present; })] =
        '7';
    std::printf("RESULT %s offset %d: copy at %lld, boundary at %lld, class 7 presented %lld cycles after the copy, "
                "order %s\n",
                env.test_name.c_str(), offset, static_cast<long long>(copy), static_cast<long long>(boundary),
                static_cast<long long>(high_present - copy), order.c_str());
  }
  std::printf("RESULT %s rounds with a tier order error: %d\n", env.test_name.c_str(), failures);
  env.write(reg::kClassTier, reset_tiers());
  env.apply_config();
  env.check_buffers_free();
  return env.finish(true);
}

// a class 7 cell reaches the egress buffer at each phase of class 0 cells leaving back to back on a ready port

int scenario_tier_arrival_ready(Env& env, Options& options) {
  int cells = options.integer("cells", 16);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int output = 3;
  const int late_input = kPorts - 1;
  const int64_t tier_lead = 3;
  int gaps = 0;
  for (int phase = 0; phase < kSlot; ++phase) {
    env.tx(output).ready_probability = 0;
    std::vector<uint64_t> low_tags;
    for (int index = 0; index < cells; ++index) low_tags.push_back(env.send(index % late_input, unicast(output, 0)));
    wait_inputs_empty(env, low_tags);

    // the class 7 cell arrives while the backlog drains, and its slot-aligned arrival meets each cell phase in turn
    int64_t release = env.model().next_slot_start(env.cycle() + 2 * kSlot) + phase;
    env.run_until([&] { return env.cycle() >= release; }, 4 * kSlot, "the restart");
    env.tx(output).ready_probability = 1;
    uint64_t high_tag = env.send(late_input, unicast(output, 7));
    env.drain(drain_limit());

    const CellRecord& high = env.model().record(high_tag);
    int64_t arrival = env.model().egress_latest(output);
    if (high.departures.size() != 1 || arrival < release) {
      env.model().error("phase %d: the class 7 cell left %zu times, last arrival at cycle %lld", phase,
                        high.departures.size(), static_cast<long long>(arrival));
      continue;
    }
    std::vector<Departure> sent;
    for (uint64_t tag : low_tags)
      for (const Departure& departure : env.model().record(tag).departures) sent.push_back(departure);
    for (const Departure& departure : sent)
      if (departure.present >= arrival + tier_lead && departure.present < high.departures[0].present)
        env.model().error("phase %d: class 0 cell presented at cycle %lld, %lld cycles after the class 7 cell reached "
                          "the buffer, which was presented at %lld",
                          phase, static_cast<long long>(departure.present),
                          static_cast<long long>(departure.present - arrival),
                          static_cast<long long>(high.departures[0].present));
    sent.push_back(high.departures[0]);
    std::sort(sent.begin(), sent.end(),
              [](const Departure& left, const Departure& right) { return left.present < right.present; });
    std::string gap_note = "none";
    for (size_t index = 1; index < sent.size(); ++index) {
      int64_t idle = sent[index].present - sent[index - 1].end - 1;
      if (idle <= 0 || sent[index - 1].present < release) continue;
      ++gaps;
      gap_note = std::to_string(idle) + " idle cycles from " + std::to_string(sent[index - 1].end + 1 - arrival);
    }
    std::printf("RESULT %s phase %d: class 7 cell off the crossbar at %lld, presented %lld cycles later, gap %s\n",
                env.test_name.c_str(), phase, static_cast<long long>(arrival),
                static_cast<long long>(high.departures[0].present - arrival), gap_note.c_str());
  }
  std::printf("RESULT %s rounds with a gap on the ready port: %d\n", env.test_name.c_str(), gaps);
  env.check_buffers_free();
  return env.finish(true);
}

// reset with flushes running and xoff asserted, then accesses in the first cycle after it

int scenario_reset_flush_xoff(Env& env, Options& options) {
  int rounds = options.integer("rounds", 2);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  for (int round = 0; round < rounds; ++round) {
    const int lossless = 3;
    env.set_lossless(bit(lossless));
    env.apply_config();
    env.tx(1).ready_probability = 0;
    env.tx(2).ready_probability = 0;
    env.set_rx_gap(0.0);
    for (int index = 0; index < kBufferCells; ++index) env.send(0, unicast(1, lossless));
    for (int index = 0; index < 200; ++index)
      for (int input = 1; input < kPorts; ++input) env.send(input, unicast(2, index % 3));
    env.run_until([&] { return (env.xoff_bits(0) >> lossless) & 1; }, static_cast<int64_t>(kBufferCells) * 3 * kSlot,
                  "xoff before the reset");
    change_outputs(env, bit(2), 0);
    if (!(env.read(reg::kFlushBusy) & bit(2))) env.model().error("no flush running before the reset");
    env.run(env.random().below(3 * kSlot));

    env.reset(env.random().range(1, 6));
    for (int input = 0; input < kPorts; ++input) env.rx(input).queue.clear();
    env.set_tx_ready(1.0);
    env.shadow() = ActiveConfig();

    // first cycle after reset: a shadow write, then the counters wait for their sweep
    env.start_access(true, reg::kXonHyst, 77);
    env.run_until([&] { return !env.access_busy(); }, 10, "XON_HYST write after reset");
    if (env.last_access().error) env.model().error("XON_HYST write in the first cycle after reset returned pslverr");
    env.expect_read(reg::kXonHyst, 77, "XON_HYST written in the first cycle after reset");
    env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE after reset");
    env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY after reset");
    env.expect_read(reg::kIntStatus, 0, "INT_STATUS after reset");
    env.expect_read(reg::kLossless, 0, "LOSSLESS after reset");
    for (int input = 0; input < kPorts; ++input)
      if (env.xoff_bits(input)) env.model().error("xoff[%d] high after reset", input);
    uint64_t counter = env.read_counter(reg::kSetAccepted, 0, lossless);
    if (counter != 0) env.model().error("accepted counter reads %llu after reset", static_cast<unsigned long long>(counter));
    env.write(reg::kXonHyst, 8);
    wait_sweep(env);
    uint64_t tag = env.send(0, unicast(2, lossless));
    env.drain(drain_limit());
    if (env.model().record(tag).departed != bit(2)) env.model().error("cell after reset did not leave on output 2");
  }
  env.check_quiescent();
  env.check_counters();
  return env.finish(false);
}

}  // namespace mv
