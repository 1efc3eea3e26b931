#include <algorithm>
#include <cstdio>
#include <functional>
#include <vector>

#include "../model/admission.h"
#include "Vmv_switch.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"
#include "traffic.h"

namespace mv {

namespace {

constexpr int kLossless = 3;
constexpr int kLossy = 7;
// tier 0, so the cells under test pass the filler cells in a held egress buffer
constexpr int kFillerClass = 0;
constexpr int kSpareClass = 1;
constexpr int kPausedHeadroom = kBufferCells / 16;

struct Offer {
  int cls;
  int output;
};

struct Decision {
  uint64_t tag;
  int64_t first;
  int cls;
  Charge charge;
  bool xoff_after;
};

struct ChargeTally {
  int reserved = 0;
  int shared = 0;
  int headroom = 0;
  int dropped = 0;
};

// xoff of one class of one input, sampled in every cycle stepped through it
struct XoffRecord {
  Env& env;
  int input;
  int cls;
  int64_t start;
  std::vector<uint8_t> level;

  XoffRecord(Env& environment, int port, int lossless)
      : env(environment), input(port), cls(lossless), start(environment.cycle()) {}
  void step() {
    level.push_back(static_cast<uint8_t>((env.xoff_bits(input) >> cls) & 1));
    env.step();
  }
  void run(int64_t cycles) {
    for (int64_t index = 0; index < cycles; ++index) step();
  }
  void run_until(const std::function<bool()>& done, int64_t limit, const char* what) {
    int64_t begin = env.cycle();
    while (!done()) {
      if (env.cycle() - begin > limit) {
        env.model().error("timed out after %lld cycles waiting for %s", static_cast<long long>(limit), what);
        return;
      }
      step();
    }
  }
  bool at(int64_t cycle) const { return level[static_cast<size_t>(cycle - start)] != 0; }
  int64_t end() const { return start + static_cast<int64_t>(level.size()); }
};

void configure_paths(Env& env, int alpha_lossless, int alpha_lossy) {
  env.set_lossless(static_cast<uint32_t>(bit(kLossless)));
  env.set_headroom(kLossless, kPausedHeadroom);
  env.set_alpha(kLossless, alpha_lossless);
  env.set_alpha(kLossy, alpha_lossy);
  env.set_xon_hyst(2);
  env.apply_config();
}

// egress buffers full of another input's cells behind held ports, so that no cell queued for them can be freed
void hold_outputs(Env& env, int filler, const std::vector<int>& outputs) {
  for (int output : outputs) env.tx(output).ready_probability = 0;
  for (int index = 0; index < kEgressCells + 4; ++index)
    for (int output : outputs) env.send(filler, unicast(output, kFillerClass));
  wait_received(env, static_cast<int64_t>(kEgressCells + 100) * 4 * kSlot);
  env.run(100 * kSlot);
}

ChargeTally count_charges(const std::vector<Decision>& decisions, int cls) {
  ChargeTally tally;
  for (const Decision& decision : decisions) {
    if (decision.cls != cls) continue;
    tally.reserved += decision.charge == Charge::Reserved;
    tally.shared += decision.charge == Charge::Shared;
    tally.headroom += decision.charge == Charge::Headroom;
    tally.dropped += decision.charge == Charge::Drop;
  }
  return tally;
}

// The line card ignores xoff and nothing of the input is freed, so every decision and every change of xoff follows
// from the admission rules applied to the cells in first-beat order.
std::vector<Decision> run_planned(Env& env, int input, const std::vector<Offer>& offers, const ActiveConfig& config,
                                  const char* stage) {
  env.rx(input).xoff_delay = -1;
  std::vector<uint64_t> tags;
  XoffRecord record(env, input, kLossless);
  for (const Offer& offer : offers) tags.push_back(env.send(input, unicast(offer.output, offer.cls)));
  record.run_until([&] { return env.sources_idle(); }, static_cast<int64_t>(offers.size() + 100) * 2 * kSlot,
                   "the planned cells");
  record.run(4 * kSlot);

  std::vector<Decision> decisions;
  for (uint64_t tag : tags) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.first_cycle < 0)
      env.model().error("%s: planned cell %llu never started", stage, static_cast<unsigned long long>(tag));
    else
      decisions.push_back({tag, cell.first_cycle, cell.header.cls, Charge::Drop, false});
  }
  std::sort(decisions.begin(), decisions.end(),
            [](const Decision& left, const Decision& right) { return left.first < right.first; });
  AdmissionLedger ledger(config);
  for (Decision& decision : decisions) {
    decision.charge = ledger.offer(decision.cls);
    decision.xoff_after = ledger.xoff(kLossless);
  }

  // xoff follows each admission in the third cycle after its first beat
  uint64_t mismatches = 0;
  size_t next = 0;
  bool expected = false;
  for (int64_t cycle = record.start; cycle < record.end(); ++cycle) {
    while (next < decisions.size() && decisions[next].first + kXoffAdmitLatency <= cycle)
      expected = decisions[next++].xoff_after;
    if (record.at(cycle) == expected) continue;
    if (++mismatches <= 5)
      env.model().error("%s: xoff[%d][%d] is %d at cycle %lld, the admission rules give %d", stage, input, kLossless,
                        record.at(cycle), static_cast<long long>(cycle), expected);
  }

  uint32_t used = buf_used(env, input);
  std::printf("RESULT %s %s: %zu cells, BUF_USED[%d]=%u against %lld, xoff checked on %lld cycles with %llu "
              "mismatches\n",
              env.test_name.c_str(), stage, decisions.size(), input, used, static_cast<long long>(ledger.total()),
              static_cast<long long>(record.end() - record.start), static_cast<unsigned long long>(mismatches));
  if (used != ledger.total())
    env.model().error("%s: BUF_USED[%d] reads %u with no cell of the input freed, the admission rules give %lld", stage,
                      input, used, static_cast<long long>(ledger.total()));
  env.rx(input).xoff_delay = 0;
  return decisions;
}

void check_decisions(Env& env, const std::vector<Decision>& decisions, const char* stage) {
  int wrong = 0;
  for (const Decision& decision : decisions) {
    bool departed = env.model().record(decision.tag).departed != 0;
    if (departed == (decision.charge != Charge::Drop)) continue;
    if (++wrong <= 5)
      env.model().error("%s: the class %d cell with its first beat at cycle %lld was %s, the admission rules give %s",
                        stage, decision.cls, static_cast<long long>(decision.first),
                        departed ? "transmitted" : "not transmitted", charge_name(decision.charge));
  }
}

void print_charges(Env& env, const char* stage, int cls, const ChargeTally& tally) {
  std::printf("RESULT %s %s: class %d reserved %d, shared %d, headroom %d, dropped %d\n", env.test_name.c_str(), stage,
              cls, tally.reserved, tally.shared, tally.headroom, tally.dropped);
}

// INT_STATUS bits that the traffic so far must and may have set
void interrupt_bits(Env& env, uint32_t& must, uint32_t& may) {
  CounterExpectation counters = env.model().counters();
  for (int input = 0; input < kPorts; ++input)
    for (int memory = 0; memory < reg::kMemories; ++memory) {
      if (counters.corrected[input][memory].low) must |= reg::kIntCorrected;
      if (counters.corrected[input][memory].high) may |= reg::kIntCorrected;
      if (counters.uncorrectable[input][memory].low) must |= reg::kIntUncorrectable;
      if (counters.uncorrectable[input][memory].high) may |= reg::kIntUncorrectable;
    }
  for (int output = 0; output < kPorts; ++output)
    for (const OutPeriod& period : env.model().out_periods(output))
      if (period.done_known()) must |= reg::kIntFlushDone;
  if (counters.known_lossless_drops) must |= reg::kIntLosslessDrop;
  if (env.model().possible_lossless_drops()) may |= reg::kIntLosslessDrop;
}

void check_interrupts(Env& env, uint32_t extra_must) {
  uint32_t must = extra_must;
  uint32_t may = 0;
  interrupt_bits(env, must, may);
  env.check_int_status(must, may);
}

uint32_t ecc_first_value(int memory, int input, int address) {
  return reg::kEccFirstValid | static_cast<uint32_t>(memory) << 28 | static_cast<uint32_t>(input) << 20 |
         static_cast<uint32_t>(address);
}

// every flip injected so far is read by the model's account, so the counts checked are exact
int certain_flips(Env& env, bool double_bit) {
  int certain = 0;
  for (const FlipOutcome& flip : env.model().flip_outcomes()) {
    if (flip.injection.double_bit != double_bit) continue;
    if (flip.found_certain && !flip.injection.replaced) ++certain;
    else
      env.model().error("the %s-bit flip of memory %d at input %d injected at cycle %lld is not surely read, so it "
                        "was not exercised",
                        double_bit ? "double" : "single", flip.injection.memory, flip.injection.input,
                        static_cast<long long>(flip.injection.cycle));
  }
  return certain;
}

// thresholds: a lossy class dropped at its limit beside a lossless class that raises xoff and fills its headroom,
// then a full buffer that refuses a class below its reserved minimum

void threshold_stage(Env& env, int input, int filler, int lossy_out, int lossless_out) {
  configure_paths(env, 6, 5);
  env.set_rx_gap(0.0);
  hold_outputs(env, filler, {lossy_out, lossless_out});

  ActiveConfig config = env.shadow();
  AdmissionLedger plan(config);
  std::vector<Offer> offers;
  int lossless_drops = 0;
  for (int index = 0; index < 4 * kBufferCells && lossless_drops < 2; ++index) {
    int cls = index % 2 == 0 ? kLossy : kLossless;
    offers.push_back({cls, cls == kLossy ? lossy_out : lossless_out});
    lossless_drops += plan.offer(cls) == Charge::Drop && cls == kLossless;
  }
  std::vector<Decision> decisions = run_planned(env, input, offers, config, "thresholds");
  ChargeTally lossy = count_charges(decisions, kLossy);
  ChargeTally lossless = count_charges(decisions, kLossless);
  print_charges(env, "thresholds", kLossy, lossy);
  print_charges(env, "thresholds", kLossless, lossless);
  bool rose =
      std::any_of(decisions.begin(), decisions.end(), [](const Decision& decision) { return decision.xoff_after; });
  if (lossy.dropped == 0 || lossless.headroom != kPausedHeadroom || lossless.dropped == 0 || !rose)
    env.model().error(
        "the planned cells did not drop lossy cells, raise xoff, fill the headroom and drop lossless cells");
  env.tx(lossy_out).ready_probability = 1;
  env.tx(lossless_out).ready_probability = 1;
  env.drain(drain_limit());
  check_decisions(env, decisions, "thresholds");

  // reserved cells beyond the buffer leave no shared pool, and the buffer fills from the reserve alone
  hold_outputs(env, filler, {lossy_out});
  env.set_reserved_min(kLossy, kBufferCells);
  env.apply_config();
  config = env.shadow();
  plan = AdmissionLedger(config);
  offers.clear();
  for (int index = 0; index < kBufferCells + 2; ++index) {
    offers.push_back({kLossy, lossy_out});
    plan.offer(kLossy);
  }
  if (plan.total() < kBufferCells) env.model().error("the reserve of class %d does not fill the buffer", kLossy);
  offers.push_back({kSpareClass, lossless_out});
  decisions = run_planned(env, input, offers, config, "full buffer");
  print_charges(env, "full buffer", kLossy, count_charges(decisions, kLossy));
  ChargeTally spare = count_charges(decisions, kSpareClass);
  print_charges(env, "full buffer", kSpareClass, spare);
  if (spare.dropped != 1)
    env.model().error("the admission rules admit the class %d cell offered to a full buffer", kSpareClass);
  env.tx(lossy_out).ready_probability = 1;
  env.drain(drain_limit());
  check_decisions(env, decisions, "full buffer");
  env.set_reserved_min(kLossy, kBufferCells / 64);
  env.apply_config();
}

// an output held until admission drops, then taken out of service and returned under the same load

void flush_stage(Env& env, int flushed, int stall_slots, int out_slots, int after_slots, double load) {
  TrafficSpec spec;
  spec.load = load;
  spec.multicast = 0.25;
  spec.fanout_min = 2;
  spec.fanout_max = kPorts;
  spec.groups = kGroups;
  Traffic traffic(env, spec);
  traffic.configure_groups();
  for (int input = 0; input < kPorts; ++input) env.rx(input).xoff_delay = 2 * kSlot;
  env.set_rx_gap(0.05);
  env.set_tx_ready(0.9);
  env.tx(flushed).ready_probability = 0;
  env.per_slot = [&] { traffic.slot(); };
  env.run(static_cast<int64_t>(stall_slots) * kSlot);

  uint32_t held = 0;
  for (int input = 0; input < kPorts; ++input) held += buf_used(env, input);
  env.tx(flushed).ready_probability = 0.9;
  change_outputs(env, bit(flushed), 0);
  uint32_t busy = env.read(reg::kFlushBusy);
  uint32_t active = env.read(reg::kOutActive);
  if (!(busy & bit(flushed)) || (active & bit(flushed)))
    env.model().error("FLUSH_BUSY reads 0x%x and OUT_ACTIVE 0x%x after output %d was disabled", busy, active, flushed);
  env.wait_flush_done(flush_limit());
  env.run(static_cast<int64_t>(out_slots) * kSlot);
  change_outputs(env, 0, bit(flushed));
  env.run(static_cast<int64_t>(after_slots) * kSlot);
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.wait_flush_done(flush_limit());
  env.check_quiescent();

  CounterExpectation counters = env.model().counters();
  uint64_t dropped = 0;
  for (int input = 0; input < kPorts; ++input)
    for (int cls = 0; cls < kClasses; ++cls) dropped += counters.dropped[input][cls].low;
  std::printf("RESULT %s flush: %llu cells offered, %u buffer cells held before the flush, at least %llu flushed and "
              "%llu dropped\n",
              env.test_name.c_str(), static_cast<unsigned long long>(traffic.offered()), held,
              static_cast<unsigned long long>(counters.flushed_total.low), static_cast<unsigned long long>(dropped));
  if (counters.flushed_total.low == 0) env.model().error("no copy was surely flushed, so the flush was not exercised");
  if (dropped == 0) env.model().error("admission surely dropped no cell under the held output");
}

// single-bit errors in every protected memory, then a double-bit free-list word that fences the input while the
// other inputs carry traffic

void memory_stage(Env& env, double load) {
  const int victim = 0;
  const int output = 1;
  const int held = 2;
  const int filler = kPorts - 1;
  const int group = 9;
  configure_paths(env, 6, 6);
  env.set_rx_gap(0.0);
  env.write(reg::kIntEnable, reg::kIntCorrected);
  std::vector<uint64_t> tags;

  // reference count of a fanout-2 cell served in two slots, written at the enqueue and read at the first decrement
  fill_egress(env, filler, output, held, group, 5);
  env.inject_error(victim, reg::kMemRefCount, false);
  tags.push_back(send_split(env, victim, output, held, group, 1));
  env.drain(drain_limit());

  // next pointer written deep in a long queue and read by a head refill
  env.tx(output).ready_probability = 0;
  for (int index = 0; index < kEgressCells + 8; ++index) tags.push_back(env.send(victim, unicast(output, 2)));
  wait_received(env, static_cast<int64_t>(kEgressCells) * 4 * kSlot + 4000);
  env.run(10 * kSlot);
  env.inject_error(victim, reg::kMemNextPointer, false);
  for (int index = 0; index < 8; ++index) tags.push_back(env.send(victim, unicast(output, 2)));
  wait_received(env, 100 * kSlot);
  env.tx(output).ready_probability = 1;
  env.drain(drain_limit());

  // free-list word of the first cell freed after the injection, which allocation C after it reads
  env.write(reg::kIntStatus, reg::kIntCorrected);
  env.inject_error(victim, reg::kMemFreeList, false);
  size_t batch = tags.size();
  for (int index = 0; index < kBufferCells + 8; ++index) tags.push_back(env.send(victim, unicast(output, 4)));
  env.run_until([&] { return env.top().irq != 0; }, static_cast<int64_t>(kBufferCells) * 3 * kSlot,
                "irq from the corrected free-list word");
  int64_t taken = env.model().record(tags[batch + kBufferCells]).first_cycle;
  int64_t rise = env.cycle();
  env.start_access(false, reg::kEccCorrected, 0);
  while (env.access_busy()) env.step();
  uint32_t before = env.last_access().data;
  uint32_t after = env.read(reg::kEccCorrected);
  std::printf("RESULT %s free-list word taken by the cell with first beat at %lld, irq at %lld, ECC_CORRECTED %u then "
              "%u\n",
              env.test_name.c_str(), static_cast<long long>(taken), static_cast<long long>(rise), before, after);
  if (taken < 0 || rise != taken + 4)
    env.model().error("irq from the corrected free-list word rose at cycle %lld, expected %lld",
                      static_cast<long long>(rise), static_cast<long long>(taken + 4));
  if (before != 2 || after != 3)
    env.model().error("ECC_CORRECTED reads %u with penable at t + 5 and %u later, expected 2 and 3", before, after);
  wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
  env.drain(drain_limit());
  int corrected = certain_flips(env, false);
  env.expect_read(reg::kEccCorrected, static_cast<uint32_t>(corrected), "ECC_CORRECTED after the single-bit flips");
  env.expect_read(reg::kFenced, 0, "FENCED after single-bit flips");

  // every cell of the input since reset has been freed, which places the next word freed in the free list
  for (uint64_t tag : tags)
    if (env.model().record(tag).departed == 0)
      env.model().error("cell %llu of input %d was lost with only single-bit flips",
                        static_cast<unsigned long long>(tag), victim);
  int position = static_cast<int>(tags.size() % kBufferCells);

  // the other inputs keep the victim's output free while its cells stream
  bool spread = false;
  std::vector<uint64_t> others;
  for (int input = 0; input < kPorts; ++input)
    if (input != victim) env.rx(input).xoff_delay = 2 * kSlot;
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input) {
      if (input == victim || !env.random().chance(load)) continue;
      int destination = env.random().below(kPorts);
      if (!spread && destination == output) destination = (destination + 1) % kPorts;
      others.push_back(env.send(input, unicast(destination, env.random().below(kClasses))));
    }
  };
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  env.inject_error(victim, reg::kMemFreeList, true);
  batch = tags.size();
  for (int index = 0; index <= kBufferCells; ++index) tags.push_back(env.send(victim, unicast(output, 4)));
  env.run_until([&] { return env.top().irq != 0; }, static_cast<int64_t>(kBufferCells) * 3 * kSlot,
                "irq from the uncorrectable free-list word");
  taken = env.model().record(tags[batch + kBufferCells]).first_cycle;
  rise = env.cycle();
  std::printf("RESULT %s double-bit free-list word at position %d taken by the cell with first beat at %lld, irq at "
              "%lld\n",
              env.test_name.c_str(), position, static_cast<long long>(taken), static_cast<long long>(rise));
  if (taken < 0 || rise != taken + 5)
    env.model().error("irq from the uncorrectable free-list word rose at cycle %lld, expected %lld",
                      static_cast<long long>(rise), static_cast<long long>(taken + 5));
  env.expect_read(reg::kFenced, static_cast<uint32_t>(bit(victim)), "FENCED");
  if (env.last_access().data & bit(victim)) env.model().fence_seen(victim, env.cycle());
  env.expect_read(reg::kEccFirst, ecc_first_value(reg::kMemFreeList, victim, position), "ECC_FIRST");
  if (env.xoff_bits(victim) != bit(kLossless))
    env.model().error("xoff[%d] reads 0x%02x on the fenced input, expected the lossless marks 0x%02x", victim,
                      env.xoff_bits(victim), static_cast<unsigned>(bit(kLossless)));

  // the fenced input refuses every cell, a lossless one too, while the others reach every output
  env.withdraw(victim);
  env.rx(victim).xoff_delay = -1;
  spread = true;
  std::vector<uint64_t> refused;
  for (int index = 0; index < 8; ++index)
    refused.push_back(env.send(victim, unicast(index % kPorts, index % 2 ? kLossless : 5)));
  env.run(200 * kSlot);
  env.per_slot = nullptr;
  env.drain(drain_limit());
  for (uint64_t tag : refused)
    if (env.model().record(tag).departed != 0) env.model().error("a cell offered to the fenced input was transmitted");
  size_t carried = 0;
  for (uint64_t tag : others) carried += env.model().record(tag).departed != 0;
  std::printf("RESULT %s other inputs: %zu cells offered, %zu transmitted\n", env.test_name.c_str(), others.size(),
              carried);
  env.check_quiescent();
  env.check_counters();
  certain_flips(env, true);

  // the model leaves a refusal at a fenced input open, but a lossless one sets INT_STATUS[3] all the same
  check_interrupts(env, reg::kIntLosslessDrop);
}

}  // namespace

// admission thresholds, a full buffer, a flush under load and memory errors on one switch, for the gate-level checks

int scenario_load_paths(Env& env, Options& options) {
  int stall_slots = options.integer("stall_slots", 150);
  int out_slots = options.integer("out_slots", 40);
  int after_slots = options.integer("after_slots", 200);
  double load = options.number("load", 0.6);
  double background = options.number("background", 0.4);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  threshold_stage(env, 0, 1, 1, 2);
  flush_stage(env, kPorts - 1, stall_slots, out_slots, after_slots, load);
  env.check_counters();
  check_interrupts(env, 0);

  env.reset(3);
  wait_sweep(env);
  memory_stage(env, background);

  // reset ends the fence
  env.reset(3);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  std::vector<uint64_t> probes;
  for (int input = 0; input < kPorts; ++input)
    for (int output = 0; output < kPorts; ++output) probes.push_back(env.send(input, unicast(output, 1)));
  env.drain(drain_limit());
  for (uint64_t tag : probes)
    if (env.model().record(tag).departed == 0) env.model().error("a probe cell was lost after the reset");
  env.check_buffers_free();
  return env.finish(false);
}

}  // namespace mv
