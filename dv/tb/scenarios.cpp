#include "scenarios.h"
#include "scenario_util.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "regs.h"
#include "traffic.h"

namespace mv {

namespace {

int finish_drained(Env& env, bool expect_no_drops) {
  env.drain(drain_limit());
  env.check_buffers_free();
  return env.finish(expect_no_drops);
}

}  // namespace

// random traffic, unicast, multicast, Bernoulli or ON-OFF, with backpressure

int scenario_traffic(Env& env, Options& options) {
  TrafficSpec spec;
  spec.read(options);
  int slots = options.integer("slots", 2000);
  double gap = options.number("gap", 0.1);
  double ready = options.number("ready", 1.0);
  bool no_drops = options.integer("no_drops", 0) != 0;
  double voq_limit = options.number("voq_limit", 0);
  // CLASS_TIER and the DRR quanta of every class, or of each class in a list
  std::string tiers = options.text("tiers", "");
  std::string quanta = options.text("quanta", "");
  if (!options.all_used()) return 1;

  wait_sweep(env);
  if (!tiers.empty()) env.write(reg::kClassTier, static_cast<uint32_t>(std::strtoul(tiers.c_str(), nullptr, 0)));
  for (size_t start = 0, cls = 0; !quanta.empty() && cls < kClasses; ++cls) {
    size_t end = quanta.find(',', start);
    env.write(reg::kDrrQuantum + 4 * static_cast<uint32_t>(cls),
              static_cast<uint32_t>(std::strtoul(quanta.substr(start, end - start).c_str(), nullptr, 0)));
    if (end != std::string::npos) start = end + 1;
  }
  if (!tiers.empty() || !quanta.empty()) env.apply_config();
  Traffic traffic(env, spec);
  if (spec.multicast > 0) traffic.configure_groups();
  env.set_rx_gap(gap);
  env.set_tx_ready(ready);

  int64_t start_slot = env.slot() + 1;
  env.per_slot = [&] { traffic.slot(); };
  env.run_until([&] { return env.slot() >= start_slot + slots; }, static_cast<int64_t>(slots + 2) * kSlot + 10,
                "traffic slots");
  env.per_slot = nullptr;

  // occupancy at the end of the offered traffic
  uint32_t used_max = 0;
  for (int input = 0; input < kPorts; ++input)
    used_max = std::max(used_max, env.read(reg::kBufUsed + 4 * input) & 0xFFFF);
  int voq_max = env.model().max_voq_length();
  double offered_load = static_cast<double>(traffic.offered()) / (static_cast<double>(slots) * kPorts);
  std::printf("RESULT %s build=%s slots=%d offered_load=%.4f max_voq=%d max_buf_used=%u\n", env.test_name.c_str(),
              kBuildName, slots, offered_load, voq_max, used_max);
  if (voq_limit > 0 && voq_max >= voq_limit)
    env.model().error("longest VOQ holds %d cells at the end, the target is under %.0f", voq_max, voq_limit);

  env.drain(drain_limit());
  env.check_buffers_free();
  int result = env.finish(no_drops);
  std::printf("RESULT %s dropped=%llu\n", env.test_name.c_str(),
              static_cast<unsigned long long>(env.model().dropped_cells()));
  return result;
}

// every malformed kind, then short malformed frames back to back with good cells

int scenario_malformed(Env& env, Options& options) {
  double gap = options.number("gap", 0.2);
  int rounds = options.integer("rounds", 2);
  if (!options.all_used()) return 1;

  wait_sweep(env);

  // one malformed cell raises INT_STATUS[2], and irq follows INT_ENABLE and INT_STATUS in the pready cycle
  env.write(reg::kIntEnable, reg::kIntMalformed);
  uint64_t flagged = env.send(0, unicast(1, 0), CellKind::User);
  env.run_until([&] { return env.top().irq != 0; }, 100 * kSlot, "irq from one malformed cell");
  int64_t flag_cycle = env.model().malformed_flag_cycle(flagged);
  std::printf("RESULT %s irq rose at cycle %lld, last beat at %lld\n", env.test_name.c_str(),
              static_cast<long long>(env.cycle()), static_cast<long long>(env.model().record(flagged).last_cycle));
  if (env.cycle() != flag_cycle)
    env.model().error("irq rose at cycle %lld with INT_ENABLE[2] set, expected %lld from the malformed cell's beats",
                      static_cast<long long>(env.cycle()), static_cast<long long>(flag_cycle));
  auto expect_irq = [&](const IrqAround& around, bool access, bool ready, const char* what) {
    if (around.access != access || around.ready != ready)
      env.model().error("irq %d with penable and %d with pready of the %s, expected %d and %d", around.access,
                        around.ready, what, access, ready);
  };
  expect_irq(access_irq(env, true, reg::kIntEnable, 0), true, false, "INT_ENABLE write that masks INT_STATUS[2]");
  expect_irq(access_irq(env, true, reg::kIntEnable, reg::kIntMalformed), false, true,
             "INT_ENABLE write that unmasks INT_STATUS[2]");
  expect_irq(access_irq(env, true, reg::kIntStatus, reg::kIntMalformed), true, false, "INT_STATUS write that clears bit 2");
  env.expect_read(reg::kIntStatus, 0, "INT_STATUS after the clear");

  // each branch of the rule alone: a one-beat cell, and a full cell held for 7 cycles before its last beat
  Frame early = env.make_frame(0, unicast(1, 0), CellKind::EarlyEnd);
  early.beats = 1;
  Frame held = env.make_frame(0, unicast(1, 0), CellKind::User);
  held.delay.assign(kBeats, 0);
  held.delay[kBeats - 1] = 7;
  for (Frame* frame : {&early, &held}) {
    uint64_t tag = frame->tag;
    bool ends_early = frame == &early;
    env.push_frame(0, *frame);
    env.run_until([&] { return env.top().irq != 0; }, 100 * kSlot, "irq from one malformed cell");
    const CellRecord& cell = env.model().record(tag);
    int64_t expected = env.model().malformed_flag_cycle(tag);
    std::printf("RESULT %s %s cell: irq rose at cycle %lld, first beat at %lld, last beat at %lld\n",
                env.test_name.c_str(), ends_early ? "one-beat" : "held", static_cast<long long>(env.cycle()),
                static_cast<long long>(cell.first_cycle), static_cast<long long>(cell.last_cycle));
    if (env.cycle() != expected)
      env.model().error("irq rose at cycle %lld for the %s malformed cell, expected %lld", static_cast<long long>(env.cycle()),
                        ends_early ? "one-beat" : "held", static_cast<long long>(expected));
    bool branch = ends_early ? cell.last_cycle < cell.first_cycle + kSlot - 1 : cell.last_cycle > cell.first_cycle + kSlot - 1;
    if (!branch)
      env.model().error("the %s malformed cell ended %lld cycles after its first beat, so its branch of the rule was not exercised",
                        ends_early ? "one-beat" : "held", static_cast<long long>(cell.last_cycle - cell.first_cycle));
    env.write(reg::kIntStatus, reg::kIntMalformed);
    if (env.top().irq) env.model().error("irq high after INT_STATUS[2] was cleared");
  }

  std::vector<uint64_t> bitmaps;
  for (int group = 0; group < 4; ++group) {
    bitmaps.push_back(random_bitmap(env.random(), 2 + group));
    env.write_group(group, bitmaps.back());
  }
  const CellKind kinds[] = {CellKind::HeaderCheck, CellKind::Reserved, CellKind::DestRange, CellKind::Length,
                            CellKind::Keep,        CellKind::User,     CellKind::EarlyEnd,  CellKind::LateEnd};
  auto good = [&](int input) {
    Random& random = env.random();
    Header header = random.chance(0.3) ? multicast(random.below(4), random.below(kClasses))
                                       : unicast(random.below(kPorts), random.below(kClasses));
    header.length = random.range(1, kPayloadMax);
    env.send(input, header);
  };
  auto bad = [&](int input, CellKind kind) {
    Random& random = env.random();
    Header header = random.chance(0.3) ? multicast(random.below(4), random.below(kClasses))
                                       : unicast(random.below(kPorts), random.below(kClasses));
    env.push_frame(input, env.make_frame(input, header, kind));
  };

  env.set_rx_gap(gap);
  for (int round = 0; round < rounds; ++round)
    for (int input = 0; input < kPorts; ++input)
      for (CellKind kind : kinds) {
        good(input);
        bad(input, kind);
        good(input);
      }
  wait_received(env, static_cast<int64_t>(rounds) * 40 * kSlot * 8 + 100000);

  // short malformed frames back to back, then good cells at once
  env.set_rx_gap(0.0);
  for (int input = 0; input < kPorts; ++input) {
    for (int burst = 0; burst < 4; ++burst) {
      Header header = unicast(env.random().below(kPorts), 0);
      Frame frame = env.make_frame(input, header, CellKind::EarlyEnd);
      frame.beats = 1;
      env.push_frame(input, frame);
    }
    good(input);
    good(input);
    bad(input, CellKind::LateEnd);
    good(input);
    bad(input, CellKind::Keep);
    bad(input, CellKind::User);
    good(input);
  }
  wait_received(env, 100000);
  env.drain(drain_limit());
  env.check_buffers_free();
  env.check_counters();
  return env.finish(true);
}

// register access types and reset values

namespace {

void check_reset_values(Env& env) {
  env.expect_read(reg::kId, reg::kIdValue, "ID");
  env.expect_read(reg::kBuild, static_cast<uint32_t>(kPorts | (kSlot << 8) | (kBufferCells << 16)), "BUILD");
  env.expect_read(reg::kBuild2, static_cast<uint32_t>(kGroups | (kEgressCells << 16) | (kEngines << 24)), "BUILD2");
  env.expect_read(reg::kCtrl, 0, "CTRL");
  env.expect_read(reg::kIntStatus, 0, "INT_STATUS");
  env.expect_read(reg::kIntEnable, 0, "INT_ENABLE");
  env.expect_read(reg::kOutEnable, static_cast<uint32_t>(kPortMask), "OUT_ENABLE");
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) tiers |= static_cast<uint32_t>(cls) << (3 * cls);
  env.expect_read(reg::kClassTier, tiers, "CLASS_TIER");
  env.expect_read(reg::kLossless, 0, "LOSSLESS");
  env.expect_read(reg::kRateCfg, 0x0040008C, "RATE_CFG");
  env.expect_read(reg::kAgeLimit, 512, "AGE_LIMIT");
  for (int cls = 0; cls < kClasses; ++cls) {
    env.expect_read(reg::kReservedMin + 4 * cls, kBufferCells / 64, "RESERVED_MIN");
    env.expect_read(reg::kDrrQuantum + 4 * cls, 256, "DRR_QUANTUM");
  }
  env.expect_read(reg::kGroupIndex, 0, "GROUP_INDEX");
  env.expect_read(reg::kXonHyst, 8, "XON_HYST");
  env.expect_read(reg::kAlpha, 0x66666666u, "ALPHA");
  for (int cls = 0; cls < 4; ++cls) env.expect_read(reg::kHeadroom + 4 * cls, kBufferCells / 64, "HEADROOM");
  env.expect_read(reg::kOutActive, static_cast<uint32_t>(kPortMask), "OUT_ACTIVE");
  env.expect_read(reg::kFlushBusy, 0, "FLUSH_BUSY");
  env.expect_read(reg::kFenced, 0, "FENCED");
  env.expect_read(reg::kEccFirst, 0, "ECC_FIRST");
  env.expect_read(reg::kEccCorrected, 0, "ECC_CORRECTED");
  for (int input = 0; input < kPorts; ++input) env.expect_read(reg::kBufUsed + 4 * input, 0, "BUF_USED");
}

}  // namespace

int scenario_registers(Env& env, Options& options) {
  if (!options.all_used()) return 1;

  // first cycle after reset: plain registers answer, the sweep is still running
  env.reset(3);
  env.start_access(false, reg::kId, 0);
  env.run_until([&] { return !env.access_busy(); }, 10, "ID read after reset");
  if (env.last_access().data != reg::kIdValue || env.last_access().error)
    env.model().error("ID read in the first cycle after reset returned 0x%08x", env.last_access().data);
  uint32_t status = env.read(reg::kStatus);
  if (status != 0) env.model().error("STATUS reads 0x%08x during the sweep, expected 0", status);
  ApbResult early = env.access(false, reg::kGroupData, 0);
  if (early.error || early.data != 0) env.model().error("GROUP_DATA read after the sweep returned 0x%08x", early.data);
  env.expect_read(reg::kStatus, 1, "STATUS after the sweep");
  check_reset_values(env);

  // swept table reads empty
  for (int probe = 0; probe < 16; ++probe) {
    int group = env.random().below(kGroups);
    env.write(reg::kGroupIndex, static_cast<uint32_t>(group));
    env.expect_read(reg::kGroupData, 0, "GROUP_DATA after the sweep");
  }

  // read-write and shadow registers read back what was written
  env.write(reg::kIntEnable, 0x3);
  env.expect_read(reg::kIntEnable, 0x3, "INT_ENABLE");
  env.write(reg::kOutEnable, 0x5);
  env.write(reg::kOutEnable, static_cast<uint32_t>(kPortMask & 0xA5A5A5A5u));
  env.expect_read(reg::kOutEnable, static_cast<uint32_t>(kPortMask & 0xA5A5A5A5u), "OUT_ENABLE shadow");
  env.write(reg::kClassTier, 0x00123456);
  env.expect_read(reg::kClassTier, 0x00123456, "CLASS_TIER shadow");
  env.write(reg::kLossless, 0x81);
  env.expect_read(reg::kLossless, 0x81, "LOSSLESS shadow");
  env.write(reg::kRateCfg, 0x012301A5);
  env.expect_read(reg::kRateCfg, 0x012301A5, "RATE_CFG shadow");
  env.write(reg::kAgeLimit, 1000);
  env.expect_read(reg::kAgeLimit, 1000, "AGE_LIMIT shadow");
  for (int cls = 0; cls < kClasses; ++cls) {
    env.write(reg::kReservedMin + 4 * cls, static_cast<uint32_t>(3 + cls));
    env.write(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(100 + 7 * cls));
  }
  for (int cls = 0; cls < kClasses; ++cls) {
    env.expect_read(reg::kReservedMin + 4 * cls, static_cast<uint32_t>(3 + cls), "RESERVED_MIN shadow");
    env.expect_read(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(100 + 7 * cls), "DRR_QUANTUM shadow");
  }
  env.write(reg::kCtrl, 1);
  env.write(reg::kCtrl, 1);
  int64_t start = env.cycle();
  while (env.read(reg::kCtrl) & 1)
    if (env.cycle() - start > 4 * kSlot + 32) {
      env.model().error("CTRL.APPLY did not clear");
      break;
    }
  // the apply takes outputs out of service, so their flushes run first
  env.run_until([&] { return env.read(reg::kFlushBusy) == 0; }, 200000, "flushes of the disabled outputs");
  env.expect_read(reg::kStatus, 1, "STATUS after apply");
  env.expect_read(reg::kOutEnable, static_cast<uint32_t>(kPortMask & 0xA5A5A5A5u), "OUT_ENABLE after apply");

  // group table through the index register, modulo G, bits above N ignored
  env.write(reg::kGroupIndex, 5);
  env.expect_read(reg::kGroupIndex, 5, "GROUP_INDEX");
  env.write(reg::kGroupData, 0xFFFFFFFFu);
  env.expect_read(reg::kGroupData, static_cast<uint32_t>(kPortMask), "GROUP_DATA bits above N");
  if (kGroups < 4096) {
    env.write(reg::kGroupIndex, static_cast<uint32_t>(kGroups + 7));
    env.write(reg::kGroupData, 0x3);
    env.write(reg::kGroupIndex, 7);
    env.expect_read(reg::kGroupData, 0x3, "GROUP_DATA at index modulo G");
  }

  // write-one-to-clear status
  env.write(reg::kIntStatus, reg::kIntAll);
  env.expect_read(reg::kIntStatus, 0, "INT_STATUS");

  // read-only registers refuse writes and keep their value
  struct ReadOnly {
    uint32_t address;
    const char* name;
  };
  const ReadOnly read_only[] = {{reg::kId, "ID"},
                                {reg::kBuild, "BUILD"},
                                {reg::kBuild2, "BUILD2"},
                                {reg::kStatus, "STATUS"},
                                {reg::kFenced, "FENCED"},
                                {reg::kEccFirst, "ECC_FIRST"},
                                {reg::kEccCorrected, "ECC_CORRECTED"},
                                {reg::kOutActive, "OUT_ACTIVE"},
                                {reg::kFlushBusy, "FLUSH_BUSY"},
                                {reg::kBufUsed, "BUF_USED[0]"},
                                {reg::kBufUsed + 4 * (kPorts - 1), "BUF_USED[N-1]"}};
  for (const ReadOnly& entry : read_only) {
    uint32_t before = env.read(entry.address);
    env.expect_error(true, entry.address, ~before, entry.name);
    env.expect_read(entry.address, before, entry.name);
  }

  // unlisted addresses, with the word after BUF_USED where it is not MARK_CFG[0]
  std::vector<uint32_t> unlisted = {0x00C, 0x03C, 0x080 + 0x8, 0x08C, 0x0C8, 0x0FC, 0x1A0, 0x800, 0xFFC};
  if (reg::kBufUsed + 4 * kPorts < reg::kMarkCfg) unlisted.push_back(reg::kBufUsed + 4 * kPorts);
  for (uint32_t address : unlisted) {
    env.expect_error(false, address, 0, "read of an unlisted address");
    env.expect_error(true, address, 0xFFFFFFFFu, "write of an unlisted address");
  }

  // reset restores both copies
  env.reset(2);
  wait_sweep(env);
  check_reset_values(env);
  env.write(reg::kGroupIndex, 5);
  env.expect_read(reg::kGroupData, 0, "GROUP_DATA after a second reset");
  return env.finish(true);
}

// reset in mid-traffic, then a cell and an APB access in the first cycle after it ends

int scenario_reset(Env& env, Options& options) {
  TrafficSpec spec;
  spec.read(options);
  int slots = options.integer("slots", 600);
  int resets = options.integer("resets", 2);
  double ready = options.number("ready", 0.7);
  double gap = options.number("gap", 0.1);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  Traffic traffic(env, spec);
  for (int round = 0; round < resets; ++round) {
    if (spec.multicast > 0) traffic.configure_groups();
    env.set_rx_gap(gap);
    env.set_tx_ready(ready);
    env.per_slot = [&] { traffic.slot(); };
    env.run(static_cast<int64_t>(slots) * kSlot + env.random().below(kSlot));
    env.per_slot = nullptr;

    env.reset(env.random().range(1, 12));
    for (int input = 0; input < kPorts; ++input) env.rx(input).queue.clear();
    env.set_rx_gap(0.0);
    env.set_tx_ready(1.0);
    uint64_t tag = env.send(0, unicast(kPorts - 1, 3));
    env.start_access(false, reg::kId, 0);
    int64_t origin = env.cycle();
    env.run_until([&] { return !env.access_busy(); }, 10, "ID read after reset");
    if (env.last_access().data != reg::kIdValue || env.last_access().error)
      env.model().error("ID read in the first cycle after reset returned 0x%08x", env.last_access().data);
    env.expect_read(reg::kOutEnable, static_cast<uint32_t>(kPortMask), "OUT_ENABLE after reset");
    env.run_until([&] { return env.model().record(tag).first_cycle >= 0; }, kGroups + 64, "first cell after reset");
    if (env.model().record(tag).first_cycle >= 0)
      std::printf("RESULT %s reset %d: first cell accepted %lld cycles after reset\n", env.test_name.c_str(), round,
                  static_cast<long long>(env.model().record(tag).first_cycle - origin));
    env.run_until([&] { return env.model().record(tag).departed != 0; }, 400 * kSlot, "first cell after reset to leave");
    for (int input = 0; input < kPorts; ++input) {
      uint32_t used = env.read(reg::kBufUsed + 4 * input);
      if (used != 0) env.model().error("BUF_USED[%d] reads %u after reset and one cell", input, used);
    }
  }
  if (spec.multicast > 0) traffic.configure_groups();
  env.set_tx_ready(ready);
  env.set_rx_gap(gap);
  env.per_slot = [&] { traffic.slot(); };
  env.run(static_cast<int64_t>(slots) * kSlot);
  return finish_drained(env, false);
}

// group rewritten while copies for it still wait

int scenario_group_rewrite(Env& env, Options& options) {
  int cells = options.integer("cells", 24);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int group = 3;
  uint64_t first = bit(1) | bit(2);
  uint64_t second = bit(kPorts - 2) | bit(kPorts - 3) | bit(0);
  env.write_group(group, first);
  env.tx(1).ready_probability = 0;
  env.tx(2).ready_probability = 0;

  std::vector<uint64_t> old_tags;
  std::vector<uint64_t> new_tags;
  for (int index = 0; index < cells; ++index) old_tags.push_back(env.send(index % 2 ? 4 : 5, multicast(group, index % 4)));
  wait_received(env, 100000);
  env.run(4 * kSlot);

  // rewrite with copies held back by the stalled outputs, with arrivals running across the write
  for (int index = 0; index < cells; ++index) env.send(6 % kPorts, multicast(group, 1));
  env.write_group(group, second);
  for (int index = 0; index < cells; ++index) new_tags.push_back(env.send(index % 2 ? 4 : 5, multicast(group, index % 4)));
  wait_received(env, 100000);
  env.run(50 * kSlot);
  env.tx(1).ready_probability = 1;
  env.tx(2).ready_probability = 1;
  env.drain(drain_limit());

  for (uint64_t tag : old_tags)
    if (env.model().record(tag).departed != first)
      env.model().error("cell %llu queued before the rewrite left on 0x%llx", static_cast<unsigned long long>(tag),
                        static_cast<unsigned long long>(env.model().record(tag).departed));
  for (uint64_t tag : new_tags)
    if (env.model().record(tag).departed != second)
      env.model().error("cell %llu sent after the rewrite left on 0x%llx", static_cast<unsigned long long>(tag),
                        static_cast<unsigned long long>(env.model().record(tag).departed));
  env.check_buffers_free();
  return env.finish(true);
}

// output disabled while a cell for it is mid-reception with a long tvalid gap

int scenario_disable_mid_rx(Env& env, Options& options) {
  int hold_slots = options.integer("hold_slots", 200);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = kPorts > 3 ? 3 : 1;
  const int other = kPorts - 1;
  const int group = 9;
  env.write_group(group, bit(victim) | bit(other));

  auto held_frame = [&](int input, Header header) {
    Frame frame = env.make_frame(input, header, CellKind::Good);
    frame.delay.assign(kBeats, 0);
    frame.delay[kBeats / 2] = hold_slots * kSlot;
    uint64_t tag = frame.tag;
    env.push_frame(input, frame);
    return tag;
  };
  uint64_t unicast_tag = held_frame(0, unicast(victim, 2));
  uint64_t multicast_tag = held_frame(1, multicast(group, 5));
  env.run_until([&] { return env.model().record(unicast_tag).first_cycle >= 0 && env.model().record(multicast_tag).first_cycle >= 0; },
                100 * kSlot, "held cells to start");

  env.set_out_enable(kPortMask & ~bit(victim));
  env.apply_config();
  int64_t applied = env.cycle();
  wait_received(env, static_cast<int64_t>(hold_slots + 50) * kSlot);
  if (env.model().record(unicast_tag).last_cycle < applied + 2 * kSlot)
    env.model().error("held cells ended before the disable took effect, so the case was not exercised");
  env.run(100 * kSlot);

  env.set_out_enable(kPortMask);
  env.apply_config();
  uint64_t later_unicast = env.send(0, unicast(victim, 2));
  uint64_t later_multicast = env.send(1, multicast(group, 5));
  env.drain(drain_limit());

  if (env.model().record(unicast_tag).departed != 0)
    env.model().error("unicast cell to the disabled output was transmitted");
  if (env.model().record(multicast_tag).departed != bit(other))
    env.model().error("multicast cell left on 0x%llx, expected only output %d",
                      static_cast<unsigned long long>(env.model().record(multicast_tag).departed), other);
  if (env.model().record(later_unicast).departed != bit(victim))
    env.model().error("unicast cell after the enable did not leave");
  if (env.model().record(later_multicast).departed != (bit(victim) | bit(other)))
    env.model().error("multicast cell after the enable did not reach both outputs");
  env.check_buffers_free();
  return env.finish(false);
}

// lone fanout-2 multicast cell leaves both outputs in the same slot

int scenario_multicast_same_slot(Env& env, Options& options) {
  int cells = options.integer("cells", 6);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  env.set_tx_ready(1.0);
  env.set_rx_gap(0.0);
  for (int index = 0; index < cells; ++index) {
    uint64_t bitmap = random_bitmap(env.random(), 2);
    int group = 100 + index;
    env.write_group(group, bitmap);
    int input = env.random().below(kPorts);
    uint64_t tag = env.send(input, multicast(group, env.random().below(kClasses)));
    env.run_until([&] { return env.model().record(tag).departed == bitmap; }, 300 * kSlot, "both copies");
    const CellRecord& cell = env.model().record(tag);
    if (cell.departures.size() == 2) {
      int64_t skew = cell.departures[1].cycle - cell.departures[0].cycle;
      std::printf("RESULT %s cell %d outputs 0x%llx start skew %lld cycles\n", env.test_name.c_str(), index,
                  static_cast<unsigned long long>(bitmap), static_cast<long long>(skew));
      if (skew != 0)
        env.model().error("fanout-2 cell from input %d left outputs 0x%llx %lld cycles apart", input,
                          static_cast<unsigned long long>(bitmap), static_cast<long long>(skew));
    }
    env.run(20 * kSlot);
  }
  return finish_drained(env, true);
}

// one input floods a stalled output until admission drops

int scenario_buffer_full(Env& env, Options& options) {
  int extra = options.integer("extra", 200);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int input = 0;
  const int output = 1;
  // a class alone stops when 64 x shared reaches the free pool times 2^ALPHA, ALPHA 6 after reset
  int reserved = kBufferCells / 64;
  int pool = kBufferCells - kClasses * reserved;
  int shared = 0;
  while (64 * shared < (pool - shared) * 64) ++shared;
  int limit = reserved + shared;
  int flood = limit + kEgressCells + extra;

  env.tx(output).ready_probability = 0;
  env.set_rx_gap(0.0);
  std::vector<uint64_t> tags;
  for (int index = 0; index < flood; ++index) tags.push_back(env.send(input, unicast(output, 0)));
  wait_received(env, static_cast<int64_t>(flood + 100) * kSlot * 2);
  env.run(20 * kSlot);
  uint32_t used = env.read(reg::kBufUsed + 4 * input) & 0xFFFF;
  std::printf("RESULT %s build=%s class limit=%d BUF_USED=%u\n", env.test_name.c_str(), kBuildName, limit, used);
  if (used != static_cast<uint32_t>(limit))
    env.model().error("BUF_USED[%d] reads %u with the class at its limit, expected %d", input, used, limit);

  // reserved minimum of another class still admits
  uint64_t other_class = env.send(input, unicast(output == 1 ? 2 : 1, 1));
  wait_received(env, 100 * kSlot);
  env.drain(drain_limit());
  if (env.model().record(other_class).departed == 0)
    env.model().error("class 1 cell was dropped while class 1 was below its reserved minimum");

  int admitted = 0;
  for (uint64_t tag : tags) admitted += env.model().record(tag).departed != 0;
  int upper = limit + kEgressCells + kEngines + 2;
  std::printf("RESULT %s admitted=%d of %d, expected %d to %d\n", env.test_name.c_str(), admitted, flood, limit, upper);
  if (admitted < limit || admitted > upper)
    env.model().error("%d flood cells admitted, expected %d to %d", admitted, limit, upper);
  env.check_buffers_free();
  return env.finish(false);
}

}  // namespace mv
