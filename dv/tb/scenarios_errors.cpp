#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <string>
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

struct ReleaseTrial {
  CellKind kind = CellKind::Keep;
  int beats = kBeats;
  int fault_beat = -1;
  std::string place;
  // next first beat, counted from the first beat of the malformed cell
  int64_t next = 0;
  bool read_before = false;
};

// a counter of class 0 at one input and the range the model gives it
struct ClassCount {
  const char* name;
  int set;
  CounterRange range;
};

bool parse_kind(const std::string& name, CellKind& kind) {
  if (name == "keep") kind = CellKind::Keep;
  else if (name == "user") kind = CellKind::User;
  else if (name == "early") kind = CellKind::EarlyEnd;
  else if (name == "late") kind = CellKind::LateEnd;
  else return false;
  return true;
}

std::vector<std::string> split_list(const std::string& text) {
  std::vector<std::string> items;
  size_t start = 0;
  while (start <= text.size()) {
    size_t end = text.find(',', start);
    if (end == std::string::npos) end = text.size();
    if (end > start) items.push_back(text.substr(start, end - start));
    start = end + 1;
  }
  return items;
}

// a place is a cycle count after the last beat (5, or a range 5-21), before (one cycle ahead of the first first beat
// decided without the cell) or bound (that first beat)
bool expand_places(const std::vector<std::string>& items, std::vector<std::string>& places) {
  for (const std::string& item : items) {
    size_t dash = item.find('-');
    if (item == "before" || item == "bound") {
      places.push_back(item);
    } else if (dash != std::string::npos) {
      int low = std::atoi(item.substr(0, dash).c_str());
      int high = std::atoi(item.substr(dash + 1).c_str());
      if (low < 1 || high < low) return false;
      for (int offset = low; offset <= high; ++offset) places.push_back(std::to_string(offset));
    } else {
      if (std::atoi(item.c_str()) < 1) return false;
      places.push_back(item);
    }
  }
  return !places.empty();
}

int64_t place_next(const std::string& place, int beats) {
  int64_t last = beats - 1;
  if (place == "before") return malformed_free_decided(0, last) - 1;
  if (place == "bound") return malformed_free_decided(0, last);
  return last + std::atoi(place.c_str());
}

// the port takes a first beat S cycles after the one before, and a cell after the last beat of the one before
bool place_fits(const std::string& place, int beats) {
  int64_t next = place_next(place, beats);
  return next >= kSlot && next > beats - 1;
}

// a read whose penable rises in the given cycle
uint32_t read_in(Env& env, uint32_t address, int64_t penable) {
  while (env.access_busy()) env.step();
  if (env.cycle() > penable - 1) {
    env.model().error("a read of 0x%03x can no longer have penable in cycle %lld", address,
                      static_cast<long long>(penable));
    return 0xFFFFFFFF;
  }
  env.run(penable - 1 - env.cycle());
  env.start_access(false, address, 0);
  while (env.access_busy()) env.step();
  return env.last_access().data;
}

}  // namespace

// An admitted cell found malformed, followed by a good cell of the same class, with the shared pool empty and every
// egress buffer full, so the buffer cell of the malformed cell is the only one that can be freed

int scenario_malformed_release(Env& env, Options& options) {
  std::string kind_names = options.text("kinds", "keep,user,early,late");
  std::string place_names = options.text("places", "5,before,bound");
  // every early end that fits a place, or one per place in turn
  std::string lengths = options.text("lengths", "all");
  if (!options.all_used()) return 1;

  std::vector<CellKind> kinds;
  for (const std::string& name : split_list(kind_names)) {
    CellKind kind;
    if (!parse_kind(name, kind)) {
      env.model().error("unknown malformed kind %s", name.c_str());
      return env.finish(false);
    }
    kinds.push_back(kind);
  }
  std::vector<std::string> places;
  if (kinds.empty() || !expand_places(split_list(place_names), places) || (lengths != "all" && lengths != "rotate")) {
    env.model().error("no trial in kinds=%s places=%s lengths=%s", kind_names.c_str(), place_names.c_str(),
                      lengths.c_str());
    return env.finish(false);
  }

  // trials
  std::vector<ReleaseTrial> trials;
  for (CellKind kind : kinds) {
    int turn = 0;
    for (const std::string& place : places) {
      std::vector<int> fitting;
      if (kind == CellKind::EarlyEnd) {
        for (int beats = 1; beats < kBeats; ++beats)
          if (place_fits(place, beats)) fitting.push_back(beats);
        if (lengths == "rotate" && !fitting.empty()) fitting = {fitting[turn % fitting.size()]};
      } else {
        int beats = kind == CellKind::LateEnd ? kBeats + 1 + turn % 3 : kBeats;
        if (place_fits(place, beats)) fitting.push_back(beats);
      }
      if (fitting.empty())
        env.model().error("no %s cell lets the next first beat come at place %s", kind_name(kind), place.c_str());
      for (int beats : fitting) {
        ReleaseTrial trial;
        trial.kind = kind;
        trial.beats = beats;
        trial.fault_beat = turn % kBeats;
        trial.place = place;
        trial.next = place_next(place, beats);
        trial.read_before = turn % 2 == 1;
        trials.push_back(trial);
        ++turn;
      }
    }
  }

  // A good cell admitted here stays in the buffer, and the model cannot prove that it has not left for an egress
  // buffer. Trials whose good cell the rules drop therefore run first, while no input holds a good cell.
  std::stable_sort(trials.begin(), trials.end(), [](const ReleaseTrial& left, const ReleaseTrial& right) {
    bool left_drop = left.next < malformed_free_decided(0, left.beats - 1);
    bool right_drop = right.next < malformed_free_decided(0, right.beats - 1);
    return left_drop && !right_drop;
  });

  // every egress buffer full, E cells of classes 2 to 7 from every input, so that no input holds a cell
  wait_sweep(env);
  env.set_rx_gap(0.0);
  env.set_tx_ready(0.0);
  for (int round = 0; round < kEgressCells; ++round)
    for (int input = 0; input < kPorts; ++input) env.send(input, unicast((round + input) % kPorts, 2 + round % 6));
  env.run_until(
      [&] {
        for (int output = 0; output < kPorts; ++output)
          if (env.model().egress_cells(output) < static_cast<size_t>(kEgressCells)) return false;
        return true;
      },
      static_cast<int64_t>(kEgressCells + 8) * kPorts * kSlot, "every egress buffer to fill");
  env.on_crossbar_first = [&](int output, const uint8_t* head, int64_t cycle) {
    env.model().error("cell %llu crossed to output %d in cycle %lld with every egress buffer full",
                      static_cast<unsigned long long>(payload_tag(head)), output, static_cast<long long>(cycle));
  };

  // an empty shared pool and one reserved cell of class 0
  int reserved = 1;
  env.set_reserved_min(0, reserved);
  env.set_reserved_min(1, 0xFFF);
  env.apply_config();
  env.run(kSlot);

  // Trials take the inputs in turn, so that a wrong decision at one input leaves the trials at the others exact.
  std::vector<std::vector<uint64_t>> admitted(kPorts);
  std::vector<std::vector<uint64_t>> dropped(kPorts);
  int failures = 0;
  for (size_t index = 0; index < trials.size(); ++index) {
    const ReleaseTrial& trial = trials[index];
    int input = static_cast<int>(index % kPorts);
    int held = static_cast<int>(admitted[input].size());

    // one reserved cell above the good cells held
    if (reserved != held + 1) {
      reserved = held + 1;
      env.set_reserved_min(0, reserved);
      env.apply_config();
      env.run(kSlot);
    }
    env.run_until(
        [&] {
          for (uint64_t tag : dropped[input])
            if (env.model().record(tag).counted) return false;
          return true;
        },
        8 * kSlot, "the model to free the dropped cells of the input");
    int errors_before = env.model().errors();

    // the counters hold the decisions of the earlier trials at the input, each many slots old
    std::string counted;
    if (!admitted[input].empty() || !dropped[input].empty()) {
      CounterExpectation expected = env.model().counters();
      const ClassCount counts[] = {{"accepted", reg::kSetAccepted, expected.accepted[input][0]},
                                   {"dropped", reg::kSetDropped, expected.dropped[input][0]}};
      for (const ClassCount& count : counts) {
        uint64_t value = env.read_counter(count.set, input, 0);
        counted += std::string(" ") + count.name + "=" + std::to_string(value);
        if (value < count.range.low || value > count.range.high)
          env.model().error("counter %s of input %d class 0 reads %llu before trial %zu, expected %llu to %llu",
                            count.name, input, static_cast<unsigned long long>(value), index,
                            static_cast<unsigned long long>(count.range.low),
                            static_cast<unsigned long long>(count.range.high));
      }
    }
    uint32_t before = buf_used(env, input);
    if (before != static_cast<uint32_t>(held))
      env.model().error("BUF_USED[%d] reads %u before the trial, expected the %d good cells held", input, before, held);

    // malformed cell, then the good cell after its hold
    int output = static_cast<int>((index / kPorts) % kPorts);
    Frame bad = env.make_frame(input, unicast(output, 0), trial.kind);
    if (trial.kind == CellKind::Keep) bad.bad_keep_beat = trial.fault_beat;
    if (trial.kind == CellKind::User) bad.user_beat = trial.fault_beat;
    bad.beats = trial.beats;
    if (bad.bytes.size() < static_cast<size_t>(trial.beats) * kBeatBytes)
      bad.bytes.resize(static_cast<size_t>(trial.beats) * kBeatBytes, 0x5A);
    Frame good = env.make_frame(input, unicast(output, 0), CellKind::Good);
    good.delay.assign(1, static_cast<int>(trial.next - trial.beats));
    uint64_t bad_tag = bad.tag;
    uint64_t good_tag = good.tag;
    int64_t first = env.cycle();
    int64_t last = first + trial.beats - 1;
    int64_t next = first + trial.next;
    int64_t shown = malformed_free_shown(first, last);
    int64_t decided = malformed_free_decided(first, last);
    env.push_frame(input, std::move(bad));
    env.push_frame(input, std::move(good));

    // BUF_USED from the model's decisions, counting a cell from the third cycle after its first beat and the
    // malformed cell up to its release
    const CellRecord& bad_cell = env.model().record(bad_tag);
    const CellRecord& good_cell = env.model().record(good_tag);
    auto expected_used = [&](int64_t cycle) {
      int count = held;
      if (bad_cell.must_admit && cycle >= first + 3 && cycle < shown) ++count;
      if (good_cell.must_admit && good_cell.first_cycle >= 0 && cycle >= good_cell.first_cycle + 3) ++count;
      return count;
    };
    int64_t release_read = trial.read_before ? shown - 1 : shown;
    std::vector<int64_t> reads;
    if (first + 6 <= release_read) reads.push_back(first + 3);
    reads.push_back(release_read);
    reads.push_back(std::max(next + 3, release_read + 3));
    std::string seen;
    for (int64_t cycle : reads) {
      uint32_t used = read_in(env, reg::kBufUsed + 4 * input, cycle) & 0xFFFF;
      int expected = expected_used(cycle);
      seen += " " + std::to_string(used) + "@" + (cycle < last ? "a+" + std::to_string(cycle - first)
                                                              : "t+" + std::to_string(cycle - last));
      if (used != static_cast<uint32_t>(expected))
        env.model().error("input %d, %s cell of %d beats, next first beat at t + %lld: BUF_USED read with penable at "
                          "a + %lld (t + %lld) returned %u, expected %d",
                          input, kind_name(trial.kind), trial.beats, static_cast<long long>(next - last),
                          static_cast<long long>(cycle - first), static_cast<long long>(cycle - last), used, expected);
    }

    // the beats where they were planned, and a decision from the model that follows the rule
    if (bad_cell.first_cycle != first || bad_cell.last_cycle != last || good_cell.first_cycle != next)
      env.model().error("%s trial: beats at %lld, %lld and %lld instead of %lld, %lld and %lld", kind_name(trial.kind),
                        static_cast<long long>(bad_cell.first_cycle), static_cast<long long>(bad_cell.last_cycle),
                        static_cast<long long>(good_cell.first_cycle), static_cast<long long>(first),
                        static_cast<long long>(last), static_cast<long long>(next));
    if (!bad_cell.must_admit)
      env.model().error("the %s cell with %d good cells held and RESERVED_MIN[0] %d is not admitted for certain",
                        kind_name(trial.kind), held, reserved);
    bool admit = next >= decided;
    if (admit ? !good_cell.must_admit : !good_cell.must_drop)
      env.model().error("the good cell at t + %lld is not %s for certain", static_cast<long long>(next - last),
                        admit ? "admitted" : "dropped");
    (good_cell.must_admit ? admitted : dropped)[input].push_back(good_tag);
    bool failed = env.model().errors() != errors_before;
    failures += failed;
    std::printf("RESULT %s input %d %s beats=%d fault=%d place=%s next=t+%lld (a+%lld) release=t+%lld "
                "decided=t+%lld good=%s BUF_USED%s, counters before%s%s\n",
                env.test_name.c_str(), input, kind_name(trial.kind), trial.beats,
                trial.kind == CellKind::Keep || trial.kind == CellKind::User ? trial.fault_beat : -1,
                trial.place.c_str(), static_cast<long long>(next - last), static_cast<long long>(next - first),
                static_cast<long long>(shown - last), static_cast<long long>(decided - last),
                good_cell.must_admit ? "admit" : "drop", seen.c_str(), counted.empty() ? " none" : counted.c_str(),
                failed ? " FAILED" : "");
  }
  env.on_crossbar_first = nullptr;

  // the good cells leave once the ports take beats
  env.set_tx_ready(1.0);
  int64_t limit = static_cast<int64_t>(kEgressCells + 8 + trials.size() + 4 * kEngines) * 2 * kSlot;
  env.run_until([&] { return env.model().open_cells() == 0; }, limit, "every admitted good cell to leave");
  if (env.model().open_cells() == 0) env.drain(drain_limit());
  else env.model().print_open(10);
  size_t admissions = 0;
  for (const std::vector<uint64_t>& tags : admitted)
    for (uint64_t tag : tags) {
      ++admissions;
      if (env.model().record(tag).departed == 0)
        env.model().error("good cell %llu admitted after a malformed cell never left",
                          static_cast<unsigned long long>(tag));
    }

  // counters of class 0 and malformed counters of every input
  CounterExpectation expected = env.model().counters();
  for (int input = 0; input < kPorts && input < static_cast<int>(trials.size()); ++input) {
    const ClassCount counts[] = {{"accepted", reg::kSetAccepted, expected.accepted[input][0]},
                                 {"dropped", reg::kSetDropped, expected.dropped[input][0]},
                                 {"malformed", reg::kSetMalformed, expected.malformed[input]}};
    std::string line;
    for (const ClassCount& count : counts) {
      uint64_t value = env.read_counter(count.set, input, 0);
      line += std::string(" ") + count.name + "=" + std::to_string(value);
      if (value < count.range.low || value > count.range.high)
        env.model().error("counter %s of input %d class 0 reads %llu, expected %llu to %llu", count.name, input,
                          static_cast<unsigned long long>(value), static_cast<unsigned long long>(count.range.low),
                          static_cast<unsigned long long>(count.range.high));
    }
    std::printf("RESULT %s input %d counters%s\n", env.test_name.c_str(), input, line.c_str());
  }
  std::printf("RESULT %s trials=%zu admitted=%zu failed=%d\n", env.test_name.c_str(), trials.size(), admissions,
              failures);
  env.check_buffers_free();
  return env.finish(false);
}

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
