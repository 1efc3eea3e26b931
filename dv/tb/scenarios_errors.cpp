#include <cstdio>
#include <utility>
#include <vector>

#include "Vmv_switch.h"
#include "ports.h"
#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"

namespace mv {

namespace {

uint32_t ecc_first_value(int memory, int input, int address) {
  return reg::kEccFirstValid | static_cast<uint32_t>(memory) << 28 | static_cast<uint32_t>(input) << 20 |
         static_cast<uint32_t>(address);
}

// cells sent back to back on one input, then served and freed in order
void stream(Env& env, int input, int output, int cls, int cells) {
  for (int index = 0; index < cells; ++index) env.send(input, unicast(output, cls));
  wait_received(env, static_cast<int64_t>(cells + 64) * 2 * kSlot);
  env.drain(drain_limit());
}

// a cell whose first beat is accepted in the given cycle
uint64_t send_at(Env& env, int input, const Header& header, int64_t cycle) {
  if (env.cycle() > cycle)
    env.model().error("a cell of input %d can no longer start in cycle %lld", input, static_cast<long long>(cycle));
  env.run(cycle - env.cycle());
  uint64_t tag = env.send(input, header);
  env.step();
  if (env.model().record(tag).first_cycle != cycle)
    env.model().error("the cell of input %d started in cycle %lld instead of %lld", input,
                      static_cast<long long>(env.model().record(tag).first_cycle), static_cast<long long>(cycle));
  return tag;
}

// a slot start far enough ahead whose slot number is a multiple of the period
int64_t aligned_slot(Env& env, int64_t period) {
  int64_t slot = env.slot() + 2;
  slot += (period - slot % period) % period;
  return env.slot_origin() + slot * kSlot;
}

int64_t irq_rise(Env& env, int64_t limit, const char* what) {
  env.run_until([&] { return env.top().irq != 0; }, limit, what);
  return env.top().irq ? env.cycle() : -1;
}

// reads with penable in the given cycles, while the first cycle of irq high is noted
struct Watch {
  int64_t rise = -1;
  std::vector<uint32_t> data;
};

Watch read_watching_irq(Env& env, const std::vector<std::pair<uint32_t, int64_t>>& reads, int64_t limit,
                        const char* what) {
  Watch watch;
  size_t next = 0;
  int64_t start = env.cycle();
  while (next < reads.size() || env.access_busy() || watch.rise < 0) {
    if (watch.rise < 0 && env.top().irq) watch.rise = env.cycle();
    if (!env.access_busy() && watch.data.size() < next) watch.data.push_back(env.last_access().data);
    if (next < reads.size() && !env.access_busy() && env.cycle() == reads[next].second - 1) {
      env.start_access(false, reads[next].first, 0);
      ++next;
    } else if (next < reads.size() && !env.access_busy() && env.cycle() > reads[next].second - 1) {
      env.model().error("a read of 0x%03x can no longer have penable in cycle %lld", reads[next].first,
                        static_cast<long long>(reads[next].second));
      watch.data.push_back(0);
      ++next;
      continue;
    }
    if (env.cycle() - start > limit) {
      env.model().error("timed out after %lld cycles waiting for %s", static_cast<long long>(limit), what);
      break;
    }
    env.step();
  }
  while (watch.data.size() < reads.size()) watch.data.push_back(env.last_access().data);
  return watch;
}

}  // namespace

// errors in a free-list word and a reference count found at one input in one cycle, in three pairings of
// single-bit and double-bit errors

int scenario_ecc_same_cycle(Env& env, Options& options) {
  int attempts = options.integer("attempts", 3);
  if (!options.all_used()) return 1;

  const int victim = 1;
  const int stream_output = 2;
  const int count_output = 3;
  const int closed_output = kPorts - 1;
  const int count_class = 4;
  const int64_t period = static_cast<int64_t>(kEngines) * kPorts;
  const uint32_t memory_bits = reg::kIntCorrected | reg::kIntUncorrectable;

  struct Pairing {
    bool free_double;
    bool count_double;
    const char* name;
  };
  const Pairing pairings[] = {
      {false, true, "single-bit free list, double-bit count"},
      {true, false, "double-bit free list, single-bit count"},
      {true, true, "double-bit free list, double-bit count"},
  };

  int64_t lag = -1;
  // first beat of the count cell's copy on tx_tvalid, from its first beat, where the count's read was seen
  int64_t present_lag = -1;
  bool fresh = true;

  for (const Pairing& pairing : pairings) {
    bool exercised = false;
    for (int attempt = 0; attempt < attempts && !exercised; ++attempt) {
      if (!fresh) env.reset(3);
      fresh = false;
      wait_sweep(env);
      env.set_rx_gap(0.0);
      change_outputs(env, bit(closed_output), 0);
      env.wait_flush_done(flush_limit());

      // the first cell freed writes the flipped free-list word, which allocation C reads
      env.inject_error(victim, reg::kMemFreeList, pairing.free_double);
      int64_t corrected = pairing.free_double ? 0 : 1;

      // a single-bit count gives the lag from first beat to the read of the count
      if (lag < 0) {
        env.write(reg::kIntEnable, reg::kIntCorrected);
        env.inject_error(victim, reg::kMemRefCount, false);
        ++corrected;
        int64_t start = aligned_slot(env, period);
        send_at(env, victim, unicast(count_output, count_class), start);
        int64_t rise = irq_rise(env, 200 * kSlot, "irq from the corrected count");
        if (rise < 0) break;
        lag = rise - start;
        env.drain(drain_limit());
        env.write(reg::kIntStatus, reg::kIntCorrected);
        env.write(reg::kIntEnable, 0);
      } else {
        stream(env, victim, stream_output, 0, 1);
      }
      std::printf("RESULT %s %s attempt %d: count read shows at first beat + %lld\n", env.test_name.c_str(),
                  pairing.name, attempt, static_cast<long long>(lag));
      if (lag < kSlot + 4) {
        env.model().error("the count was read %lld cycles after the first beat, too early for a second cell",
                          static_cast<long long>(lag));
        break;
      }

      // allocations 1 to C - 2 take the other pointers
      stream(env, victim, stream_output, 0, kBufferCells - 2);

      // allocation C - 1 takes pointer C - 1 and carries the flipped count, allocation C takes the flipped word.
      // A single-bit count also enables bit 1, so that the rise of irq is the cycle in which the count shows.
      uint32_t enable = pairing.count_double ? reg::kIntUncorrectable : memory_bits;
      env.write(reg::kIntEnable, enable);
      env.inject_error(victim, reg::kMemRefCount, pairing.count_double);
      if (!pairing.count_double) ++corrected;
      int64_t start = aligned_slot(env, period);
      uint64_t count_tag = send_at(env, victim, unicast(count_output, count_class), start);
      int64_t taken = start + lag - 4;
      int64_t early = -1;
      while (env.cycle() < taken && early < 0) {
        if (env.top().irq) early = env.cycle();
        env.step();
      }
      uint32_t before = 0;
      int64_t rise = early;
      if (early < 0) {
        send_at(env, victim, unicast(closed_output, 0), taken);
        Watch watch =
            read_watching_irq(env, {{reg::kIntStatus, taken + 4}}, 200 * kSlot, "irq from the memory errors");
        before = watch.data[0];
        rise = watch.rise;
      }
      std::printf("RESULT %s %s attempt %d: free-list word taken at %lld, INT_STATUS at t + 4 0x%02x, irq at "
                  "t + %lld\n",
                  env.test_name.c_str(), pairing.name, attempt, static_cast<long long>(taken), before,
                  static_cast<long long>(rise - taken));
      if (rise < 0) break;

      // the count shows at t + 4 as bit 1, or at t + 5 as bit 0 beside a single-bit free-list word
      int64_t aim = -1;
      if (!pairing.count_double && rise != taken + 4) {
        aim = rise - start;
      } else if (pairing.count_double && rise != taken + 5) {
        if (pairing.free_double && rise > taken + 5) {
          env.model().error("irq for INT_STATUS[0] rose at t + %lld, expected t + 5 from the free-list word",
                            static_cast<long long>(rise - taken));
          break;
        }
        // the attempt shows the lag of the double-bit count, so the next one aims at it
        aim = rise - 1 - start;
      }
      if (aim >= 0) {
        lag = aim;
        env.withdraw(victim);
        env.drain(drain_limit());
        continue;
      }

      // both errors are recorded
      env.model().fence_seen(victim, env.cycle());
      env.withdraw(victim);
      env.drain(drain_limit());

      // Two double-bit words show at t + 5 together, so irq cannot place the count. Its copy must then be presented
      // in the cycle seen beside the single-bit count, whose read irq did place.
      const CellRecord& count_cell = env.model().record(count_tag);
      int64_t present = count_cell.departures.empty() ? -1 : count_cell.departures[0].present - start;
      std::printf("RESULT %s %s attempt %d: count cell presented at first beat + %lld\n", env.test_name.c_str(),
                  pairing.name, attempt, static_cast<long long>(present));
      if (pairing.free_double && pairing.count_double) {
        if (present < 0 || present_lag < 0) {
          env.model().error("the count cell was presented at first beat + %lld against + %lld with a single-bit "
                            "count, so its read cannot be placed in the cycle of the free-list word",
                            static_cast<long long>(present), static_cast<long long>(present_lag));
          break;
        }
        if (present != present_lag) {
          lag += present_lag - present;
          continue;
        }
      } else if (!pairing.count_double) {
        present_lag = present;
      }
      exercised = true;

      uint32_t expected_before = pairing.free_double && pairing.count_double ? 0 : reg::kIntCorrected;
      if ((before & memory_bits) != expected_before)
        env.model().error("%s: INT_STATUS read with penable at t + 4 returned 0x%02x, expected memory bits 0x%02x",
                          pairing.name, before, expected_before);

      // ECC_FIRST holds only a double-bit error, and the free list goes ahead of the reference counts
      uint32_t first = pairing.free_double ? ecc_first_value(reg::kMemFreeList, victim, 0)
                                           : ecc_first_value(reg::kMemRefCount, victim, kBufferCells - 1);
      env.expect_read(reg::kFenced, static_cast<uint32_t>(bit(victim)), "FENCED");
      env.expect_read(reg::kEccFirst, first, "ECC_FIRST");
      env.expect_read(reg::kEccCorrected, static_cast<uint32_t>(corrected), "ECC_CORRECTED");
      env.check_counters();
      uint32_t status = reg::kIntUncorrectable | reg::kIntFlushDone;
      if (corrected > 0) status |= reg::kIntCorrected;
      env.check_int_status(status, 0);
    }
    if (!exercised)
      env.model().error("%s: the two errors were never found in one cycle, so the pairing was not exercised",
                        pairing.name);
  }

  env.reset(3);
  wait_sweep(env);
  env.expect_read(reg::kFenced, 0, "FENCED after reset");
  env.check_buffers_free();
  return env.finish(false);
}

// a second ERR_INJECT write before the first flip is used leaves one flip with bit 0 of the later write

int scenario_ecc_inject_twice(Env& env, Options& options) {
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int victim = 3;
  const int output = 0;
  env.set_rx_gap(0.0);
  env.write(reg::kIntEnable, reg::kIntCorrected | reg::kIntUncorrectable);

  // double then single: allocation C takes the corrected word, allocation C + 1 the next word freed
  ApbResult first = env.access(true, reg::kErrInject, reg::err_inject(reg::kMemFreeList, victim, true));
  if (first.error) env.model().error("ERR_INJECT write returned pslverr");
  env.inject_error(victim, reg::kMemFreeList, false);
  std::vector<uint64_t> tags;
  for (int index = 0; index < kBufferCells + 2; ++index) tags.push_back(env.send(victim, unicast(output, 1)));
  int64_t rise = irq_rise(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot, "irq from the corrected word");
  int64_t taken = env.model().record(tags[kBufferCells]).first_cycle;
  std::printf("RESULT %s double then single: irq at %lld, allocation C started at %lld\n", env.test_name.c_str(),
              static_cast<long long>(rise), static_cast<long long>(taken));
  if (taken < 0 || rise != taken + 4)
    env.model().error("irq rose at cycle %lld, expected %lld from the word taken by allocation C", static_cast<long long>(rise),
                      static_cast<long long>(taken + 4));
  wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
  env.drain(drain_limit());
  env.expect_read(reg::kFenced, 0, "FENCED after a double-bit ERR_INJECT replaced by a single-bit one");
  env.expect_read(reg::kEccFirst, 0, "ECC_FIRST after a double-bit ERR_INJECT replaced by a single-bit one");
  env.expect_read(reg::kEccCorrected, 1, "ECC_CORRECTED after one flip");
  env.check_int_status(reg::kIntCorrected, 0);
  env.check_counters();
  env.write(reg::kIntStatus, reg::kIntAll);

  // single then double: the flipped word is that of allocation C + 2, read by allocation 2C + 2
  ApbResult second = env.access(true, reg::kErrInject, reg::err_inject(reg::kMemFreeList, victim, false));
  if (second.error) env.model().error("ERR_INJECT write returned pslverr");
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  env.inject_error(victim, reg::kMemFreeList, true);
  size_t batch = tags.size();
  for (int index = 0; index <= kBufferCells; ++index) tags.push_back(env.send(victim, unicast(output, 1)));
  rise = irq_rise(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot, "irq from the uncorrectable word");
  taken = env.model().record(tags[batch + kBufferCells]).first_cycle;
  std::printf("RESULT %s single then double: irq at %lld, allocation 2C + 2 started at %lld\n", env.test_name.c_str(),
              static_cast<long long>(rise), static_cast<long long>(taken));
  if (taken < 0 || rise != taken + 5)
    env.model().error("irq rose at cycle %lld, expected %lld from the word taken by allocation 2C + 2",
                      static_cast<long long>(rise), static_cast<long long>(taken + 5));
  if (rise >= 0) env.model().fence_seen(victim, env.cycle());
  env.withdraw(victim);
  env.drain(drain_limit());
  env.expect_read(reg::kFenced, static_cast<uint32_t>(bit(victim)), "FENCED");
  env.expect_read(reg::kEccFirst, ecc_first_value(reg::kMemFreeList, victim, 2), "ECC_FIRST");
  env.expect_read(reg::kEccCorrected, 1, "ECC_CORRECTED after a single-bit ERR_INJECT replaced by a double-bit one");
  env.check_counters();
  env.check_int_status(reg::kIntUncorrectable, 0);

  env.reset(3);
  wait_sweep(env);
  env.check_buffers_free();
  return env.finish(false);
}

// uncorrectable free-list words found at two inputs in one cycle

int scenario_ecc_first_two(Env& env, Options& options) {
  if (!options.all_used()) return 1;

  wait_sweep(env);
  const int lower = 2;
  const int upper = kPorts - 3;
  // the words flipped are the sixth and the tenth freed at their inputs, so ECC_FIRST shows whose word it holds
  const int lower_freed = 5;
  const int upper_freed = 9;
  env.set_rx_gap(0.0);
  for (int index = 0; index < lower_freed; ++index) env.send(lower, unicast(0, 2));
  for (int index = 0; index < upper_freed; ++index) env.send(upper, unicast(1, 2));
  wait_received(env, 40 * kSlot);
  env.drain(drain_limit());
  env.inject_error(upper, reg::kMemFreeList, true);
  env.inject_error(lower, reg::kMemFreeList, true);

  // both inputs reach the allocation that reads the flipped word, then take it in one cycle
  for (int index = 0; index < kBufferCells; ++index) {
    env.send(lower, unicast(0, 2));
    env.send(upper, unicast(1, 2));
  }
  wait_received(env, static_cast<int64_t>(kBufferCells) * 3 * kSlot);
  env.drain(drain_limit());
  env.write(reg::kIntEnable, reg::kIntUncorrectable);
  env.expect_read(reg::kFenced, 0, "FENCED before the flipped words are read");
  int64_t start = aligned_slot(env, 1);
  env.run(start - env.cycle());
  uint64_t lower_tag = env.send(lower, unicast(0, 3));
  uint64_t upper_tag = env.send(upper, unicast(1, 3));
  Watch watch = read_watching_irq(env, {{reg::kFenced, start + 5}}, 20 * kSlot, "irq from the uncorrectable words");
  uint32_t fenced = watch.data[0];
  int64_t rise = watch.rise;
  int64_t lower_first = env.model().record(lower_tag).first_cycle;
  int64_t upper_first = env.model().record(upper_tag).first_cycle;
  std::printf("RESULT %s words taken at %lld and %lld, FENCED at t + 5 0x%x, irq at t + %lld\n", env.test_name.c_str(),
              static_cast<long long>(lower_first), static_cast<long long>(upper_first), fenced,
              static_cast<long long>(rise - start));
  if (lower_first != start || upper_first != start)
    env.model().error("the cells taking the flipped words started at %lld and %lld, not both at %lld",
                      static_cast<long long>(lower_first), static_cast<long long>(upper_first),
                      static_cast<long long>(start));
  uint32_t both = static_cast<uint32_t>(bit(lower) | bit(upper));
  if (fenced != both) env.model().error("FENCED read with penable at t + 5 returned 0x%x, expected 0x%x", fenced, both);
  if (rise >= 0 && rise != start + 5)
    env.model().error("irq for INT_STATUS[0] rose at t + %lld, expected t + 5", static_cast<long long>(rise - start));
  if (rise >= 0) {
    env.model().fence_seen(lower, env.cycle());
    env.model().fence_seen(upper, env.cycle());
  }
  env.withdraw(lower);
  env.withdraw(upper);
  env.drain(drain_limit());
  env.expect_read(reg::kEccFirst, ecc_first_value(reg::kMemFreeList, lower, lower_freed), "ECC_FIRST");
  env.expect_read(reg::kFenced, both, "FENCED");
  env.check_counters();
  env.check_int_status(reg::kIntUncorrectable, 0);

  env.reset(3);
  wait_sweep(env);
  env.check_buffers_free();
  return env.finish(false);
}

}  // namespace mv
