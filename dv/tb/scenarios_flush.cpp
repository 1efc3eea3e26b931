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

int other_output(int avoid_a, int avoid_b) {
  for (int output = 0; output < kPorts; ++output)
    if (output != avoid_a && output != avoid_b) return output;
  return 0;
}

// INT_STATUS bits that the traffic so far must and may have set
void expected_interrupts(Env& env, uint32_t& must, uint32_t& may) {
  CounterExpectation counters = env.model().counters();
  for (int input = 0; input < kPorts; ++input) {
    if (counters.malformed[input].low) must |= reg::kIntMalformed;
    for (int memory = 0; memory < reg::kMemories; ++memory) {
      if (counters.corrected[input][memory].high) may |= reg::kIntCorrected;
      if (counters.uncorrectable[input][memory].low) must |= reg::kIntUncorrectable;
      if (counters.uncorrectable[input][memory].high) may |= reg::kIntUncorrectable;
    }
  }
  for (int output = 0; output < kPorts; ++output)
    for (const OutPeriod& period : env.model().out_periods(output))
      if (period.done_known()) must |= reg::kIntFlushDone;
  if (counters.known_lossless_drops) must |= reg::kIntLosslessDrop;
  if (env.model().possible_lossless_drops()) may |= reg::kIntLosslessDrop;
}

// one cell from every working input to every output in service must get through
void probe(Env& env) {
  std::vector<uint64_t> tags;
  uint64_t enabled = env.model().requested_enable();
  for (int input = 0; input < kPorts; ++input) {
    if (env.model().possibly_fenced(input)) continue;
    for (int output = 0; output < kPorts; ++output)
      if (enabled & bit(output)) tags.push_back(env.send(input, unicast(output, env.random().below(kClasses))));
  }
  env.drain(drain_limit());
  for (uint64_t tag : tags) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.departed != bit(cell.header.dest))
      env.model().error("probe cell from input %d to output %d did not leave after the drain", cell.input,
                        cell.header.dest);
  }
  env.check_buffers_free();
}

// bits in cleared were cleared after the last event that sets them and must read zero
int finish_checked(Env& env, bool no_drops, uint32_t extra_must = 0, uint32_t extra_may = 0, uint32_t cleared = 0) {
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.wait_flush_done(flush_limit());
  env.check_quiescent();
  env.check_counters();
  uint32_t must = extra_must;
  uint32_t may = extra_may;
  expected_interrupts(env, must, may);
  env.check_int_status(must & ~cleared, may & ~cleared);
  probe(env);
  return env.finish(no_drops);
}

void expect_flush_started(Env& env, uint64_t outputs) {
  uint32_t busy = env.read(reg::kFlushBusy);
  uint32_t active = env.read(reg::kOutActive);
  uint32_t status = env.read(reg::kStatus);
  if ((busy & outputs) != outputs)
    env.model().error("FLUSH_BUSY reads 0x%x right after the apply, outputs 0x%llx must be flushing", busy,
                      static_cast<unsigned long long>(outputs));
  if (active & outputs)
    env.model().error("OUT_ACTIVE reads 0x%x right after the apply, outputs 0x%llx must be out of service", active,
                      static_cast<unsigned long long>(outputs));
  if (!(status & reg::kStatusFlushRunning)) env.model().error("STATUS reads 0x%x while a flush runs", status);
}

void expect_departed(Env& env, uint64_t tag, uint64_t outputs, const char* what) {
  const CellRecord& cell = env.model().record(tag);
  if (cell.departed != outputs)
    env.model().error("%s: cell %llu from input %d left on 0x%llx, expected 0x%llx", what,
                      static_cast<unsigned long long>(tag), cell.input, static_cast<unsigned long long>(cell.departed),
                      static_cast<unsigned long long>(outputs));
}

}  // namespace

// a backlogged output is flushed, then returns to service

int scenario_flush_unicast(Env& env, Options& options) {
  int cells = options.integer("cells", 40);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 2;
  env.tx(victim).ready_probability = 0;
  env.set_rx_gap(0.05);
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < kPorts; ++input) {
      env.send(input, unicast(victim, (input + index) % kClasses));
      int output = env.random().below(kPorts);
      if (output != victim) env.send(input, unicast(output, env.random().below(kClasses)));
    }
  wait_received(env, static_cast<int64_t>(cells) * 4 * kSlot + 20000);
  env.run(20 * kSlot);

  env.tx(victim).ready_probability = 1;
  change_outputs(env, bit(victim), 0);
  expect_flush_started(env, bit(victim));
  env.wait_flush_done(flush_limit());
  env.run(4 * kSlot);
  env.check_int_status(reg::kIntFlushDone, 0);
  for (int input = 0; input < kPorts; ++input) {
    uint32_t used = buf_used(env, input);
    if (used != 0) env.model().error("BUF_USED[%d] reads %u after the flush with every other output idle", input, used);
  }

  change_outputs(env, 0, bit(victim));
  std::vector<uint64_t> later;
  for (int input = 0; input < kPorts; ++input) later.push_back(env.send(input, unicast(victim, input % kClasses)));
  env.drain(drain_limit());
  for (uint64_t tag : later) expect_departed(env, tag, bit(victim), "cell sent after the return to service");
  return finish_checked(env, false);
}

// multicast cells served on one output while their other output is flushed

int scenario_flush_multicast_partial(Env& env, Options& options) {
  int cells = options.integer("cells", 30);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int served = 1;
  const int victim = kPorts - 2;
  const int group = 7;
  env.write_group(group, bit(served) | bit(victim));
  env.tx(victim).ready_probability = 0;
  std::vector<uint64_t> tags;
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < kPorts; ++input) tags.push_back(env.send(input, multicast(group, index % kClasses)));
  wait_received(env, static_cast<int64_t>(cells) * 2 * kSlot + 20000);
  env.run_until(
      [&] {
        for (uint64_t tag : tags)
          if (!(env.model().record(tag).departed & bit(served))) return false;
        return true;
      },
      static_cast<int64_t>(cells) * kPorts * kSlot * 2 + 20000, "copies on the served output");

  uint32_t held = 0;
  for (int input = 0; input < kPorts; ++input) held += buf_used(env, input);
  std::printf("RESULT %s cells held for the stalled output before the flush: %u\n", env.test_name.c_str(), held);
  if (held == 0) env.model().error("no cell was held for the stalled output, so the case was not exercised");

  change_outputs(env, bit(victim), 0);
  expect_flush_started(env, bit(victim));
  env.wait_flush_done(flush_limit());
  env.run(4 * kSlot);
  for (int input = 0; input < kPorts; ++input) {
    uint32_t used = buf_used(env, input);
    if (used != 0) env.model().error("BUF_USED[%d] reads %u after the flush of the last waiting copies", input, used);
  }
  env.tx(victim).ready_probability = 1;
  change_outputs(env, 0, bit(victim));
  return finish_checked(env, false);
}

// service of one copy and the flush of the other copy hit the same cells in the same slots

int scenario_flush_same_slot(Env& env, Options& options) {
  int cells = options.integer("cells", 120);
  int inputs = options.integer("inputs", 4);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int served = 0;
  const int victim = 1;
  const int group = 2;
  env.write_group(group, bit(served) | bit(victim));
  env.tx(served).ready_probability = 0;
  env.tx(victim).ready_probability = 0;
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < inputs; ++input) env.send(input, multicast(group, input % kClasses));
  wait_received(env, static_cast<int64_t>(cells) * 2 * kSlot + 20000);
  env.run(20 * kSlot);

  // service starts on the one output in the slot the other output's flush starts
  env.set_out_enable(kPortMask & ~bit(victim));
  env.tx(served).ready_probability = 1;
  env.apply_config();
  env.wait_flush_done(flush_limit());
  env.tx(victim).ready_probability = 1;
  change_outputs(env, 0, bit(victim));
  env.drain(drain_limit());
  for (int input = 0; input < inputs; ++input) {
    uint32_t used = buf_used(env, input);
    if (used != 0) env.model().error("BUF_USED[%d] reads %u after service and flush met on the same cells", input, used);
  }

  // a second free of one pointer would hand it out twice, so cycle every pointer again
  std::vector<uint64_t> reuse;
  int rounds = kBufferCells + 64;
  for (int index = 0; index < rounds; ++index)
    for (int input = 0; input < inputs; ++input)
      reuse.push_back(env.send(input, unicast(2 + (index + input) % (kPorts - 2), index % kClasses)));
  env.drain(drain_limit());
  int missing = 0;
  for (uint64_t tag : reuse) missing += env.model().record(tag).departed == 0;
  std::printf("RESULT %s reuse cells %zu missing %d\n", env.test_name.c_str(), reuse.size(), missing);
  return finish_checked(env, true);
}

// a group rewritten while copies wait, then one of its outputs is flushed

int scenario_flush_group_rewrite(Env& env, Options& options) {
  int cells = options.integer("cells", 20);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int kept = 0;
  const int victim = 1;
  const int added = kPorts - 1;
  const int group = 11;
  uint64_t first = bit(kept) | bit(victim);
  uint64_t second = bit(added) | bit(victim);
  env.write_group(group, first);
  env.tx(kept).ready_probability = 0;
  env.tx(victim).ready_probability = 0;
  std::vector<uint64_t> old_tags;
  for (int index = 0; index < cells; ++index) old_tags.push_back(env.send(index % kPorts, multicast(group, index % 4)));
  wait_received(env, 100000);
  env.run(4 * kSlot);

  env.write_group(group, second);
  std::vector<uint64_t> new_tags;
  env.tx(added).ready_probability = 0;
  for (int index = 0; index < cells; ++index) new_tags.push_back(env.send(index % kPorts, multicast(group, index % 4)));
  wait_received(env, 100000);
  env.run(10 * kSlot);

  change_outputs(env, bit(victim), 0);
  env.tx(kept).ready_probability = 1;
  env.tx(added).ready_probability = 1;
  env.wait_flush_done(flush_limit());
  env.tx(victim).ready_probability = 1;
  change_outputs(env, 0, bit(victim));
  env.drain(drain_limit());
  for (uint64_t tag : old_tags) {
    uint64_t departed = env.model().record(tag).departed;
    if ((departed & ~bit(victim)) != bit(kept))
      env.model().error("cell %llu queued before the rewrite left on 0x%llx, expected output %d and maybe output %d",
                        static_cast<unsigned long long>(tag), static_cast<unsigned long long>(departed), kept, victim);
  }
  for (uint64_t tag : new_tags) {
    uint64_t departed = env.model().record(tag).departed;
    if ((departed & ~bit(victim)) != bit(added))
      env.model().error("cell %llu sent after the rewrite left on 0x%llx, expected output %d and maybe output %d",
                        static_cast<unsigned long long>(tag), static_cast<unsigned long long>(departed), added, victim);
  }
  return finish_checked(env, true);
}

// the output is enabled again while its flush still runs

int scenario_flush_reenable(Env& env, Options& options) {
  int cells = options.integer("cells", 60);
  int after = options.integer("after_slots", 2);
  double load = options.number("load", 0.3);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 1;
  const int other = kPorts - 1;
  const int group = 5;
  env.write_group(group, bit(victim) | bit(other));
  env.write_group(group + 1, bit(victim) | bit(0) | bit(other - 1));
  env.tx(victim).ready_probability = 0;
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < kPorts; ++input)
      env.send(input, index % 3 ? multicast(group + index % 2, index % kClasses) : unicast(victim, 1));
  wait_received(env, static_cast<int64_t>(cells) * 2 * kSlot + 40000);

  // multicast arrivals keep running through the flush and the held enable
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input)
      if (env.random().chance(load)) env.send(input, multicast(group + input % 2, input % kClasses));
  };
  env.run(10 * kSlot);
  env.tx(victim).ready_probability = 1;
  change_outputs(env, bit(victim), 0);
  env.run(after * kSlot);
  change_outputs(env, 0, bit(victim));

  int held_reads = 0;
  int64_t held_from = env.cycle();
  while (env.model().flush_running(victim)) {
    // FLUSH_BUSY falls once, so it is read last
    uint32_t active = env.read(reg::kOutActive);
    uint32_t status = env.read(reg::kStatus);
    uint32_t busy = env.read(reg::kFlushBusy);
    if ((busy & bit(victim)) && (active & bit(victim)))
      env.model().error("OUT_ACTIVE[%d] high before FLUSH_BUSY[%d] fell, the enable must wait", victim, victim);
    if ((busy & bit(victim)) && !(status & reg::kStatusFlushRunning))
      env.model().error("STATUS reads 0x%x while FLUSH_BUSY reads 0x%x", status, busy);
    held_reads += (busy & bit(victim)) != 0;
    if (env.cycle() - held_from > flush_limit()) {
      env.model().error("flush of output %d not done %lld cycles after the held enable", victim,
                        static_cast<long long>(flush_limit()));
      break;
    }
  }
  env.run(2 * kSlot);
  uint32_t active = env.read(reg::kOutActive);
  if (!(active & bit(victim))) env.model().error("OUT_ACTIVE[%d] low after the flush ended with the enable held", victim);
  std::printf("RESULT %s reads with the enable held: %d\n", env.test_name.c_str(), held_reads);
  if (held_reads == 0) env.model().error("the enable was never seen held, so the case was not exercised");

  // disabled, enabled while the flush runs and disabled again before it is done: the held enable is cancelled
  env.write(reg::kIntStatus, reg::kIntAll);
  env.write(reg::kIntEnable, reg::kIntFlushDone);
  env.tx(victim).ready_probability = 0;
  env.run(40 * kSlot);
  change_outputs(env, bit(victim), 0);
  change_outputs(env, 0, bit(victim));
  change_outputs(env, bit(victim), 0);
  if (!(env.read(reg::kFlushBusy) & bit(victim)))
    env.model().error("the flush of output %d was done before the second disable, so the case was not exercised", victim);
  env.tx(victim).ready_probability = 1;

  // back-to-back FLUSH_BUSY reads bracket the slot start at which the flush is done
  struct BusyRead {
    int64_t cycle;
    bool busy;
  };
  std::vector<BusyRead> busy_reads;
  int64_t irq_rise = -1;
  int irq_rises = 0;
  bool irq_before = env.top().irq != 0;
  auto read_busy = [&] {
    env.start_access(false, reg::kFlushBusy, 0);
    while (env.access_busy()) {
      bool irq = env.top().irq != 0;
      if (irq && !irq_before) {
        if (irq_rise < 0) irq_rise = env.cycle();
        ++irq_rises;
      }
      irq_before = irq;
      env.step();
    }
    // a read returns the register as it was in the cycle in which penable rose, one before pready
    busy_reads.push_back({env.last_access().done_cycle - 1, (env.last_access().data & bit(victim)) != 0});
  };
  env.poll_flush = false;
  int64_t wait_from = env.cycle();
  while ((irq_rise < 0 || busy_reads.back().busy) && env.cycle() - wait_from <= flush_limit()) read_busy();
  if (irq_rise < 0) env.model().error("no irq from the end of the flush within %lld cycles", static_cast<long long>(flush_limit()));

  // FLUSH_BUSY falls in the second cycle of the slot and irq rises in the third
  int64_t last_high = -1;
  int64_t first_low = -1;
  for (const BusyRead& entry : busy_reads) {
    if (entry.busy && first_low < 0) last_high = entry.cycle;
    if (!entry.busy && first_low < 0) first_low = entry.cycle;
  }
  if (last_high < 0 || first_low < 0) {
    env.model().error("FLUSH_BUSY[%d] was not seen to fall (last high %lld, first low %lld)", victim,
                      static_cast<long long>(last_high), static_cast<long long>(first_low));
  } else {
    std::vector<int64_t> starts;
    for (int64_t cycle = last_high; cycle < first_low; ++cycle)
      if ((cycle - env.slot_origin()) % kSlot == 0) starts.push_back(cycle);
    if (starts.size() != 1)
      env.model().error("FLUSH_BUSY reads with penable at %lld and %lld bracket %zu slot starts, so the done slot is unknown",
                        static_cast<long long>(last_high), static_cast<long long>(first_low), starts.size());
    else if (starts[0] < env.model().out_periods(victim).back().from + 4 * kSlot)
      env.model().error("the flush of output %d was done at slot start %lld, less than 4 slots after it began at %lld",
                        victim, static_cast<long long>(starts[0]),
                        static_cast<long long>(env.model().out_periods(victim).back().from));
    if (starts.size() == 1 && irq_rise != starts[0] + 2)
      env.model().error("irq from INT_STATUS[4] rose at cycle %lld, expected %lld (slot start %lld at which FLUSH_BUSY[%d] fell, plus 2)",
                        static_cast<long long>(irq_rise), static_cast<long long>(starts[0] + 2),
                        static_cast<long long>(starts[0]), victim);
    std::printf("RESULT %s cancelled enable: FLUSH_BUSY high at %lld, low at %lld, irq at %lld\n",
                env.test_name.c_str(), static_cast<long long>(last_high), static_cast<long long>(first_low),
                static_cast<long long>(irq_rise));
  }
  env.wait_flush_done(flush_limit());

  // no second flush and no second INT_STATUS[4]
  ApbResult cleared = env.access(true, reg::kIntStatus, reg::kIntFlushDone);
  if (cleared.error) env.model().error("write to INT_STATUS returned pslverr");
  irq_before = false;
  irq_rises = 0;
  size_t after_clear = busy_reads.size();
  int64_t watch_until = cleared.done_cycle + 6 * kSlot;
  bool irq_after_clear = false;
  while (env.cycle() <= watch_until) {
    read_busy();
    irq_after_clear |= irq_rises > 0;
  }
  env.poll_flush = true;
  int high_after = 0;
  for (size_t index = after_clear; index < busy_reads.size(); ++index) high_after += busy_reads[index].busy;
  if (high_after)
    env.model().error("FLUSH_BUSY[%d] read high %d times in the %d slots after the flush with the cancelled enable",
                      victim, high_after, 6);
  if (irq_after_clear || env.top().irq)
    env.model().error("irq rose again after INT_STATUS[4] was cleared, so a second flush ended");
  uint32_t status = env.read(reg::kIntStatus);
  if (status & reg::kIntFlushDone)
    env.model().error("INT_STATUS reads 0x%02x in the 6 slots after INT_STATUS[4] was cleared", status);
  if (env.read(reg::kStatus) & reg::kStatusFlushRunning)
    env.model().error("STATUS shows a flush running after the flush with the cancelled enable");
  if (env.read(reg::kOutActive) & bit(victim))
    env.model().error("OUT_ACTIVE[%d] high after a disable that followed the held enable", victim);
  change_outputs(env, 0, bit(victim));
  env.run(10 * kSlot);
  env.per_slot = nullptr;
  return finish_checked(env, false, 0, 0, reg::kIntFlushDone);
}

// a fenced input holds cells for the output that is flushed

int scenario_flush_fenced(Env& env, Options& options) {
  int cells = options.integer("cells", 12);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int fenced = 1;
  const int victim = 2;
  const int running = 0;
  env.write(reg::kIntEnable, reg::kIntUncorrectable | reg::kIntFlushDone);
  env.tx(victim).ready_probability = 0;
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < kPorts; ++input) env.send(input, unicast(victim, index % 4));
  wait_received(env, static_cast<int64_t>(cells) * 2 * kSlot + 20000);
  env.run(10 * kSlot);

  // the corrupted count belongs to a fanout-2 cell that is served in two slots
  const int group = 4;
  fill_egress(env, 0, running, kPorts - 1, group, 5);
  env.inject_error(fenced, reg::kMemRefCount, true);
  send_split(env, fenced, running, kPorts - 1, group, 3);
  env.run_until([&] { return env.read(reg::kFenced) & bit(fenced); }, 400 * kSlot, "FENCED to name the input");
  if (env.read(reg::kFenced) & bit(fenced)) env.model().fence_seen(fenced, env.cycle());
  uint32_t fenced_mask = env.read(reg::kFenced);
  if (fenced_mask != bit(fenced)) env.model().error("FENCED reads 0x%x, expected 0x%llx", fenced_mask, static_cast<unsigned long long>(bit(fenced)));
  uint32_t first = env.read(reg::kEccFirst);
  if (!(first & reg::kEccFirstValid) || reg::ecc_first_memory(first) != reg::kMemRefCount ||
      reg::ecc_first_input(first) != fenced || reg::ecc_first_address(first) >= kBufferCells)
    env.model().error("ECC_FIRST reads 0x%08x, expected valid, memory %d, input %d, address below %d", first,
                      reg::kMemRefCount, fenced, kBufferCells);
  env.run(2);
  if (!env.top().irq) env.model().error("irq low with INT_STATUS[0] enabled after the uncorrectable error");

  uint32_t held = buf_used(env, fenced);
  for (int index = 0; index < 8; ++index) env.send(fenced, unicast(running, index % kClasses));
  wait_received(env, 200 * kSlot);
  env.run(10 * kSlot);
  if (buf_used(env, fenced) != held)
    env.model().error("BUF_USED[%d] moved from %u to %u while the input was fenced", fenced, held, buf_used(env, fenced));

  change_outputs(env, bit(victim), 0);
  env.wait_flush_done(flush_limit());
  uint64_t sent_before = env.model().departures_from(fenced, victim);
  env.tx(victim).ready_probability = 1;
  change_outputs(env, 0, bit(victim));
  std::vector<uint64_t> later;
  for (int input = 0; input < kPorts; ++input)
    if (input != fenced) later.push_back(env.send(input, unicast(victim, 2)));
  env.drain(drain_limit());
  for (uint64_t tag : later) expect_departed(env, tag, bit(victim), "cell sent after the return to service");
  if (env.model().departures_from(fenced, victim) != sent_before)
    env.model().error("the fenced input's queue for output %d was served after the output returned", victim);
  if (buf_used(env, fenced) != held)
    env.model().error("BUF_USED[%d] moved from %u to %u during the flush of a fenced input", fenced, held,
                      buf_used(env, fenced));
  env.check_counters();
  uint32_t must = reg::kIntUncorrectable | reg::kIntFlushDone;
  env.check_int_status(must, 0);

  // recovery is by reset
  env.reset(4);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  env.expect_read(reg::kEccFirst, 0, "ECC_FIRST after reset");
  uint64_t recovered = env.send(fenced, unicast(victim, 0));
  env.drain(drain_limit());
  expect_departed(env, recovered, bit(victim), "cell of the input after reset");
  return finish_checked(env, false);
}

// the disable lands with one output stalled mid-cell and another holding its first beat for ever

int scenario_flush_tx_stalled(Env& env, Options& options) {
  int cells = options.integer("cells", 30);
  int hold_slots = options.integer("hold_slots", 100);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int middle = 1;
  const int first = 2;
  env.tx(first).ready_probability = 0;
  for (int index = 0; index < cells; ++index)
    for (int input = 0; input < kPorts; ++input) {
      env.send(input, unicast(middle, index % kClasses));
      env.send(input, unicast(first, index % kClasses));
    }
  env.run_until([&] { return env.tx(middle).cells >= 4 && env.tx(middle).beat == kBeats / 2; }, 400 * kSlot,
                "a cell half sent");
  env.tx(middle).ready_probability = 0;
  env.run(3);
  if (!get_bit(env.top().tx_tvalid, first)) env.model().error("output %d presents no cell before the disable", first);

  change_outputs(env, bit(middle) | bit(first), 0);
  expect_flush_started(env, bit(middle) | bit(first));
  env.wait_flush_done(flush_limit());
  for (int output : {middle, first})
    if (!get_bit(env.top().tx_tvalid, output))
      env.model().error("tx_tvalid[%d] fell during the flush with a cell presented", output);

  // still stalled: the enable returns the outputs at once, and new cells queue behind the presented one
  change_outputs(env, 0, bit(middle) | bit(first));
  wait_received(env, static_cast<int64_t>(cells) * 4 * kSlot + 40000);
  std::vector<uint64_t> later;
  for (int input = 0; input < kPorts; ++input) {
    later.push_back(env.send(input, unicast(middle, 6)));
    later.push_back(env.send(input, unicast(first, 6)));
  }
  env.run(static_cast<int64_t>(hold_slots) * kSlot);
  uint64_t middle_cells = env.tx(middle).cells;
  uint64_t first_cells = env.tx(first).cells;
  env.tx(middle).ready_probability = 1;
  env.tx(first).ready_probability = 1;
  env.drain(drain_limit());
  for (uint64_t tag : later) expect_departed(env, tag, bit(env.model().record(tag).header.dest), "cell after the return");
  std::printf("RESULT %s cells sent before the stall: output %d %llu, output %d %llu\n", env.test_name.c_str(), middle,
              static_cast<unsigned long long>(middle_cells), first, static_cast<unsigned long long>(first_cells));
  return finish_checked(env, false);
}

// outputs disabled at every phase of the slot while cells for them end back to back

int scenario_flush_mask_enqueue(Env& env, Options& options) {
  int rounds = options.integer("rounds", 8);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 1;
  const int other = kPorts - 1;
  const int group = 3;
  env.write_group(group, bit(victim) | bit(other));
  env.set_rx_gap(0.0);
  env.per_slot = [&] {
    for (int input = 0; input < kPorts; ++input)
      if (env.rx(input).queue.size() < 2)
        env.send(input, input % 2 ? multicast(group, input % kClasses) : unicast(victim, input % kClasses));
  };
  for (int round = 0; round < rounds; ++round) {
    env.run(20 * kSlot + round);
    change_outputs(env, bit(victim), 0);
    env.wait_flush_done(flush_limit());
    for (int check = 0; check < 6; ++check) {
      env.run(3 * kSlot);
      uint32_t busy = env.read(reg::kFlushBusy);
      if (busy & bit(victim)) env.model().error("FLUSH_BUSY[%d] rose again after the flush was done", victim);
    }
    change_outputs(env, 0, bit(victim));
  }
  env.per_slot = nullptr;
  return finish_checked(env, false);
}

// applies written in every phase of a slot, and cells ending in every cycle of the slots ahead of a disable and an enable

int scenario_flush_enqueue_edge(Env& env, Options& options) {
  int slots_before = options.integer("slots_before", 4);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int input = 0;
  const int victim = kPorts - 1;
  env.set_rx_gap(0.0);

  // the copy of an apply written in each phase of a slot waits for the next slot start
  std::string pending;
  for (int phase = 0; phase < kSlot; ++phase) {
    env.run_until([&] { return (env.cycle() + 2 - env.slot_origin()) % kSlot == phase; }, 2 * kSlot, "the write phase");
    ApbResult write = env.access(true, reg::kCtrl, reg::kCtrlApply);
    env.model().apply(env.shadow(), write.done_cycle);
    int64_t copy_at = env.model().next_slot_start(write.done_cycle + 1);
    ApbResult read = env.access(false, reg::kCtrl, 0);
    bool seen = read.data & reg::kCtrlApply;
    pending += seen ? '1' : '0';
    // a read in the cycle of the copy still sees it pending
    if (seen != (read.done_cycle <= copy_at))
      env.model().error("CTRL.APPLY written in cycle %lld (phase %lld) reads %d in cycle %lld, the copy is due at slot "
                        "start %lld",
                        static_cast<long long>(write.done_cycle),
                        static_cast<long long>((write.done_cycle - env.slot_origin()) % kSlot), seen,
                        static_cast<long long>(read.done_cycle), static_cast<long long>(copy_at));
    env.run(2 * kSlot);
  }
  std::printf("RESULT %s CTRL.APPLY read 3 cycles after the write, by write phase: %s\n", env.test_name.c_str(),
              pending.c_str());

  // a cell whose last beat lands distance cycles ahead of the slot start that an apply takes
  struct Edge {
    uint64_t tag = 0;
    int64_t last = 0;
    int64_t apply_at = 0;
    int slots = 0;
    int phase = 0;
  };
  auto timed_apply = [&](uint64_t enable, int distance, int cls) {
    Edge edge;
    env.set_out_enable(enable);
    int64_t apply_at = env.model().next_slot_start(env.cycle() + static_cast<int64_t>(slots_before + 4) * kSlot);
    env.run(apply_at - distance - (kSlot - 1) - env.cycle());
    edge.tag = env.send(input, unicast(victim, cls));
    env.run(apply_at - kSlot + 1 - env.cycle());
    ApbResult write = env.access(true, reg::kCtrl, reg::kCtrlApply);
    if (write.error) env.model().error("CTRL write returned pslverr");
    env.model().apply(env.shadow(), write.done_cycle);
    env.run(apply_at + 1 - env.cycle());
    edge.last = env.model().record(edge.tag).last_cycle;
    edge.apply_at = apply_at;
    if (edge.last != apply_at - distance || env.model().next_slot_start(write.done_cycle + 1) != apply_at)
      env.model().error("cell %d cycles ahead of the apply missed its timing: last beat at cycle %lld, CTRL write done "
                        "at cycle %lld, slot start %lld",
                        distance, static_cast<long long>(edge.last), static_cast<long long>(write.done_cycle),
                        static_cast<long long>(apply_at));
    edge.slots = static_cast<int>((apply_at - env.slot_origin()) / kSlot - (edge.last - env.slot_origin()) / kSlot);
    edge.phase = static_cast<int>((edge.last - env.slot_origin()) % kSlot);
    env.run_until([&] { return !(env.read(reg::kCtrl) & reg::kCtrlApply); }, 4 * kSlot + 64, "CTRL.APPLY to clear");
    return edge;
  };

  // queued in the first slot that starts at least kEnqueueDelay cycles after the last beat
  auto judge = [&](const Edge& edge, int cls, uint64_t accepted_before, uint64_t dropped_before, bool disable,
                   std::vector<std::string>& rows) {
    uint64_t accepted = env.read_counter(reg::kSetAccepted, input, cls) - accepted_before;
    uint64_t dropped = env.read_counter(reg::kSetDropped, input, cls) - dropped_before;
    const char* what = disable ? "disable" : "enable";
    if (accepted + dropped != 1) {
      env.model().error("cell %llu ending ahead of the %s counted %llu accepted and %llu dropped",
                        static_cast<unsigned long long>(edge.tag), what, static_cast<unsigned long long>(accepted),
                        static_cast<unsigned long long>(dropped));
      return;
    }
    bool queued = accepted == 1;
    rows[edge.slots][edge.phase] = queued ? 'q' : 'm';
    int64_t due = edge.last + kEnqueueDelay - env.slot_origin();
    int64_t enqueue_at = env.slot_origin() + (due + kSlot - 1) / kSlot * kSlot;
    bool expected = (enqueue_at < edge.apply_at) == disable;
    if (queued != expected)
      env.model().error("cell with its last beat in phase %d of the slot %d slots before the %s (cycle %lld) was %s, "
                        "expected %s",
                        edge.phase, edge.slots, what, static_cast<long long>(edge.last), queued ? "queued" : "masked",
                        expected ? "queued" : "masked");
  };

  const int disable_class = 3;
  const int enable_class = 4;
  std::vector<std::string> disable_rows(slots_before + 1, std::string(kSlot, '.'));
  std::vector<std::string> enable_rows(slots_before + 1, std::string(kSlot, '.'));
  for (int distance = 1; distance <= slots_before * kSlot; ++distance) {
    uint64_t disable_accepted = env.read_counter(reg::kSetAccepted, input, disable_class);
    uint64_t disable_dropped = env.read_counter(reg::kSetDropped, input, disable_class);
    uint64_t enable_accepted = env.read_counter(reg::kSetAccepted, input, enable_class);
    uint64_t enable_dropped = env.read_counter(reg::kSetDropped, input, enable_class);
    Edge down = timed_apply(kPortMask & ~bit(victim), distance, disable_class);
    env.wait_flush_done(flush_limit());
    Edge up = timed_apply(kPortMask, distance, enable_class);
    env.run(16 * kSlot + 4);
    judge(down, disable_class, disable_accepted, disable_dropped, true, disable_rows);
    judge(up, enable_class, enable_accepted, enable_dropped, false, enable_rows);
  }
  std::string table;
  for (int slots = 1; slots <= slots_before; ++slots)
    table += " " + std::to_string(slots) + ":" + disable_rows[slots] + "/" + enable_rows[slots];
  std::printf("RESULT %s last-beat phases by slots before the disable/enable (q queued, m masked):%s\n",
              env.test_name.c_str(), table.c_str());
  return finish_checked(env, false);
}

// outputs taken down and up at random under mixed ON-OFF traffic

int scenario_flush_random(Env& env, Options& options) {
  TrafficSpec spec;
  spec.read(options);
  int rounds = options.integer("rounds", 12);
  int period = options.integer("period", 150);
  double ready = options.number("ready", 0.9);
  if (!options.all_used()) return 1;

  wait_sweep(env);
  Traffic traffic(env, spec);
  if (spec.multicast > 0) traffic.configure_groups();
  env.set_rx_gap(0.05);
  env.set_tx_ready(ready);
  env.per_slot = [&] { traffic.slot(); };
  int flushes = 0;
  for (int round = 0; round < rounds; ++round) {
    env.run(static_cast<int64_t>(env.random().range(period / 2, period)) * kSlot);
    uint64_t down = 0;
    for (int output = 0; output < kPorts; ++output)
      if (env.random().chance(0.3)) down |= bit(output);
    uint64_t enable = kPortMask & ~down;
    flushes += __builtin_popcountll(env.shadow().out_enable & down);
    env.set_out_enable(enable);
    env.apply_config();
  }
  env.run(static_cast<int64_t>(period) * kSlot);
  change_outputs(env, 0, kPortMask);
  std::printf("RESULT %s flushes %d offered %llu\n", env.test_name.c_str(), flushes,
              static_cast<unsigned long long>(traffic.offered()));
  return finish_checked(env, false);
}

}  // namespace mv
