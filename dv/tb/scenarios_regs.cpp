#include <algorithm>
#include <array>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "Vmv_switch.h"
#include "ports.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"

namespace mv {

namespace {

constexpr int kMaxCells = 2 * kBufferCells - 1;

// irq level of every cycle stepped through
struct IrqTrace {
  std::map<int64_t, bool> level;

  void step(Env& env) {
    level[env.cycle()] = env.top().irq != 0;
    env.step();
  }
  void run_to(Env& env, int64_t cycle) {
    while (env.cycle() < cycle) step(env);
  }
  int at(int64_t cycle) const {
    auto found = level.find(cycle);
    return found == level.end() ? -1 : found->second;
  }
};

ApbResult traced_access(Env& env, IrqTrace& trace, bool write, uint32_t address, uint32_t data, int64_t done) {
  while (env.access_busy()) trace.step(env);
  if (env.cycle() > done - 2)
    env.model().error("an access to 0x%03x can no longer complete in cycle %lld", address, static_cast<long long>(done));
  trace.run_to(env, done - 2);
  env.start_access(write, address, data);
  while (env.access_busy()) trace.step(env);
  if (env.last_access().done_cycle != done)
    env.model().error("the access to 0x%03x completed in cycle %lld instead of %lld", address,
                      static_cast<long long>(env.last_access().done_cycle), static_cast<long long>(done));
  return env.last_access();
}

void wait_egress(Env& env, int output, size_t cells) {
  env.run_until([&] { return env.model().egress_cells(output) >= cells; }, static_cast<int64_t>(cells) * 8 * kSlot + 4000,
                "cells in the egress buffer");
}

uint32_t reset_tiers() {
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) tiers |= static_cast<uint32_t>(cls) << (3 * cls);
  return tiers;
}

uint32_t tiers_with(int cls, int tier) {
  return (reset_tiers() & ~(7u << (3 * cls))) | (static_cast<uint32_t>(tier) << (3 * cls));
}

// classes of the tagged cells in the order of their first beats on tx_tvalid
std::string departure_classes(Env& env, const std::vector<uint64_t>& tags) {
  std::vector<std::pair<int64_t, int>> order;
  for (uint64_t tag : tags)
    for (const Departure& departure : env.model().record(tag).departures)
      order.emplace_back(departure.present, env.model().record(tag).header.cls);
  std::sort(order.begin(), order.end());
  std::string classes;
  for (const auto& entry : order) classes += static_cast<char>('0' + entry.second);
  return classes;
}

// one input's buffer filled with lossy class 0 cells behind a stalled output, so that every later cell is refused
void fill_input(Env& env, int input, int output) {
  env.set_reserved_min(0, std::min(kMaxCells, 4095));
  env.apply_config();
  env.tx(output).ready_probability = 0;
  for (int index = 0; index < kBufferCells + kEgressCells + 16; ++index) env.send(input, unicast(output, 0));
  wait_received(env, static_cast<int64_t>(kBufferCells + kEgressCells + 32) * 2 * kSlot);
  env.run(8 * kSlot);
  uint32_t used = buf_used(env, input);
  if (used != static_cast<uint32_t>(kBufferCells))
    env.model().error("BUF_USED[%d] reads %u behind the stalled output, expected the whole buffer of %d cells", input, used,
                      kBufferCells);
}

void release_input(Env& env, int output) {
  env.tx(output).ready_probability = 1;
  env.drain(drain_limit());
  env.set_reserved_min(0, kBufferCells / 64);
  env.apply_config();
}

// a cell sent on its own, returned once its first beat is accepted
uint64_t send_probe(Env& env, IrqTrace& trace, int input, const Header& header, CellKind kind, bool need_last) {
  uint64_t tag = env.send(input, header, kind);
  int64_t start = env.cycle();
  while (need_last ? env.model().record(tag).last_cycle < 0 : env.model().record(tag).first_cycle < 0) {
    if (env.cycle() - start > 200 * kSlot) {
      env.model().error("the probe cell on input %d was not received", input);
      break;
    }
    trace.step(env);
  }
  return tag;
}

// two classes of one tier on one output, each class's payload lengths in the order in which its cells are queued
struct DrrPlan {
  const char* what;
  std::array<std::vector<int>, 2> lengths;
  std::array<int, 2> old_quantum;
  std::array<int, 2> new_quantum;
  // the turn in which the copy lands, so the new quanta count from the turn after it
  int copy_turn;
};

struct DrrOrder {
  std::string classes;
  std::vector<int> turns;
};

// deficit round robin over cells that are all present from the start
DrrOrder drr_reference(const DrrPlan& plan) {
  DrrOrder order;
  std::array<int, 2> deficit{};
  std::array<size_t, 2> next{};
  int turn = 0;
  for (int cls = 0; next[0] < plan.lengths[0].size() || next[1] < plan.lengths[1].size(); cls = 1 - cls) {
    const std::vector<int>& lengths = plan.lengths[cls];
    if (next[cls] == lengths.size()) continue;
    deficit[cls] += turn > plan.copy_turn ? plan.new_quantum[cls] : plan.old_quantum[cls];
    while (next[cls] < lengths.size() && lengths[next[cls]] <= deficit[cls]) {
      deficit[cls] -= lengths[next[cls]++];
      order.classes += static_cast<char>('0' + cls);
      order.turns.push_back(turn);
    }
    if (next[cls] == lengths.size()) deficit[cls] = 0;
    ++turn;
  }
  return order;
}

// steps until the count-th cell presented on the output since the call, counting a cell already presented
void wait_presented(Env& env, int output, int count) {
  int64_t start = env.cycle();
  int64_t seen = -1;
  int presented = 0;
  for (;;) {
    int64_t present = env.tx(output).present;
    if (present >= 0 && present != seen) {
      seen = present;
      if (++presented == count) return;
    }
    if (env.cycle() - start > static_cast<int64_t>(count) * (kSlot + 16) * 4) {
      env.model().error("%d cells presented on output %d in %lld cycles, waiting for %d", presented, output,
                        static_cast<long long>(env.cycle() - start), count);
      return;
    }
    env.step();
  }
}

}  // namespace

// two writes to one shadow register ahead of an apply

int scenario_shadow_twice(Env& env, Options& options) {
  int rounds = options.integer("rounds", 3);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  for (int round = 0; round < rounds; ++round) {
    int first = 1 + round % (kPorts - 2);
    int later = first + 1;
    uint64_t first_mask = kPortMask & ~bit(first);
    uint64_t later_mask = kPortMask & ~bit(later);

    // back to back, then separated by another register's write
    env.write(reg::kOutEnable, static_cast<uint32_t>(first_mask));
    if (round % 2) env.write(reg::kXonHyst, 8);
    env.set_out_enable(later_mask);
    env.apply_config();
    env.run(2 * kSlot);
    env.expect_read(reg::kOutActive, static_cast<uint32_t>(later_mask), "OUT_ACTIVE after two OUT_ENABLE writes");

    // the model expects the first output served and the later one masked
    std::vector<uint64_t> tags;
    for (int index = 0; index < 6; ++index) {
      tags.push_back(env.send(index % kPorts, unicast(first, index % 4)));
      tags.push_back(env.send((index + 3) % kPorts, unicast(later, index % 4)));
    }
    wait_received(env, 200 * kSlot);
    env.run(4 * kSlot);
    env.wait_flush_done(flush_limit());
    change_outputs(env, 0, bit(later));
    env.drain(drain_limit());
    for (size_t index = 0; index < tags.size(); ++index) {
      uint64_t expected = index % 2 ? 0 : bit(first);
      if (env.model().record(tags[index]).departed != expected)
        env.model().error("round %d: a cell for output %d left on 0x%llx, expected 0x%llx with OUT_ENABLE 0x%llx", round,
                          index % 2 ? later : first,
                          static_cast<unsigned long long>(env.model().record(tags[index]).departed),
                          static_cast<unsigned long long>(expected), static_cast<unsigned long long>(later_mask));
    }
  }

  // swapped tiers written first and the reset tiers after them leave class 7 on top
  const int output = 3;
  env.write(reg::kClassTier, tiers_with(0, 7) & ~(7u << 21));
  env.write(reg::kClassTier, tiers_with(1, 0));
  env.apply_config();
  env.tx(output).ready_probability = 0;
  std::vector<uint64_t> low_tags;
  std::vector<uint64_t> high_tags;
  for (int index = 0; index < 12; ++index) {
    low_tags.push_back(env.send(index % kPorts, unicast(output, 0)));
    high_tags.push_back(env.send((index + 1) % kPorts, unicast(output, 7)));
  }
  wait_egress(env, output, low_tags.size() + high_tags.size());
  env.tx(output).ready_probability = 1;
  env.drain(drain_limit());
  std::vector<uint64_t> both = low_tags;
  both.insert(both.end(), high_tags.begin(), high_tags.end());
  std::string order = departure_classes(env, both);
  std::printf("RESULT %s classes in departure order after two CLASS_TIER writes: %s\n", env.test_name.c_str(),
              order.c_str());

  // the first cell reached a stalled port alone and keeps its place
  std::string rest = order.empty() ? order : order.substr(1);
  size_t last_high = rest.rfind('7');
  size_t first_low = rest.find('0');
  if (order.size() != both.size() || (last_high != std::string::npos && first_low < last_high))
    env.model().error("class 0 left ahead of class 7 after the CLASS_TIER writes, order %s", order.c_str());
  env.write(reg::kClassTier, reset_tiers());
  env.apply_config();
  env.check_quiescent();
  return env.finish(true);
}

// CTRL.APPLY written again while the first apply is pending

int scenario_apply_pending(Env& env, Options& options) {
  int rounds = options.integer("rounds", 6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  for (int round = 0; round < rounds; ++round) {
    const int pending_output = 1 + round % 3;
    const int late_output = 5;
    uint64_t copied = kPortMask & ~bit(pending_output);
    uint64_t left = copied & ~bit(late_output);
    env.set_out_enable(copied);

    // the copy lands at target, the second APPLY completes in the slot before it and the late write after it
    int64_t target = env.model().next_slot_start(env.cycle() + 3 * kSlot);
    int64_t again_done = target - 1 - round % (kSlot - 3);
    int64_t late_done = std::max(target + (round % 2 ? 2 : 0), again_done + 3);
    if (late_done >= target + kSlot) env.model().error("round %d: no cycle left for the late write in the slot of the copy", round);

    env.poll_flush = false;
    ApbResult apply = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, target - kSlot);
    if (apply.error) env.model().error("round %d: CTRL.APPLY returned pslverr", round);
    env.model().apply(env.shadow(), apply.done_cycle);
    ApbResult again = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, again_done);
    if (again.error) env.model().error("round %d: CTRL.APPLY written while an apply was pending returned pslverr", round);
    access_done_at(env, true, reg::kOutEnable, static_cast<uint32_t>(left), late_done);
    env.shadow().out_enable = left;

    // cells for the late output must leave, it stays in service
    std::vector<uint64_t> tags;
    for (int index = 0; index < 4; ++index) tags.push_back(env.send(index, unicast(late_output, index)));
    uint32_t ctrl = env.read(reg::kCtrl);
    env.run(2 * kSlot);
    uint32_t status = env.read(reg::kStatus);
    uint32_t active = env.read(reg::kOutActive);
    env.poll_flush = true;
    std::printf("RESULT %s round %d: copy at %lld, second APPLY pready at %lld, late OUT_ENABLE pready at %lld, "
                "CTRL 0x%x, OUT_ACTIVE 0x%x\n",
                env.test_name.c_str(), round, static_cast<long long>(target), static_cast<long long>(again_done),
                static_cast<long long>(late_done), ctrl, active);
    if (ctrl & reg::kCtrlApply) env.model().error("round %d: CTRL.APPLY reads 1 after the copy", round);
    if (status & reg::kStatusApplyPending) env.model().error("round %d: STATUS[1] reads 1 two slots after the copy", round);
    if (active != static_cast<uint32_t>(copied))
      env.model().error("round %d: OUT_ACTIVE reads 0x%x, expected 0x%llx from the one copy", round, active,
                        static_cast<unsigned long long>(copied));
    env.run(4 * kSlot);
    env.expect_read(reg::kOutActive, static_cast<uint32_t>(copied), "OUT_ACTIVE six slots after the copy");

    wait_received(env, 200 * kSlot);
    env.wait_flush_done(flush_limit());
    env.drain(drain_limit());
    for (uint64_t tag : tags)
      if (env.model().record(tag).departed != bit(late_output))
        env.model().error("round %d: a cell for output %d left on 0x%llx", round, late_output,
                          static_cast<unsigned long long>(env.model().record(tag).departed));
    env.set_out_enable(kPortMask);
    env.apply_config();
    env.wait_flush_done(flush_limit());
  }
  env.check_quiescent();
  return env.finish(false);
}

// INT_STATUS written in the cycle in which a malformed cell or a refused lossless cell sets the same bit

int scenario_int_clear_race(Env& env, Options& options) {
  int repeats = options.integer("repeats", 2);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  IrqTrace trace;
  const int input = 1;
  const int output = 2;
  const int lossless = 3;
  int checked = 0;

  auto race = [&](uint32_t flag, int offset, int64_t set_cycle, const char* what) {
    ApbResult write = traced_access(env, trace, true, reg::kIntStatus, flag, set_cycle + offset);
    if (write.error) env.model().error("INT_STATUS write returned pslverr");
    trace.run_to(env, set_cycle + 3);
    bool kept = offset <= 0;
    uint32_t status = env.read(reg::kIntStatus);
    std::printf("RESULT %s %s: set in cycle %lld, clear with pready at %+d, INT_STATUS 0x%02x, irq %d %d\n",
                env.test_name.c_str(), what, static_cast<long long>(set_cycle), offset, status, trace.at(set_cycle),
                trace.at(set_cycle + 1));
    if (((status & flag) != 0) != kept)
      env.model().error("%s: INT_STATUS reads 0x%02x after a clear with pready %+d cycles from the set, expected the bit %s",
                        what, status, offset, kept ? "set" : "clear");
    if (trace.at(set_cycle) != 1 || trace.at(set_cycle + 1) != static_cast<int>(kept))
      env.model().error("%s: irq %d in the set cycle %lld and %d after it, expected 1 and %d", what, trace.at(set_cycle),
                        static_cast<long long>(set_cycle), trace.at(set_cycle + 1), kept);
    env.write(reg::kIntStatus, flag);
    env.expect_read(reg::kIntStatus, 0, "INT_STATUS after the clear between probes");
    ++checked;
  };

  // malformed cells: the bit reads 1 from the ninth cycle after the last beat
  env.write(reg::kIntEnable, reg::kIntMalformed);
  for (int repeat = 0; repeat < repeats; ++repeat)
    for (int offset = -1; offset <= 1; ++offset) {
      uint64_t tag = send_probe(env, trace, input, unicast(output, 0), CellKind::HeaderCheck, true);
      race(reg::kIntMalformed, offset, env.model().malformed_flag_cycle(tag), "malformed cell");
    }

  // refused lossless cells: the bit reads 1 from the fifth cycle after the first beat
  env.set_lossless(bit(lossless));
  fill_input(env, input, output);
  env.write(reg::kIntEnable, reg::kIntLosslessDrop);
  for (int repeat = 0; repeat < repeats; ++repeat)
    for (int offset = -1; offset <= 1; ++offset) {
      uint64_t tag = send_probe(env, trace, input, unicast(output, lossless), CellKind::Good, false);
      race(reg::kIntLosslessDrop, offset, env.model().record(tag).first_cycle + 5, "refused lossless cell");
      wait_received(env, 20 * kSlot);
    }
  env.write(reg::kIntEnable, 0);
  release_input(env, output);
  env.set_lossless(0);
  env.apply_config();
  std::printf("RESULT %s probes %d\n", env.test_name.c_str(), checked);
  env.check_quiescent();
  return env.finish(false);
}

// first cycle of INT_STATUS bits 0, 1 and 3 against the cell whose first beat sets them

int scenario_int_cycle(Env& env, Options& options) {
  int repeats = options.integer("repeats", 2);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  IrqTrace trace;
  const int input = 1;
  const int output = 2;
  const int lossless = 3;

  // the register reads 0 with penable a cycle before the expected cycle and 1 from it, and irq rises with INT_STATUS
  auto check_rise = [&](uint32_t address, uint32_t flag, int64_t expected, bool early_read, const char* what) {
    int64_t penable = early_read ? expected - 1 : expected;
    uint32_t value = traced_access(env, trace, false, address, 0, penable + 1).data;
    trace.run_to(env, expected + 2);
    std::printf("RESULT %s %s: expected in cycle %lld, irq %d %d, 0x%03x reads 0x%02x with penable in %lld\n",
                env.test_name.c_str(), what, static_cast<long long>(expected), trace.at(expected - 1), trace.at(expected),
                address, value, static_cast<long long>(penable));
    if (trace.at(expected - 1) != 0 || trace.at(expected) != 1)
      env.model().error("%s: irq %d in cycle %lld and %d in cycle %lld, expected the rise in %lld", what,
                        trace.at(expected - 1), static_cast<long long>(expected - 1), trace.at(expected),
                        static_cast<long long>(expected), static_cast<long long>(expected));
    if (((value & flag) != 0) != !early_read)
      env.model().error("%s: 0x%03x read with penable in cycle %lld returned 0x%02x, expected bit 0x%x %s", what, address,
                        static_cast<long long>(penable), value, flag, early_read ? "clear" : "set");
  };

  // bit 3, a lossless cell refused at a full buffer
  env.set_lossless(bit(lossless));
  fill_input(env, input, output);
  env.write(reg::kIntEnable, reg::kIntLosslessDrop);
  for (int repeat = 0; repeat < 2 * repeats; ++repeat) {
    uint64_t tag = send_probe(env, trace, input, unicast(output, lossless), CellKind::Good, false);
    check_rise(reg::kIntStatus, reg::kIntLosslessDrop, env.model().record(tag).first_cycle + 5, repeat % 2 == 0,
               "refused lossless cell");
    wait_received(env, 20 * kSlot);
    env.write(reg::kIntStatus, reg::kIntLosslessDrop);
  }
  env.write(reg::kIntEnable, 0);
  release_input(env, output);
  env.set_lossless(0);
  env.apply_config();

  // bits 1 and 0 from a flipped free-list word, which the cell at index C of a batch takes after a drain
  const int victim = 0;
  auto prefill = [&] {
    for (int index = 0; index < kBufferCells + 32; ++index) env.send(victim, unicast(output, index % 4));
    env.drain(drain_limit());
  };
  auto free_list_round = [&](bool double_bit, bool early_read) {
    uint32_t flag = double_bit ? reg::kIntUncorrectable : reg::kIntCorrected;
    env.write(reg::kIntEnable, flag);
    env.inject_error(victim, reg::kMemFreeList, double_bit);
    std::vector<uint64_t> batch;
    for (int index = 0; index <= kBufferCells; ++index) batch.push_back(env.send(victim, unicast(output, index % 4)));
    uint64_t taker = batch.back();
    int64_t start = env.cycle();
    while (env.model().record(taker).first_cycle < 0) {
      if (env.cycle() - start > static_cast<int64_t>(kBufferCells) * 3 * kSlot) {
        env.model().error("the free-list word's taker was not received");
        break;
      }
      trace.step(env);
    }
    int64_t first = env.model().record(taker).first_cycle;
    if (double_bit) {
      // FENCED shows the error in the same cycle as INT_STATUS[0]
      check_rise(reg::kFenced, static_cast<uint32_t>(bit(victim)), first + 5, early_read, "double-bit free-list word");
      env.model().fence_seen(victim, env.cycle());
    } else {
      check_rise(reg::kIntStatus, flag, first + 4, early_read, "single-bit free-list word");
    }
    env.drain(drain_limit());
    env.write(reg::kIntStatus, flag);
    env.write(reg::kIntEnable, 0);
  };
  prefill();
  for (int repeat = 0; repeat < repeats; ++repeat) free_list_round(false, repeat % 2 == 0);
  for (int repeat = 0; repeat < repeats; ++repeat) {
    if (repeat > 0) {
      env.reset(3);
      for (int port = 0; port < kPorts; ++port) env.rx(port).queue.clear();
      env.shadow() = ActiveConfig();
      wait_sweep(env);
      prefill();
    }
    free_list_round(true, repeat % 2 == 0);

    // the flipped word holds the pointer of the first cell freed after the injection
    int64_t freed = kBufferCells + 32 + (repeat == 0 ? static_cast<int64_t>(repeats) * (kBufferCells + 1) : 0);
    int address = static_cast<int>(freed % kBufferCells);
    uint32_t record = env.read(reg::kEccFirst);
    if (!(record & reg::kEccFirstValid) || reg::ecc_first_memory(record) != reg::kMemFreeList ||
        reg::ecc_first_input(record) != victim || reg::ecc_first_address(record) != address)
      env.model().error("ECC_FIRST reads 0x%08x, expected valid, memory 0, input %d, address %d", record, victim, address);
  }
  env.check_quiescent();
  return env.finish(false);
}

// DRR_QUANTUM applied in the middle of a class's turn

int scenario_drr_apply(Env& env, Options& options) {
  int rounds = options.integer("rounds", 4);
  if (!options.all_used()) return 1;

  // The first plan carries what charged cells leave of a deficit. In the other two, class 1 builds its deficit
  // over turns that send nothing, so a turn that starts from the quantum alone changes the order.
  std::vector<int> mixed(3, 240);
  mixed.insert(mixed.end(), 14, 40);
  const std::vector<DrrPlan> plans = {
      {"remainder", {std::vector<int>(20, 100), std::vector<int>(20, 100)}, {650, 350}, {150, 250}, 0},
      {"charged and built", {mixed, std::vector<int>(8, 200)}, {240, 90}, {100, 60}, 6},
      {"built", {mixed, std::vector<int>(8, 200)}, {240, 60}, {100, 30}, 6},
  };

  wait_sweep(env);
  const int output = 3;
  const std::array<int, 2> inputs = {0, 1};
  const int plug_input = 2;
  env.write(reg::kClassTier, tiers_with(1, 0));
  env.apply_config();
  int failures = 0;
  for (int round = 0; round < rounds; ++round)
    for (const DrrPlan& plan : plans) {
      DrrOrder expected = drr_reference(plan);
      auto in_copy_turn = std::find(expected.turns.begin(), expected.turns.end(), plan.copy_turn);
      int first = static_cast<int>(in_copy_turn - expected.turns.begin());
      int last = static_cast<int>(std::find_if(in_copy_turn, expected.turns.end(),
                                               [&](int turn) { return turn != plan.copy_turn; }) -
                                  expected.turns.begin()) -
                 1;
      if (last - first < 5) {
        env.model().error("%s: the copy turn holds %d cells, too few to land the copy inside it", plan.what,
                          last - first + 1);
        return env.finish(true);
      }
      for (int cls = 0; cls < 2; ++cls)
        env.write(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(plan.old_quantum[cls]));
      env.apply_config();

      // a flush starts the turns of every tier at class 0
      change_outputs(env, bit(output), 0);
      env.wait_flush_done(flush_limit());
      change_outputs(env, 0, bit(output));

      // a class 7 cell holds the stalled port while both classes fill the egress buffer, each from one input in order
      env.tx(output).ready_probability = 0;
      uint64_t plug = env.send(plug_input, unicast(output, 7));
      wait_egress(env, output, 1);
      std::vector<uint64_t> tags;
      for (int cls = 0; cls < 2; ++cls) {
        for (int length : plan.lengths[cls]) {
          Header header = unicast(output, cls);
          header.length = length;
          tags.push_back(env.send(inputs[cls], header));
        }
        wait_egress(env, output, 1 + tags.size());
      }
      for (int cls = 0; cls < 2; ++cls)
        env.write(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(plan.new_quantum[cls]));

      // the apply starts at a round's own offset after the first cell of the copy turn is presented, so that the
      // copy lands at least one cell before the last cell of that turn
      int64_t release = env.model().next_slot_start(env.cycle() + 2 * kSlot);
      env.run_until([&] { return env.cycle() >= release; }, 4 * kSlot, "the release of the port");
      env.tx(output).ready_probability = 1;
      wait_presented(env, output, first + 2);
      int64_t turn_start = env.tx(output).present;
      env.run(round * (kSlot + 1) % (3 * kSlot - 3));
      ApbResult apply = env.access(true, reg::kCtrl, reg::kCtrlApply);
      if (apply.error) env.model().error("%s round %d: CTRL.APPLY returned pslverr", plan.what, round);
      env.model().apply(env.shadow(), apply.done_cycle);
      int64_t copy = env.model().next_slot_start(apply.done_cycle + 1);

      // a turn that starts from the quantum alone can leave a class with cells that never fit
      auto departed = [&] {
        for (uint64_t tag : tags)
          if (env.model().record(tag).departures.empty()) return false;
        return true;
      };
      env.run_until(departed, static_cast<int64_t>(tags.size() + 4) * (kSlot + 16) * 4, "every cell to leave");
      std::string seen = departure_classes(env, tags);
      std::vector<int64_t> presents;
      for (uint64_t tag : tags)
        for (const Departure& departure : env.model().record(tag).departures) presents.push_back(departure.present);
      std::sort(presents.begin(), presents.end());

      std::printf("RESULT %s %s round %d: plug presented at %lld, copy turn from %lld, copy at %lld (%lld cycles in)\n",
                  env.test_name.c_str(), plan.what, round,
                  static_cast<long long>(env.model().record(plug).departures.empty()
                                             ? -1
                                             : env.model().record(plug).departures[0].present),
                  static_cast<long long>(turn_start), static_cast<long long>(copy),
                  static_cast<long long>(copy - turn_start));
      std::printf("RESULT %s %s round %d: expected %s\nRESULT %s %s round %d: seen     %s\n", env.test_name.c_str(),
                  plan.what, round, expected.classes.c_str(), env.test_name.c_str(), plan.what, round, seen.c_str());
      if (seen != expected.classes) {
        ++failures;
        env.model().error("%s round %d: classes 0 and 1 left in order %s, expected %s with quanta %d and %d up to turn "
                          "%d, in which the copy lands, and %d and %d after it",
                          plan.what, round, seen.c_str(), expected.classes.c_str(), plan.old_quantum[0],
                          plan.old_quantum[1], plan.copy_turn, plan.new_quantum[0], plan.new_quantum[1]);
      } else if (presents[first] >= copy || presents[last] < copy) {
        ++failures;
        env.model().error("%s round %d: the copy at cycle %lld missed the turn presented from %lld to %lld",
                          plan.what, round, static_cast<long long>(copy), static_cast<long long>(presents[first]),
                          static_cast<long long>(presents[last]));
      }
      env.drain(drain_limit());
    }
  std::printf("RESULT %s rounds with a wrong order: %d\n", env.test_name.c_str(), failures);
  for (int cls = 0; cls < 2; ++cls) env.write(reg::kDrrQuantum + 4 * cls, 256);
  env.write(reg::kClassTier, reset_tiers());
  env.apply_config();
  env.check_quiescent();
  return env.finish(true);
}

// CTRL.APPLY with pready in a slot-start cycle, shadow writes with pready in the slot-start cycle of a copy, and
// reads and writes with penable on either side of the copy

int scenario_apply_slot_start(Env& env, Options& options) {
  int rounds = options.integer("rounds", 6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int output = 3;
  const int plug_input = 4;
  const int disabled = 5;
  const int paused = 6;
  const uint32_t swapped = tiers_with(0, 7) & ~(7u << 21);
  int failures = 0;

  // a class 3 cell on the stalled port, three class 0 cells and three class 7 cells waiting behind it
  auto load = [&] {
    env.tx(output).ready_probability = 0;
    env.send(plug_input, unicast(output, 3));
    wait_egress(env, output, 1);
    std::vector<uint64_t> tags;
    for (int index = 0; index < 3; ++index) {
      tags.push_back(env.send(index, unicast(output, 0)));
      tags.push_back(env.send(kPorts - 1 - index, unicast(output, 7)));
    }
    wait_egress(env, output, 1 + tags.size());
    return tags;
  };
  auto run_to = [&](int64_t cycle) {
    if (env.cycle() > cycle)
      env.model().error("cycle %lld has passed, the test is at %lld", static_cast<long long>(cycle),
                        static_cast<long long>(env.cycle()));
    while (env.cycle() < cycle) env.step();
  };
  auto finish_access = [&](int64_t done, const char* what) {
    while (env.access_busy()) env.step();
    if (env.last_access().done_cycle != done)
      env.model().error("%s completed in cycle %lld instead of %lld", what,
                        static_cast<long long>(env.last_access().done_cycle), static_cast<long long>(done));
    return env.last_access();
  };
  auto check_order = [&](const std::vector<uint64_t>& tags, const std::string& expected, const char* what) {
    std::string seen = departure_classes(env, tags);
    std::printf("RESULT %s %s: classes in departure order %s, expected %s\n", env.test_name.c_str(), what,
                seen.c_str(), expected.c_str());
    if (seen != expected) env.model().error("%s: classes left in order %s, expected %s", what, seen.c_str(), expected.c_str());
    return seen == expected;
  };

  // The apply completes in slot-start cycle t, so the copy is made at t + S. The plug's last beat is accepted in
  // cycle t + S - 2, so the next cell is presented in t + S - 1 under the old tiers and the one after it in
  // t + 2S - 1, three cycles or more into the new tiers. One register is read with penable rising in t + S - 1 and
  // again in t + S + 2.
  struct Probe {
    const char* name;
    uint32_t address;
    uint32_t mask;
    bool before;
  };
  const Probe probes[] = {
      {"CTRL.APPLY", reg::kCtrl, reg::kCtrlApply, true},
      {"STATUS[1]", reg::kStatus, reg::kStatusApplyPending, true},
      {"OUT_ACTIVE", reg::kOutActive, static_cast<uint32_t>(bit(disabled)), true},
      {"FLUSH_BUSY", reg::kFlushBusy, static_cast<uint32_t>(bit(disabled)), false},
  };
  for (int round = 0; round < rounds; ++round) {
    const Probe& probe = probes[round % 4];
    int errors = env.model().errors();
    std::vector<uint64_t> tags = load();
    env.write(reg::kClassTier, swapped);
    env.set_out_enable(kPortMask & ~bit(disabled));

    env.poll_flush = false;
    int64_t ready = env.model().next_slot_start(env.cycle() + 3 * kSlot);
    int64_t copy = ready + kSlot;
    run_to(ready - 2);
    env.start_access(true, reg::kCtrl, reg::kCtrlApply);
    env.step();
    env.tx(output).ready_probability = 1;
    ApbResult apply = finish_access(ready, "CTRL.APPLY write");
    if (apply.error) env.model().error("round %d: CTRL.APPLY returned pslverr", round);
    env.model().apply(env.shadow(), apply.done_cycle);
    uint32_t before = access_done_at(env, false, probe.address, 0, copy).data & probe.mask;
    uint32_t after = access_done_at(env, false, probe.address, 0, copy + 3).data & probe.mask;
    env.poll_flush = true;

    env.drain(drain_limit());
    std::vector<int64_t> presents;
    for (uint64_t tag : tags)
      for (const Departure& departure : env.model().record(tag).departures) presents.push_back(departure.present);
    std::sort(presents.begin(), presents.end());
    int64_t first = presents.empty() ? -1 : presents[0];
    std::printf("RESULT %s ready round %d: APPLY pready at %lld, copy expected at %lld, %s %d with penable at "
                "%+d and %d at %+d, first cell presented at %+lld\n",
                env.test_name.c_str(), round, static_cast<long long>(ready), static_cast<long long>(copy), probe.name,
                before != 0, -1, after != 0, 2, static_cast<long long>(first - copy));
    if ((before != 0) != probe.before || (after != 0) == probe.before)
      env.model().error("round %d: %s reads %d with penable in the cycle before the copy at %lld and %d two cycles "
                        "after it, expected %d and %d",
                        round, probe.name, before != 0, static_cast<long long>(copy), after != 0, probe.before,
                        !probe.before);
    if (first != copy - 1)
      env.model().error("round %d: the first cell after the plug was presented at %lld, expected %lld, the cycle after "
                        "the plug's last beat",
                        round, static_cast<long long>(first), static_cast<long long>(copy - 1));
    check_order(tags, "700077", "ready round, the old tiers before the copy and the new ones from the next cell");

    env.write(reg::kClassTier, reset_tiers());
    env.wait_flush_done(flush_limit());
    change_outputs(env, 0, bit(disabled));
    if (env.model().errors() != errors) ++failures;
  }

  // The apply completes between the slot start S cycles ahead of the copy and three cycles before it, and a shadow
  // write completes in the slot-start cycle of the copy. The write waits for the next apply, and a LOSSLESS write that
  // leaves a lossless class without reserved cells is refused.
  for (int round = 0; round < rounds; ++round) {
    int variant = round % 3;
    int errors = env.model().errors();
    std::vector<uint64_t> tags;
    if (variant == 0) tags = load();
    if (variant == 2) env.set_reserved_min(paused, 0);
    int64_t copy = env.model().next_slot_start(env.cycle() + 3 * kSlot);
    int64_t apply_done = copy - kSlot + round % (kSlot - 2);

    env.poll_flush = false;
    ApbResult apply = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, apply_done);
    if (apply.error) env.model().error("round %d: CTRL.APPLY returned pslverr", round);
    env.model().apply(env.shadow(), apply.done_cycle);
    const char* what = variant == 0 ? "CLASS_TIER" : variant == 1 ? "OUT_ENABLE" : "LOSSLESS";
    ApbResult late;
    if (variant == 0) late = access_done_at(env, true, reg::kClassTier, swapped, copy);
    if (variant == 1) late = access_done_at(env, true, reg::kOutEnable, static_cast<uint32_t>(kPortMask & ~bit(disabled)), copy);
    if (variant == 2) late = access_done_at(env, true, reg::kLossless, static_cast<uint32_t>(bit(paused)), copy);
    env.poll_flush = true;
    std::printf("RESULT %s late round %d: APPLY pready at %+lld from the copy at %lld, %s write pready at the copy, "
                "pslverr %d\n",
                env.test_name.c_str(), round, static_cast<long long>(apply_done - copy), static_cast<long long>(copy),
                what, late.error);
    if (late.error != (variant == 2))
      env.model().error("round %d: %s write with pready in the slot-start cycle of the copy returned pslverr %d, "
                        "expected %d",
                        round, what, late.error, variant == 2);
    env.run(2 * kSlot);
    env.expect_read(reg::kCtrl, 0, "CTRL two slots after the copy");

    if (variant == 0) {
      env.expect_read(reg::kClassTier, swapped, "CLASS_TIER shadow written in the slot-start cycle of the copy");
      env.drain(drain_limit());
      check_order(tags, "777000", "late CLASS_TIER write, the tiers before it");
      env.apply_config();
      tags = load();
      env.drain(drain_limit());
      check_order(tags, "000777", "late CLASS_TIER write, copied by the next apply");
      env.write(reg::kClassTier, reset_tiers());
      env.apply_config();
    } else if (variant == 1) {
      env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE after the late OUT_ENABLE write");
      env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY after the late OUT_ENABLE write");
      env.shadow().out_enable = kPortMask & ~bit(disabled);
      env.apply_config();
      env.run(2 * kSlot);
      env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask & ~bit(disabled)),
                      "OUT_ACTIVE after the next apply");
      env.wait_flush_done(flush_limit());
      change_outputs(env, 0, bit(disabled));
    } else {
      env.expect_read(reg::kLossless, 0, "LOSSLESS after a refused write");
      env.set_reserved_min(paused, kBufferCells / 64);
      env.apply_config();
    }
    if (env.model().errors() != errors) ++failures;
  }

  // One register read per apply, with penable rising in the last cycle that must show the old value or in the first
  // cycle that must show the new one. The apply clears OUT_ENABLE[5] and completes 3 to S cycles before the copy.
  struct Edge {
    const char* name;
    uint32_t address;
    uint32_t mask;
    int penable;
    uint32_t expected;
  };
  const uint32_t all_active = static_cast<uint32_t>(kPortMask);
  const uint32_t one_out = static_cast<uint32_t>(kPortMask & ~bit(disabled));
  const Edge edges[] = {
      {"CTRL.APPLY", reg::kCtrl, reg::kCtrlApply, -1, reg::kCtrlApply},
      {"CTRL.APPLY", reg::kCtrl, reg::kCtrlApply, 0, 0},
      {"STATUS[1]", reg::kStatus, reg::kStatusApplyPending, -1, reg::kStatusApplyPending},
      {"STATUS[1]", reg::kStatus, reg::kStatusApplyPending, 0, 0},
      {"OUT_ACTIVE", reg::kOutActive, all_active, -1, all_active},
      {"OUT_ACTIVE", reg::kOutActive, all_active, 0, one_out},
      {"FLUSH_BUSY", reg::kFlushBusy, all_active, 0, 0},
      {"FLUSH_BUSY", reg::kFlushBusy, all_active, 1, static_cast<uint32_t>(bit(disabled))},
  };
  int edge_failures = 0;
  for (const Edge& edge : edges)
    for (int lead = 3; lead <= kSlot; ++lead) {
      int errors = env.model().errors();
      env.set_out_enable(kPortMask & ~bit(disabled));

      env.poll_flush = false;
      int64_t copy = env.model().next_slot_start(env.cycle() + 3 * kSlot);
      ApbResult apply = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, copy - lead);
      if (apply.error) env.model().error("edge %s %+d: CTRL.APPLY returned pslverr", edge.name, edge.penable);
      env.model().apply(env.shadow(), apply.done_cycle);
      uint32_t seen = access_done_at(env, false, edge.address, 0, copy + edge.penable + 1).data & edge.mask;
      env.poll_flush = true;

      std::printf("RESULT %s edge %s: APPLY pready at %+d from the copy at %lld, penable at %+d reads 0x%08x, "
                  "expected 0x%08x\n",
                  env.test_name.c_str(), edge.name, -lead, static_cast<long long>(copy), edge.penable, seen,
                  edge.expected);
      if (seen != edge.expected)
        env.model().error("%s reads 0x%08x with penable rising %d cycles from the copy at %lld (CTRL.APPLY pready %d "
                          "cycles before it), expected 0x%08x",
                          edge.name, seen, edge.penable, static_cast<long long>(copy), lead, edge.expected);

      env.wait_flush_done(flush_limit());
      change_outputs(env, 0, bit(disabled));
      if (env.model().errors() != errors) ++edge_failures;
    }
  std::printf("RESULT %s edge rounds with an error: %d\n", env.test_name.c_str(), edge_failures);

  // A LOSSLESS or RESERVED_MIN write that leaves class 6 lossless without reserved cells, with penable rising in the
  // cycle before the copy (refused) or in the copy cycle (accepted, and every apply refused until the rule holds).
  int rule_failures = 0;
  for (int round = 0; round < 4; ++round) {
    const bool reserved_write = round / 2 == 1;
    const int penable = round % 2 == 0 ? -1 : 0;
    const bool accepted = penable == 0;
    const char* what = reserved_write ? "RESERVED_MIN[6]" : "LOSSLESS";
    int errors = env.model().errors();
    if (reserved_write) {
      env.set_lossless(static_cast<uint32_t>(bit(paused)));
      env.apply_config();
    } else {
      env.set_reserved_min(paused, 0);
    }
    const uint32_t address = reserved_write ? reg::kReservedMin + 4 * paused : reg::kLossless;
    const uint32_t data = reserved_write ? 0 : static_cast<uint32_t>(bit(paused));
    const uint32_t kept = reserved_write ? static_cast<uint32_t>(kBufferCells / 64) : 0;

    env.poll_flush = false;
    int64_t copy = env.model().next_slot_start(env.cycle() + 3 * kSlot);
    int lead = round % 2 == 0 ? kSlot : 3;
    ApbResult apply = access_done_at(env, true, reg::kCtrl, reg::kCtrlApply, copy - lead);
    if (apply.error) env.model().error("rule round %d: CTRL.APPLY returned pslverr", round);
    env.model().apply(env.shadow(), apply.done_cycle);
    ApbResult write = access_done_at(env, true, address, data, copy + penable + 1);
    env.poll_flush = true;
    std::printf("RESULT %s rule round %d: %s write with penable at %+d from the copy at %lld, pslverr %d, expected %d\n",
                env.test_name.c_str(), round, what, penable, static_cast<long long>(copy), write.error, !accepted);
    if (write.error == accepted)
      env.model().error("rule round %d: %s write 0x%08x with penable rising %d cycles from the copy at %lld returned "
                        "pslverr %d, expected %d",
                        round, what, data, penable, static_cast<long long>(copy), write.error, !accepted);
    env.run(2 * kSlot);
    env.expect_read(address, write.error ? kept : data, "the shadow after the write around the copy");

    if (!write.error) {
      if (reserved_write)
        env.shadow().reserved_min[paused] = 0;
      else
        env.shadow().lossless = static_cast<uint32_t>(bit(paused));
      env.expect_error(true, reg::kCtrl, reg::kCtrlApply, "CTRL.APPLY with a lossless class without reserved cells");
      if (env.read(reg::kStatus) & reg::kStatusApplyPending)
        env.model().error("rule round %d: STATUS[1] reads 1 after a refused apply", round);
      env.expect_read(reg::kCtrl, 0, "CTRL after the refused apply");
      env.expect_error(true, reg::kCtrl, reg::kCtrlApply, "a second CTRL.APPLY before the rule holds");
    }
    env.set_reserved_min(paused, kBufferCells / 64);
    env.apply_config();
    env.set_lossless(0);
    env.apply_config();
    env.expect_read(reg::kLossless, 0, "LOSSLESS after the rule round");
    if (env.model().errors() != errors) ++rule_failures;
  }
  std::printf("RESULT %s rule rounds with an error: %d\n", env.test_name.c_str(), rule_failures);

  std::printf("RESULT %s rounds with an error: %d\n", env.test_name.c_str(), failures);
  env.check_quiescent();
  return env.finish(true);
}

// cell counts above 2C - 1, which the small build's 12-bit fields can hold

int scenario_clip_cells(Env& env, Options& options) {
  if (!options.all_used()) return 1;
  if (kMaxCells >= 4095) {
    std::printf("ERROR the fields of this build cannot hold a value above 2C - 1\nFAIL %s\n", env.test_name.c_str());
    return 1;
  }

  wait_sweep(env);
  env.set_rx_gap(0.0);
  const int output = 2;

  // a reserved minimum clipped to 2C - 1 keeps the whole buffer for its class
  {
    const int input = 0;
    const int value = 2 * kBufferCells + 16;
    env.set_reserved_min(1, value);
    env.apply_config();
    env.expect_read(reg::kReservedMin + 4, static_cast<uint32_t>(value), "RESERVED_MIN[1] above 2C - 1");
    env.tx(output).ready_probability = 0;
    for (int index = 0; index < kBufferCells + kEgressCells + 16; ++index) env.send(input, unicast(output, 1));
    wait_received(env, static_cast<int64_t>(kBufferCells + kEgressCells + 32) * 2 * kSlot);
    env.run(8 * kSlot);
    uint32_t used = buf_used(env, input);
    std::printf("RESULT %s RESERVED_MIN[1] %d: BUF_USED %u\n", env.test_name.c_str(), value, used);
    if (used != static_cast<uint32_t>(kBufferCells))
      env.model().error("RESERVED_MIN[1] of %d: BUF_USED[%d] reads %u, expected the whole buffer of %d cells", value, input,
                        used, kBufferCells);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());
  }
  env.set_reserved_min(1, kBufferCells / 64);
  env.apply_config();

  // a headroom clipped to 2C - 1 takes every cell of a lossless class past its limit
  const int lossless = 3;
  {
    const int input = 1;
    const int value = 2 * kBufferCells + 16;
    env.set_lossless(bit(lossless));
    env.set_headroom(lossless, value);
    env.apply_config();
    env.expect_read(reg::kHeadroom + 4 * lossless, static_cast<uint32_t>(value), "HEADROOM[3] above 2C - 1");
    env.rx(input).xoff_delay = -1;
    env.tx(output).ready_probability = 0;
    for (int index = 0; index < kBufferCells + kEgressCells + 16; ++index) env.send(input, unicast(output, lossless));
    wait_received(env, static_cast<int64_t>(kBufferCells + kEgressCells + 32) * 2 * kSlot);
    env.run(8 * kSlot);
    uint32_t used = buf_used(env, input);
    std::printf("RESULT %s HEADROOM[3] %d: BUF_USED %u\n", env.test_name.c_str(), value, used);
    if (used != static_cast<uint32_t>(kBufferCells))
      env.model().error("HEADROOM[3] of %d: BUF_USED[%d] reads %u, expected the whole buffer of %d cells", value, input,
                        used, kBufferCells);
    env.tx(output).ready_probability = 1;
    env.drain(drain_limit());
    env.rx(input).xoff_delay = 0;
    env.set_headroom(lossless, kBufferCells / 64);
    env.apply_config();
  }

  // XON_HYST clipped to 2C - 1 sets the use at which xoff falls
  {
    const int input = 2;
    const int reserved = 8;
    const int headroom = 16;
    const int alpha = 9;
    const int value = 3000;
    env.set_reserved_min(lossless, reserved);
    env.set_headroom(lossless, headroom);
    env.set_alpha(lossless, alpha);
    env.set_xon_hyst(value);
    env.apply_config();
    env.expect_read(reg::kXonHyst, static_cast<uint32_t>(value), "XON_HYST above 2C - 1");

    // class 3 alone in the buffer, so the shared use is the class's own
    int reserved_total = reserved;
    for (int cls = 0; cls < kClasses; ++cls)
      if (cls != lossless) reserved_total += env.shadow().reserved_min[cls];
    int pool = std::max(0, kBufferCells - reserved_total - headroom);
    auto free_pool = [&](int use) { return std::max(0, pool - std::max(0, use - reserved)); };
    int rise = 0;
    while (!(rise >= reserved && 64 * std::max(0, rise - reserved) >= free_pool(rise) * (1 << alpha))) ++rise;
    int xon = 0;
    for (int use = 0; use <= rise; ++use) {
      int point = std::max(reserved + free_pool(use) * (1 << alpha) / 64 - kMaxCells, reserved / 2);
      if (use <= point) xon = use;
    }
    std::printf("RESULT %s XON_HYST %d: limit at %d cells, xoff falls at %d cells\n", env.test_name.c_str(), value, rise,
                xon);

    env.tx(output).ready_probability = 0;
    for (int index = 0; index < rise + kEgressCells + 16; ++index) env.send(input, unicast(output, lossless));
    env.run_until([&] { return (env.xoff_bits(input) >> lossless) & 1; }, static_cast<int64_t>(rise + kEgressCells) * 3 * kSlot,
                  "xoff of class 3");
    env.run(20 * kSlot);
    env.tx(output).ready_probability = 1;
    env.run_until([&] { return !((env.xoff_bits(input) >> lossless) & 1); }, static_cast<int64_t>(rise) * 2 * kSlot,
                  "xoff to fall");
    int64_t fall = env.cycle();
    uint32_t used = buf_used(env, input);
    std::printf("RESULT %s xoff fell at cycle %lld with BUF_USED %u\n", env.test_name.c_str(), static_cast<long long>(fall),
                used);
    if (static_cast<int>(used) > xon || static_cast<int>(used) < xon - 3)
      env.model().error("xoff[%d][%d] fell with BUF_USED %u, expected at %d cells (XON_HYST %d taken as %d) less up to "
                        "three cells freed since",
                        input, lossless, used, xon, value, kMaxCells);
    env.drain(drain_limit());
    env.set_xon_hyst(8);
    env.set_alpha(lossless, 6);
    env.set_reserved_min(lossless, kBufferCells / 64);
    env.set_lossless(0);
    env.apply_config();
  }
  env.check_quiescent();
  return env.finish(false);
}

// STAT_CLEAR under traffic: each counter reads the events since the clear, give or take those during it

int scenario_stat_clear_traffic(Env& env, Options& options) {
  int rounds = options.integer("rounds", 3);
  double load = options.number("load", 0.5);
  int warmup = options.integer("warmup", 300);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_rx_gap(0.0);
  const int classes = 2;
  const int64_t lag = 16 * kSlot;
  const int ports = std::min(kPorts, 8);
  std::vector<uint64_t> tags;
  // one cell in twenty is malformed, so that the malformed counters also meet the clear
  const CellKind malformed_kinds[] = {CellKind::HeaderCheck, CellKind::Reserved, CellKind::DestRange, CellKind::Length,
                                      CellKind::Keep,        CellKind::User,     CellKind::EarlyEnd,  CellKind::LateEnd};
  auto traffic = [&] {
    for (int input = 0; input < ports; ++input) {
      if (!env.random().chance(load)) continue;
      Header header = unicast(env.random().below(ports), env.random().below(classes));
      CellKind kind = env.random().chance(0.05) ? malformed_kinds[env.random().below(8)] : CellKind::Good;
      tags.push_back(env.send(input, header, kind));
    }
  };

  // events with a cycle in [from, to]: last beats sent for served, enqueue slots for accepted
  auto served = [&](int output, int cls, int64_t from, int64_t to) {
    uint64_t count = 0;
    for (uint64_t tag : tags) {
      const CellRecord& cell = env.model().record(tag);
      if (cell.header.cls != cls) continue;
      for (const Departure& departure : cell.departures)
        if (departure.output == output && departure.end >= from && departure.end <= to) ++count;
    }
    return count;
  };
  auto accepted = [&](int input, int cls, int64_t from, int64_t to, bool whole) {
    uint64_t count = 0;
    for (uint64_t tag : tags) {
      const CellRecord& cell = env.model().record(tag);
      if (cell.input != input || cell.header.cls != cls || cell.last_cycle < 0 || cell.departed == 0) continue;
      int64_t early = env.model().next_slot_start(cell.last_cycle + kEnqueueDelay);
      int64_t late = early + kSlot - 1;
      if (whole ? early >= from && late <= to : late >= from && early <= to) ++count;
    }
    return count;
  };

  int64_t previous_write = env.slot_origin();
  int64_t previous_done = env.slot_origin();
  env.per_slot = traffic;
  env.run(static_cast<int64_t>(warmup) * kSlot);
  for (int round = 0; round < rounds; ++round) {
    int output = env.random().below(ports);
    int cls = env.random().below(classes);
    env.write(reg::kStatSelect, reg::stat_select(reg::kSetServed, output, cls));
    ApbResult clear = env.access(true, reg::kCtrl, reg::kCtrlStatClear);
    if (clear.error) env.model().error("CTRL.STAT_CLEAR write returned pslverr");
    int64_t write = clear.done_cycle;

    // a read inside the clear returns the count before it or one restarted from zero
    ApbResult during = env.access(false, reg::kStatLow, 0);
    uint32_t during_high = env.read(reg::kStatHigh);
    int64_t penable = during.done_cycle - during.waits;
    bool inside = env.read(reg::kCtrl) & reg::kCtrlStatClear;
    uint64_t before_low = served(output, cls, previous_done + 1, penable - lag - 1);
    uint64_t before_high = served(output, cls, previous_write - 2, during.done_cycle);
    uint64_t restart_high = served(output, cls, write - 2, during.done_cycle);
    std::printf("RESULT %s round %d: read %s the clear: %u, count before %llu to %llu, restarted 0 to %llu\n",
                env.test_name.c_str(), round, inside ? "inside" : "after", during.data,
                static_cast<unsigned long long>(before_low), static_cast<unsigned long long>(before_high),
                static_cast<unsigned long long>(restart_high));
    if (before_low <= restart_high)
      env.model().error("round %d: %llu events before the clear are too few to tell the two counts apart", round,
                        static_cast<unsigned long long>(before_low));
    bool before = during.data >= before_low && during.data <= before_high;
    bool restarted = during.data <= restart_high;
    if ((!before && !restarted) || during_high != 0)
      env.model().error("round %d: STAT_LOW read during the clear returned %u with STAT_HIGH %u, expected %llu to %llu "
                        "or 0 to %llu",
                        round, during.data, during_high, static_cast<unsigned long long>(before_low),
                        static_cast<unsigned long long>(before_high), static_cast<unsigned long long>(restart_high));

    int64_t done = 0;
    while (true) {
      ApbResult poll = env.access(false, reg::kCtrl, 0);
      done = poll.done_cycle - 1;
      if (!(poll.data & reg::kCtrlStatClear)) break;
      if (done > write + Model::kStatClearCycles) {
        env.model().error("round %d: CTRL.STAT_CLEAR reads 1 %lld cycles after the write", round,
                          static_cast<long long>(done - write));
        break;
      }
    }

    // traffic after the clear, then every counter once the events are settled
    env.run(60 * kSlot);
    env.per_slot = nullptr;
    wait_received(env, 200 * kSlot);
    env.drain(drain_limit());
    env.run(lag + 4);
    int errors = env.model().errors();
    uint64_t total = 0;
    for (int port = 0; port < ports; ++port)
      for (int counter_class = 0; counter_class < classes; ++counter_class) {
        uint64_t value = env.read_counter(reg::kSetServed, port, counter_class);
        uint64_t low = served(port, counter_class, done + 1, env.cycle());
        uint64_t high = served(port, counter_class, write - 2, env.cycle());
        if (value < low || value > high)
          env.model().error("round %d: served counter of output %d class %d reads %llu after the clear, expected %llu to "
                            "%llu",
                            round, port, counter_class, static_cast<unsigned long long>(value),
                            static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
        value = env.read_counter(reg::kSetAccepted, port, counter_class);
        low = accepted(port, counter_class, done + 1, env.cycle(), true);
        high = accepted(port, counter_class, write - 2, env.cycle(), false);
        if (value < low || value > high)
          env.model().error("round %d: accepted counter of input %d class %d reads %llu after the clear, expected %llu "
                            "to %llu",
                            round, port, counter_class, static_cast<unsigned long long>(value),
                            static_cast<unsigned long long>(low), static_cast<unsigned long long>(high));
        total += low;
      }
    std::printf("RESULT %s round %d: clear written at %lld, done by %lld, %llu events after it, %d counter errors\n",
                env.test_name.c_str(), round, static_cast<long long>(write), static_cast<long long>(done),
                static_cast<unsigned long long>(total), env.model().errors() - errors);

    // every counter of the model, with each event of a cell placed before, during or after the clear
    env.check_counters();
    if (total == 0) env.model().error("round %d: no event after the clear, so a cleared count was not told from a restarted one", round);
    previous_write = write;
    previous_done = done;
    env.per_slot = traffic;
    env.run(static_cast<int64_t>(warmup) * kSlot);
  }
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.check_quiescent();
  return env.finish(true);
}

}  // namespace mv
