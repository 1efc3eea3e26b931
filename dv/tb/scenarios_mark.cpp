#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "Vmv_switch.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"
#include "traffic.h"

namespace mv {

namespace {

struct MarkSetting {
  uint32_t enable = 0;
  int egress = 0;
  int min = 16;
  int span = 4;
  int pexp = 0;

  void read(Options& options) {
    enable = static_cast<uint32_t>(std::strtoul(options.text("enable", std::to_string(enable)).c_str(), nullptr, 0));
    egress = options.integer("egress_mark", egress);
    min = options.integer("min", min);
    span = options.integer("span", span);
    pexp = options.integer("pexp", pexp);
  }
  std::string text() const {
    char buffer[128];
    std::snprintf(buffer, sizeof buffer, "MARK_ENABLE 0x%02x MARK_MIN %d span %d PEXP %d EGRESS_MARK %d", enable, min,
                  span, pexp, egress);
    return buffer;
  }
};

// shadow writes of every class, applied together
void set_marking(Env& env, const MarkSetting& setting) {
  for (int cls = 0; cls < kClasses; ++cls)
    env.write(reg::kMarkCfg + 4 * cls, reg::mark_cfg(setting.min, setting.span, setting.pexp));
  env.write(reg::kMarkEnable, setting.enable);
  env.write(reg::kEgressMark, static_cast<uint32_t>(setting.egress));
  env.apply_config();
}

Header ect_unicast(int output, int cls, bool ect = true) {
  Header header = unicast(output, cls);
  header.ect = ect;
  return header;
}

void require(Env& env, uint64_t seen, uint64_t least, const char* what) {
  if (seen < least)
    env.model().error("%s: %llu, the case needs at least %llu to test the rule", what,
                      static_cast<unsigned long long>(seen), static_cast<unsigned long long>(least));
}

double ratio(uint64_t part, uint64_t whole) { return whole ? static_cast<double>(part) / static_cast<double>(whole) : 0.0; }

void print_outputs(Env& env) {
  const MarkTally& tally = env.model().mark_tally();
  std::string text;
  for (int output = 0; output < kPorts; ++output) {
    char field[48];
    std::snprintf(field, sizeof field, " %d:%.3f", output, ratio(tally.output_marked[output], tally.output_copies[output]));
    text += field;
  }
  std::printf("RESULT %s marked fraction of ECT copies by output:%s\n", env.test_name.c_str(), text.c_str());
}

// drained, the counters against the model, every copy judged
void settle(Env& env, bool every_counter = false) {
  env.per_slot = nullptr;
  env.on_departure = nullptr;
  env.drain(drain_limit());
  env.wait_flush_done(flush_limit());
  env.check_quiescent();
  if (every_counter) env.check_counters();
  else env.check_marked_counters();
  env.model().mark_judge();
}

void run_slots(Env& env, int slots) {
  int64_t start = env.slot() + 1;
  env.run_until([&] { return env.slot() >= start + slots; }, static_cast<int64_t>(slots + 2) * kSlot + 10, "traffic slots");
}

}  // namespace

// uniform ECT traffic over a ramp that a backlog of a few cells reaches, one class marked and one not

int scenario_mark_ramp(Env& env, Options& options) {
  TrafficSpec spec;
  spec.classes = 2;
  spec.ect = 0.8;
  spec.ce = 0.05;
  spec.read(options);
  MarkSetting setting;
  setting.enable = 0x1;
  setting.min = 1;
  setting.span = 2;
  setting.read(options);
  int slots = options.integer("slots", 1500);
  double ready = options.number("ready", 1.0);
  int least_ramp = options.integer("least_ramp", 200);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  Traffic traffic(env, spec);
  if (spec.multicast > 0) traffic.configure_groups();
  env.set_rx_gap(0.02);
  env.set_tx_ready(ready);
  env.per_slot = [&] { traffic.slot(); };
  run_slots(env, slots);
  std::printf("RESULT %s build=%s slots=%d offered_load=%.4f %s\n", env.test_name.c_str(), kBuildName, slots,
              static_cast<double>(traffic.offered()) / (static_cast<double>(slots) * kPorts), setting.text().c_str());
  settle(env);
  const MarkTally& tally = env.model().mark_tally();
  print_outputs(env);
  require(env, tally.ramp_copies, static_cast<uint64_t>(least_ramp), "copies in the ramp sample");
  require(env, tally.required, 1, "copies that must be marked");
  require(env, tally.forbidden, 1, "copies that must not be marked");
  return env.finish(false);
}

// every input but one into one output, each input's marked fraction beside its share of the output

int scenario_mark_fan_in(Env& env, Options& options) {
  MarkSetting setting;
  setting.enable = 0x1;
  setting.min = 1;
  setting.span = 2;
  setting.read(options);
  int slots = options.integer("slots", 3000);
  double load = options.number("load", 0.97);
  int least_ramp = options.integer("least_ramp", 200);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  const int target = 0;
  const int cls = 0;
  double rate = load / (kPorts - 1);
  std::vector<uint64_t> offered(kPorts, 0);
  env.set_rx_gap(0.0);
  env.per_slot = [&] {
    for (int input = 1; input < kPorts; ++input)
      if (env.random().chance(rate)) {
        Header header = ect_unicast(target, cls);
        header.length = env.random().range(64, kPayloadMax);
        env.send(input, header);
        ++offered[input];
      }
  };
  run_slots(env, slots);
  int longest = env.model().max_voq_length();
  settle(env);

  const MarkTally& tally = env.model().mark_tally();
  uint64_t served = 0;
  for (int input = 1; input < kPorts; ++input) served += tally.input_copies[input];
  std::printf("RESULT %s build=%s inputs=%d slots=%d load=%.3f longest VOQ at the end of the traffic %d %s\n",
              env.test_name.c_str(), kBuildName, kPorts - 1, slots, load, longest, setting.text().c_str());
  for (int input = 1; input < kPorts; ++input)
    std::printf("RESULT %s input %2d offered %5llu share %.4f marked %5llu fraction %.4f\n", env.test_name.c_str(),
                input, static_cast<unsigned long long>(offered[input]), ratio(tally.input_copies[input], served),
                static_cast<unsigned long long>(tally.input_marked[input]),
                ratio(tally.input_marked[input], tally.input_copies[input]));
  require(env, tally.ramp_copies, static_cast<uint64_t>(least_ramp), "copies in the ramp sample");
  require(env, served, static_cast<uint64_t>(0.8 * load * slots), "copies served at the output");
  return env.finish(false);
}

// The output stalls until its egress buffer is full and the queues behind it grow, then drains under steady traffic.
// A high-tier class is counted against its own tier only, so its copies may not be marked at the egress while the
// buffer is full of the low tier, and its marks are off at the input.

int scenario_mark_egress_stall(Env& env, Options& options) {
  MarkSetting setting;
  setting.min = 1;
  setting.span = 3;
  setting.pexp = 0;
  setting.egress = 12;
  setting.read(options);
  int stall_slots = options.integer("stall_slots", 150);
  int drain_slots = options.integer("drain_slots", 200);
  int ramp_slots = options.integer("ramp_slots", 800);
  double stall_load = options.number("stall_load", 0.3);
  double ramp_load = options.number("ramp_load", 0.3);
  double high_load = options.number("high_load", 0.05);
  int least_ramp = options.integer("least_ramp", 100);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int low = 2;
  const int high = 6;
  setting.enable = bit(low);
  set_marking(env, setting);
  const int output = 0;
  const int senders = std::min(3, kPorts - 2);
  const int high_input = senders + 1;
  double load = stall_load;
  env.set_rx_gap(0.0);
  env.per_slot = [&] {
    for (int input = 1; input <= senders; ++input)
      if (env.random().chance(load)) {
        Header header = ect_unicast(output, low);
        header.ce = env.random().chance(0.03);
        env.send(input, header);
      }
    if (env.random().chance(high_load)) env.send(high_input, ect_unicast(output, high));
  };
  env.tx(output).ready_probability = 0;
  run_slots(env, stall_slots);
  uint32_t used = 0;
  for (int input = 1; input <= senders; ++input) used += buf_used(env, input);
  std::printf("RESULT %s stalled for %d slots, BUF_USED of the senders %u\n", env.test_name.c_str(), stall_slots, used);
  env.tx(output).ready_probability = 1;
  load = 0;
  run_slots(env, drain_slots);
  load = ramp_load;
  run_slots(env, ramp_slots);
  settle(env);

  const MarkTally& tally = env.model().mark_tally();
  uint64_t high_copies = 0;
  uint64_t high_below = 0;
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.header.cls != high || cell.departures.empty()) continue;
    ++high_copies;
    high_below += cell.departures.front().egress_high < setting.egress;
  }
  std::printf("RESULT %s %s, high-tier copies %llu, of them presented with fewer cells of their tier held than the "
              "threshold %llu\n",
              env.test_name.c_str(), setting.text().c_str(), static_cast<unsigned long long>(high_copies),
              static_cast<unsigned long long>(high_below));
  require(env, tally.required_egress, 1, "copies that the egress rule must mark");
  require(env, tally.forbidden, 1, "copies that must not be marked");
  require(env, tally.ramp_copies, static_cast<uint64_t>(least_ramp), "copies in the ramp sample");
  return env.finish(false);
}

// multicast copies of one cell meet a long queue on a busy output and short ones elsewhere

int scenario_mark_multicast(Env& env, Options& options) {
  MarkSetting setting;
  setting.enable = 0x2;
  setting.min = 3;
  setting.span = 2;
  setting.read(options);
  int slots = options.integer("slots", 600);
  double multicast_load = options.number("multicast_load", 0.25);
  double busy_load = options.number("busy_load", 0.85);
  int least_split = options.integer("least_split", 10);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  const int cls = 1;
  const int busy = 0;
  const int group = 7;
  uint64_t bitmap = 0;
  for (int output = 0; output < std::min(4, kPorts); ++output) bitmap |= bit(output);
  env.write_group(group, bitmap);
  double busy_rate = busy_load / (kPorts - 1);
  std::vector<uint64_t> cells;
  env.set_rx_gap(0.0);
  env.per_slot = [&] {
    if (env.random().chance(multicast_load)) {
      Header header = multicast(group, cls);
      header.ect = true;
      cells.push_back(env.send(0, header));
    }
    for (int input = 1; input < kPorts; ++input)
      if (env.random().chance(busy_rate)) env.send(input, ect_unicast(busy, cls));
  };
  run_slots(env, slots);
  settle(env);

  uint64_t split = 0;
  uint64_t whole = 0;
  for (uint64_t tag : cells) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.departures.size() < 2) continue;
    int marks = 0;
    for (const Departure& departure : cell.departures) marks += departure.marked;
    if (marks == 0 || marks == static_cast<int>(cell.departures.size())) ++whole;
    else ++split;
  }
  std::printf("RESULT %s multicast cells %zu, with copies that left with different CE %llu, alike %llu, %s\n",
              env.test_name.c_str(), cells.size(), static_cast<unsigned long long>(split),
              static_cast<unsigned long long>(whole), setting.text().c_str());
  print_outputs(env);
  const MarkTally& tally = env.model().mark_tally();
  require(env, split, static_cast<uint64_t>(least_split), "multicast cells whose copies left with different CE");
  require(env, tally.required_queue, 1, "copies that the queue length must mark");
  require(env, tally.forbidden, 1, "copies that must not be marked");
  return env.finish(false);
}

// new mark settings applied every few hundred slots under traffic, the egress threshold above E among them

int scenario_mark_apply(Env& env, Options& options) {
  TrafficSpec spec;
  spec.classes = 4;
  spec.ect = 0.9;
  spec.load = 0.85;
  spec.read(options);
  int periods = options.integer("periods", 6);
  int period_slots = options.integer("period_slots", 200);
  double ready = options.number("ready", 0.85);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  Traffic traffic(env, spec);
  if (spec.multicast > 0) traffic.configure_groups();
  env.set_rx_gap(0.02);
  env.set_tx_ready(ready);
  env.per_slot = [&] { traffic.slot(); };
  const int thresholds[] = {0, 2, 3, kEgressCells + 1, 127};
  std::string applied;
  for (int period = 0; period < periods; ++period) {
    MarkSetting setting;
    setting.enable = static_cast<uint32_t>(env.random().below(256));
    setting.egress = thresholds[env.random().below(5)];
    for (int cls = 0; cls < kClasses; ++cls)
      env.write(reg::kMarkCfg + 4 * cls,
                reg::mark_cfg(env.random().range(0, 4), env.random().range(0, 3), env.random().range(0, 2)));
    env.write(reg::kMarkEnable, setting.enable);
    env.write(reg::kEgressMark, static_cast<uint32_t>(setting.egress));
    env.apply_config();
    char field[48];
    std::snprintf(field, sizeof field, " 0x%02x/%d from slot %lld", setting.enable, setting.egress,
                  static_cast<long long>(env.slot()));
    applied += field;
    run_slots(env, period_slots);
  }
  std::printf("RESULT %s applies (MARK_ENABLE/EGRESS_MARK, copied by the slot named):%s\n", env.test_name.c_str(),
              applied.c_str());
  settle(env);
  print_outputs(env);
  const MarkTally& tally = env.model().mark_tally();
  require(env, tally.required, 20, "copies that must be marked");
  require(env, tally.forbidden, 20, "copies that must not be marked");
  return env.finish(false);
}

// Marked copies wait in a stalled egress buffer that is flushed, and an input is fenced while the others mark. A copy
// discarded by the flush is never counted as marked.

int scenario_mark_flush_fence(Env& env, Options& options) {
  MarkSetting setting;
  setting.enable = 0xFF;
  setting.min = 0;
  setting.span = 1;
  setting.egress = 2;
  setting.read(options);
  int stall_slots = options.integer("stall_slots", 120);
  double load = options.number("load", 0.4);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  const int victim = 2;
  const int fenced = 1;
  const int running = 0;
  auto background = [&] {
    for (int input = 0; input < kPorts; ++input)
      if (!env.model().possibly_fenced(input) && env.random().chance(load)) {
        int output = env.random().below(kPorts);
        env.send(input, ect_unicast(output, env.random().below(4), env.random().chance(0.8)));
      }
  };
  env.set_rx_gap(0.02);
  env.tx(victim).ready_probability = 0;
  env.per_slot = background;
  run_slots(env, stall_slots);
  env.per_slot = nullptr;
  wait_received(env, 200 * kSlot);

  // the flush discards a buffer of copies that the egress rule marks, and the presented copy is sent whole
  change_outputs(env, bit(victim), 0);
  env.wait_flush_done(flush_limit());
  change_outputs(env, 0, bit(victim));
  env.tx(victim).ready_probability = 1;
  env.per_slot = background;
  run_slots(env, stall_slots);
  env.per_slot = nullptr;
  wait_received(env, 200 * kSlot);

  // the corrupted count belongs to a fanout-2 cell that is served in two slots
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  const int group = 4;
  fill_egress(env, 0, running, kPorts - 1, group, 5);
  env.inject_error(fenced, reg::kMemRefCount, true);
  send_split(env, fenced, running, kPorts - 1, group, 3);
  env.run_until([&] { return env.read(reg::kFenced) & bit(fenced); }, 400 * kSlot, "FENCED to name the input");
  if (env.read(reg::kFenced) & bit(fenced)) env.model().fence_seen(fenced, env.cycle());
  env.per_slot = background;
  run_slots(env, stall_slots);
  settle(env, true);
  uint32_t must = reg::kIntUncorrectable | reg::kIntFlushDone;
  env.check_int_status(must, 0);

  CounterExpectation counters = env.model().counters();
  uint64_t discarded = 0;
  for (int cls = 0; cls < kClasses; ++cls) discarded += counters.discarded[victim][cls].high;
  const MarkTally& tally = env.model().mark_tally();
  std::printf("RESULT %s %s, copies the flush may have discarded %llu, ECT copies %llu, marked %llu\n",
              env.test_name.c_str(), setting.text().c_str(), static_cast<unsigned long long>(discarded),
              static_cast<unsigned long long>(tally.copies), static_cast<unsigned long long>(tally.marked));
  require(env, discarded, 1, "copies the flush may have discarded");
  require(env, tally.required, 1, "copies that must be marked");
  return env.finish(false);
}

// reset values, field masks and the shadow copy of the mark registers, and counter set 8 by output and class

int scenario_mark_registers(Env& env, Options& options) {
  if (!options.all_used()) return 1;

  auto reset_values = [&](const char* when) {
    env.expect_read(reg::kMarkEnable, 0, (std::string("MARK_ENABLE ") + when).c_str());
    env.expect_read(reg::kEgressMark, 0, (std::string("EGRESS_MARK ") + when).c_str());
    for (int cls = 0; cls < kClasses; ++cls)
      env.expect_read(reg::kMarkCfg + 4 * cls, reg::kMarkCfgReset, (std::string("MARK_CFG ") + when).c_str());
  };
  wait_sweep(env);
  reset_values("after reset");

  // fields and their masks
  env.write(reg::kMarkEnable, 0xFFFFFFFFu);
  env.expect_read(reg::kMarkEnable, 0xFF, "MARK_ENABLE of all ones");
  env.write(reg::kEgressMark, 0xFFFFFFFFu);
  env.expect_read(reg::kEgressMark, 0x7F, "EGRESS_MARK of all ones");
  for (int cls = 0; cls < kClasses; ++cls) env.write(reg::kMarkCfg + 4 * cls, 0xFFFFFFFFu);
  for (int cls = 0; cls < kClasses; ++cls) env.expect_read(reg::kMarkCfg + 4 * cls, reg::kMarkCfgMask, "MARK_CFG of all ones");
  for (int cls = 0; cls < kClasses; ++cls)
    env.write(reg::kMarkCfg + 4 * cls, reg::mark_cfg(100 + cls, 13 + cls % 3, cls));
  for (int cls = 0; cls < kClasses; ++cls)
    env.expect_read(reg::kMarkCfg + 4 * cls, reg::mark_cfg(100 + cls, 13 + cls % 3, cls), "MARK_CFG");
  env.write(reg::kMarkEnable, 0xA5);
  env.expect_read(reg::kMarkEnable, 0xA5, "MARK_ENABLE");
  env.write(reg::kEgressMark, 0x41);
  env.expect_read(reg::kEgressMark, 0x41, "EGRESS_MARK");
  const uint32_t unlisted[] = {0x0E8, 0x0EC, 0x1A0, 0x17C, 0x0E2, 0x181};
  for (uint32_t address : unlisted) {
    env.expect_error(false, address, 0, "read of an unlisted address");
    env.expect_error(true, address, 0x1, "write of an unlisted address");
  }

  // Without an apply the active values stay at reset, so a queue above a one-cell ramp is not marked. Every ECT copy
  // is marked after the apply, because every queue holds at least the copy that leaves.
  for (int cls = 0; cls < kClasses; ++cls) env.write(reg::kMarkCfg + 4 * cls, reg::mark_cfg(0, 0, 0));
  env.write(reg::kMarkEnable, 0xFF);
  env.write(reg::kEgressMark, 0);
  env.set_rx_gap(0.0);
  for (int index = 0; index < 6; ++index)
    for (int input = 0; input < kPorts; ++input) env.send(input, ect_unicast((input + index) % kPorts, index % kClasses));
  env.drain(drain_limit());
  env.model().mark_judge();
  uint64_t forbidden_before = env.model().mark_tally().forbidden;
  require(env, forbidden_before, static_cast<uint64_t>(6 * kPorts), "copies judged on the reset values");
  env.apply_config();

  // a distinct number of ECT copies for each output and class, and as many without ECT, which are never marked
  std::vector<std::vector<uint64_t>> expected(kPorts, std::vector<uint64_t>(kClasses, 0));
  for (int output = 0; output < kPorts; ++output)
    for (int cls = 0; cls < kClasses; ++cls) {
      int copies = (output + 3 * cls) % 5 + 1;
      for (int index = 0; index < copies; ++index) {
        int input = (output + cls + index) % kPorts;
        env.send(input, ect_unicast(output, cls));
        env.send(input, ect_unicast(output, cls, false));
      }
      expected[output][cls] = static_cast<uint64_t>(copies);
    }
  env.drain(drain_limit());
  env.run(16 * kSlot + 4);
  int wrong = 0;
  for (int output = 0; output < kPorts; ++output)
    for (int cls = 0; cls < kClasses; ++cls) {
      uint64_t seen = env.read_counter(reg::kSetMarked, output, cls);
      if (seen != expected[output][cls] && ++wrong <= 8)
        env.model().error("marked counter of output %d class %d reads %llu, expected %llu ECT copies", output, cls,
                          static_cast<unsigned long long>(seen), static_cast<unsigned long long>(expected[output][cls]));
    }
  std::printf("RESULT %s set 8 counters against the copies sent: %d of %d wrong\n", env.test_name.c_str(), wrong,
              kPorts * kClasses);

  // EGRESS_MARK 1 marks every ECT copy at its output, and a value above E never marks
  MarkSetting egress_only;
  for (int threshold : {1, kEgressCells + 1}) {
    egress_only.enable = 0;
    egress_only.egress = threshold;
    set_marking(env, egress_only);
    for (int input = 0; input < kPorts; ++input) env.send(input, ect_unicast(kPorts - 1 - input, input % kClasses));
    env.drain(drain_limit());
  }

  // the clear covers set 8, and reset restores every mark register and counter
  env.stat_clear();
  for (int output = 0; output < kPorts; ++output)
    for (int cls = 0; cls < kClasses; cls += 3)
      if (env.read_counter(reg::kSetMarked, output, cls) != 0)
        env.model().error("marked counter of output %d class %d is not zero after STAT_CLEAR", output, cls);
  env.reset(4);
  wait_sweep(env);
  reset_values("after a second reset");
  for (int output = 0; output < kPorts; ++output)
    if (env.read_counter(reg::kSetMarked, output, 1) != 0)
      env.model().error("marked counter of output %d class 1 is not zero after reset", output);
  for (int input = 0; input < kPorts; ++input) env.send(input, ect_unicast(input, 2));
  env.drain(drain_limit());
  env.check_marked_counters();
  env.model().mark_judge();
  const MarkTally& tally = env.model().mark_tally();
  require(env, tally.required, static_cast<uint64_t>(2 * kPorts * kClasses), "copies that must be marked");
  return env.finish(true);
}

// Isolated cells from every input to every output meet an empty queue, so L is 1 and a ramp that starts at zero
// marks a copy exactly when the random number of its output is zero in the slot of its dequeue.

int scenario_mark_random(Env& env, Options& options) {
  MarkSetting setting;
  setting.enable = 0xFF;
  setting.min = 0;
  setting.span = 2;
  setting.pexp = 1;
  setting.read(options);
  int rounds = options.integer("rounds", 40);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  env.set_rx_gap(0.0);
  for (int round = 0; round < rounds; ++round) {
    for (int input = 0; input < kPorts; ++input)
      env.send(input, ect_unicast((input + round) % kPorts, round % kClasses));
    run_slots(env, 2 * kEngines + 4);
  }
  settle(env);

  const MarkTally& tally = env.model().mark_tally();
  uint64_t copies = 0;
  for (int input = 0; input < kPorts; ++input) {
    copies += tally.exact_copies[input];
    std::printf("RESULT %s input %2d copies with a one-slot window %3llu, marks as the random number of that slot "
                "gives %3llu, of the slot before %3llu, of the slot after %3llu\n",
                env.test_name.c_str(), input, static_cast<unsigned long long>(tally.exact_copies[input]),
                static_cast<unsigned long long>(tally.exact_agree[input]),
                static_cast<unsigned long long>(tally.exact_before[input]),
                static_cast<unsigned long long>(tally.exact_after[input]));
  }
  require(env, copies, static_cast<uint64_t>(rounds * kPorts / 2), "copies with a one-slot window");
  require(env, tally.required_queue, 1, "copies that the random number must mark");
  return env.finish(true);
}

// A copy leaves its queue no earlier than L slots after the slot in which it was queued, or one slot where a queue of
// its outputs held a cell then, and is presented no earlier than S + 4 cycles after that, so no first beat comes
// sooner than L x S + S + 4 cycles, or S + S + 4, after the enqueue slot starts.

int scenario_mark_timing(Env& env, Options& options) {
  TrafficSpec spec;
  spec.load = 0.3;
  spec.read(options);
  int slots = options.integer("slots", 500);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  Traffic traffic(env, spec);
  env.set_rx_gap(0.0);
  env.per_slot = [&] { traffic.slot(); };
  run_slots(env, slots);
  env.per_slot = nullptr;
  env.drain(drain_limit());

  const int64_t bound = static_cast<int64_t>(kEngines) * kSlot + kSlot + 4;
  const int64_t early_bound = 2 * kSlot + 4;
  std::vector<uint8_t> early_cells = env.model().mark_early_cells();
  uint64_t early_copies = 0;
  int64_t fastest = INT64_MAX;
  // by the phase of the last beat: first beat on the crossbar and presented, from the last beat
  std::vector<int64_t> crossing_after(kSlot, INT64_MAX);
  std::vector<int64_t> present_after(kSlot, INT64_MAX);
  uint64_t copies = 0;
  uint64_t early = 0;
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.kind != CellKind::Good || cell.last_cycle < 0) continue;
    int64_t due = cell.last_cycle + kEnqueueDelay - env.slot_origin();
    int64_t queued_at = env.slot_origin() + (due + kSlot - 1) / kSlot * kSlot;
    int phase = static_cast<int>((cell.last_cycle - env.slot_origin()) % kSlot);
    bool queue_held = early_cells[tag] != 0;
    int64_t least = queue_held ? early_bound : bound;
    for (const Departure& departure : cell.departures) {
      ++copies;
      early_copies += queue_held;
      fastest = std::min(fastest, departure.present - queued_at);
      present_after[phase] = std::min(present_after[phase], departure.present - cell.last_cycle);
      if (departure.crossed >= 0)
        crossing_after[phase] = std::min(crossing_after[phase], departure.crossed - (kSlot - 1) - cell.last_cycle);
      if (departure.present - queued_at >= least) continue;
      if (++early <= 5)
        env.model().error("output %d: cell %llu from input %d presented at cycle %lld, %lld cycles after the start of "
                          "its enqueue slot, sooner than %lld (%s)",
                          departure.output, static_cast<unsigned long long>(tag), cell.input,
                          static_cast<long long>(departure.present), static_cast<long long>(departure.present - queued_at),
                          static_cast<long long>(least), queue_held ? "a queue held a cell" : "every queue was empty");
      else
        env.model().silent_error();
    }
  }
  std::printf("RESULT %s copies %llu, of them behind a held queue %llu, presented sooner than the bound (%lld cycles "
              "after the enqueue slot start, %lld behind a held queue) %llu, fastest %lld\n",
              env.test_name.c_str(), static_cast<unsigned long long>(copies),
              static_cast<unsigned long long>(early_copies), static_cast<long long>(bound),
              static_cast<long long>(early_bound), static_cast<unsigned long long>(early),
              static_cast<long long>(fastest));
  std::string phases;
  for (int phase = 0; phase < kSlot; ++phase)
    phases += " " + std::to_string(phase) + ":" + std::to_string(crossing_after[phase]) + "/" +
              std::to_string(present_after[phase]);
  std::printf("RESULT %s fastest first beat on the crossbar and presented, in cycles after the last beat, by its phase:%s\n",
              env.test_name.c_str(), phases.c_str());
  require(env, copies, static_cast<uint64_t>(slots * kPorts * spec.load / 2), "copies sent");
  env.check_buffers_free();
  return env.finish(true);
}

// Each loop input halves its offered rate on every marked copy seen at the output and raises it a little every slot.
// The queues settle near MARK_MIN without a drop.

int scenario_mark_closed_loop(Env& env, Options& options) {
  MarkSetting setting;
  setting.enable = 0x1;
  setting.min = 8;
  setting.span = 3;
  setting.pexp = 2;
  setting.read(options);
  int slots = options.integer("slots", 20000);
  int warmup = options.integer("warmup", 2000);
  double increase = options.number("increase", 0.0003);
  double start_rate = options.number("start_rate", 0.05);
  double voq_limit = options.number("voq_limit", 4.0 * (setting.min + (1 << setting.span)));
  if (!options.all_used()) return 1;

  wait_sweep(env);
  set_marking(env, setting);
  const int target = kPorts - 1;
  const int cls = 0;
  const int loops = kPorts - 1;
  std::vector<double> rate(kPorts, start_rate);
  std::vector<uint64_t> cuts(kPorts, 0);
  std::vector<uint64_t> tags;
  int64_t first_slot = env.slot() + 1;
  int longest = 0;
  double length_sum = 0;
  uint64_t samples = 0;
  uint64_t served = 0;
  env.set_rx_gap(0.0);
  env.on_departure = [&](int output, uint64_t tag, int64_t) {
    if (output != target) return;
    const CellRecord& cell = env.model().record(tag);
    if (env.slot() >= first_slot + warmup) ++served;
    if (!cell.departures.empty() && cell.departures.back().marked) {
      rate[cell.input] = std::max(0.005, rate[cell.input] / 2);
      ++cuts[cell.input];
    }
  };
  env.per_slot = [&] {
    bool measured = env.slot() >= first_slot + warmup;
    for (int input = 0; input < loops; ++input) {
      rate[input] = std::min(1.0, rate[input] + increase);
      if (env.random().chance(rate[input])) tags.push_back(env.send(input, ect_unicast(target, cls)));
      if (!measured) continue;
      int length = env.model().voq_length(input, target);
      longest = std::max(longest, length);
      length_sum += length;
      ++samples;
    }
  };
  run_slots(env, slots);
  settle(env);

  uint64_t lost = 0;
  for (uint64_t tag : tags) lost += env.model().record(tag).departed == 0;
  double mean = samples ? length_sum / static_cast<double>(samples) : 0;
  int measured_slots = slots - warmup;
  std::string cut_text;
  for (int input = 0; input < loops; ++input) cut_text += " " + std::to_string(cuts[input]);
  std::printf("RESULT %s build=%s loops=%d slots=%d measured=%d %s increase=%.5f per slot, halved on each mark\n",
              env.test_name.c_str(), kBuildName, loops, slots, measured_slots, setting.text().c_str(), increase);
  std::printf("RESULT %s offered %zu lost %llu, output load %.4f, longest VOQ %d (limit %.0f), mean VOQ %.2f (target "
              "%d to %d), cuts per input:%s\n",
              env.test_name.c_str(), tags.size(), static_cast<unsigned long long>(lost),
              ratio(served, static_cast<uint64_t>(measured_slots)), longest, voq_limit, mean, setting.min / 2,
              setting.min + (1 << setting.span), cut_text.c_str());
  if (lost) env.model().error("%llu loop cells were lost", static_cast<unsigned long long>(lost));
  if (longest > voq_limit) env.model().error("a loop VOQ reached %d cells, above the limit %.0f", longest, voq_limit);
  if (mean < setting.min / 2.0 || mean > setting.min + (1 << setting.span))
    env.model().error("the loop VOQs held %.2f cells on average, outside %d to %d", mean, setting.min / 2,
                      setting.min + (1 << setting.span));
  return env.finish(true);
}

}  // namespace mv
