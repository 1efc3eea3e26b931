#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <map>
#include <string>
#include <vector>

#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"

namespace mv {

namespace {

// CLASS_TIER keeps its reset value, so class c has tier c
constexpr int kLowClass = 0;
constexpr int kBusyClass = 6;
constexpr int kHelperClass = 7;
constexpr uint32_t kFloorMask = 0xFFFF0000u;
constexpr int kFloorShift = 16;
constexpr uint32_t kCeilingMask = 0x1F0u;
constexpr int kCeilingShift = 4;

struct AgedRun {
  int age_limit = 0;
  int bound = 0;
  int busy_input = 0;
  int helper_input = 0;
  int output = 0;
  int helper_cells = 0;
};

// a negative floor or ceiling keeps its RATE_CFG field
bool configure_age(Env& env, int age_limit, int floor, int ceiling) {
  env.write(reg::kAgeLimit, static_cast<uint32_t>(age_limit));
  if (floor >= 0 || ceiling >= 0) {
    uint32_t rate_cfg = env.read(reg::kRateCfg);
    if (floor >= 0) rate_cfg = (rate_cfg & ~kFloorMask) | (static_cast<uint32_t>(floor) << kFloorShift);
    if (ceiling >= 0) rate_cfg = (rate_cfg & ~kCeilingMask) | (static_cast<uint32_t>(ceiling) << kCeilingShift);
    env.write(reg::kRateCfg, rate_cfg);
    env.apply_config();
    env.expect_read(reg::kRateCfg, rate_cfg, "RATE_CFG");
  } else {
    env.apply_config();
  }
  env.expect_read(reg::kAgeLimit, static_cast<uint32_t>(age_limit), "AGE_LIMIT");
  env.set_rx_gap(0.0);
  env.set_tx_ready(1.0);
  return env.model().errors() == 0;
}

// The busy input sends one tier-6 cell per slot for good. A tier-7 burst of a helper input takes the output first, so
// the busy input is left with a queue that it keeps at line rate while the egress buffer stays empty.
bool build_backlog(Env& env, const AgedRun& run) {
  env.per_slot = [&env, run] { env.send(run.busy_input, unicast(run.output, kBusyClass)); };
  uint64_t last = 0;
  for (int index = 0; index < run.helper_cells; ++index) last = env.send(run.helper_input, unicast(run.output, kHelperClass));
  env.run_until([&] { return (env.model().record(last).departed & bit(run.output)) != 0; },
                static_cast<int64_t>(4 * run.helper_cells + 400) * kSlot, "helper burst to leave");
  return env.model().errors() == 0;
}

int64_t head_slot(Env& env, uint64_t tag) {
  int64_t queued = env.model().next_slot_start(env.model().record(tag).last_cycle + kEnqueueDelay);
  return (queued - env.slot_origin()) / kSlot;
}

int64_t slot_at(Env& env, int64_t cycle) { return (cycle - env.slot_origin()) / kSlot; }

// a low-tier cell behind a busier tier can only leave on its own age, within the starvation bound
void check_wait(Env& env, const AgedRun& run, const char* name, int64_t head, int64_t left) {
  int64_t wait = left - head;
  std::printf("RESULT %s %s head=%lld wait=%lld slots AGE_LIMIT=%d bound=%d\n", env.test_name.c_str(), name,
              static_cast<long long>(head), static_cast<long long>(wait), run.age_limit, run.bound);
  if (wait > run.age_limit + run.bound)
    env.model().error("%s left %lld slots after reaching its head, the bound is AGE_LIMIT + %d = %d", name,
                      static_cast<long long>(wait), run.bound, run.age_limit + run.bound);
  if (wait <= run.age_limit)
    env.model().error("%s left %lld slots after reaching its head, before it aged, although a tier-6 queue held its "
                      "output or input",
                      name, static_cast<long long>(wait));
}

// the busy output loses one slot to every aged head, so its transmit has at most one empty slot around each
void check_busy_output(Env& env, const std::vector<int64_t>& starts, int64_t around, int watch, const char* name) {
  int64_t from = around - static_cast<int64_t>(watch) * kSlot;
  int64_t to = around + static_cast<int64_t>(watch) * kSlot;
  int64_t previous = from;
  int64_t widest = 0;
  for (int64_t start : starts) {
    if (start < from || start > to) continue;
    widest = std::max(widest, start - previous);
    previous = start;
  }
  widest = std::max(widest, to - previous);
  std::printf("RESULT %s busy output around %s: longest gap %lld slots\n", env.test_name.c_str(), name,
              static_cast<long long>(widest / kSlot));
  if (widest > 2 * kSlot)
    env.model().error("the busy output went %lld slots without a cell around the departure of %s, where it may lose "
                      "one slot",
                      static_cast<long long>(widest / kSlot), name);
}

}  // namespace

// inputs 1 and 2 age together on output 0 under tier 6 from input 5, input 2 with one more cell behind its head

int scenario_age_claim(Env& env, Options& options) {
  AgedRun run;
  run.age_limit = options.integer("age_limit", 150);
  run.bound = options.integer("bound", 80);
  run.helper_cells = options.integer("helper_cells", 200);
  int floor = options.integer("rate_floor", 0x1000);
  int ceiling = options.integer("ceiling", 0);
  if (!options.all_used()) return 1;
  run.output = 0;
  run.busy_input = 5;
  run.helper_input = 4;
  const int single = 1;
  const int doubled = 2;

  wait_sweep(env);
  if (!configure_age(env, run.age_limit, floor, ceiling)) return env.finish(false);

  std::vector<uint64_t> order;
  std::map<uint64_t, int64_t> sent;
  env.on_departure = [&](int port, uint64_t tag, int64_t start) {
    if (port != run.output) return;
    order.push_back(tag);
    sent[tag] = start;
  };
  if (!build_backlog(env, run)) return env.finish(false);

  // Both rates stay under the floor and both lengths reach the ceiling at one cell, so the keys tie and the output's
  // rotating pointer picks the first grant. The other head keeps its age and must win the grant of the next slot.
  uint64_t lone = env.send(single, unicast(run.output, kLowClass));
  uint64_t pair_head = env.send(doubled, unicast(run.output, kLowClass));
  uint64_t pair_tail = env.send(doubled, unicast(run.output, kLowClass));
  env.run_until([&] { return sent.count(lone) && sent.count(pair_head) && sent.count(pair_tail); },
                static_cast<int64_t>(3 * (run.age_limit + run.bound) + 400) * kSlot, "aged heads to leave");
  if (!sent.count(lone) || !sent.count(pair_head) || !sent.count(pair_tail)) {
    env.model().error("an aged head or the cell behind it did not leave");
    env.drain(drain_limit());
    return env.finish(false);
  }

  // egress keeps one class in order, so the transmit order is the commit order
  size_t first = 0, second = 0;
  for (size_t index = 0; index < order.size(); ++index) {
    if (order[index] == lone) first = index;
    if (order[index] == pair_head) second = index;
  }
  int64_t step = sent[pair_head] - sent[lone];
  std::printf("RESULT %s input 1 head at cycle %lld, input 2 head at cycle %lld, %lld cells apart\n",
              env.test_name.c_str(), static_cast<long long>(sent[lone]), static_cast<long long>(sent[pair_head]),
              static_cast<long long>(second) - static_cast<long long>(first));
  size_t apart = first > second ? first - second : second - first;
  int64_t gap = step < 0 ? -step : step;
  if (apart != 1 || gap != kSlot)
    env.model().error("the two aged heads did not leave output 0 in consecutive slots (%lld cycles, %lld cells apart), "
                      "although no matching had granted the later one on its age",
                      static_cast<long long>(step), static_cast<long long>(second) - static_cast<long long>(first));

  check_wait(env, run, "input 1 head", head_slot(env, lone), slot_at(env, sent[lone]));
  check_wait(env, run, "input 2 head", head_slot(env, pair_head), slot_at(env, sent[pair_head]));
  check_wait(env, run, "input 2 second cell", slot_at(env, sent[pair_head]), slot_at(env, sent[pair_tail]));

  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.on_departure = nullptr;
  env.check_buffers_free();
  return env.finish(true);
}

// input 3 holds an aged tier-0 head with cells behind it, for output 5 beside its tier-6 queue for output 6, or
// inside that VOQ, where every engine holds the VOQ matched and each bind chooses the class again

int scenario_age_accept(Env& env, Options& options) {
  AgedRun run;
  run.age_limit = options.integer("age_limit", 150);
  run.bound = options.integer("bound", 80);
  run.helper_cells = options.integer("helper_cells", 200);
  int behind = options.integer("behind", 4);
  int watch = options.integer("watch", 30);
  std::string mode = options.text("mode", "output");
  if (!options.all_used()) return 1;
  bool inside_voq = mode == "voq";
  if (!inside_voq && mode != "output") {
    env.model().error("mode=%s is neither output nor voq", mode.c_str());
    return env.finish(false);
  }
  run.output = 6;
  run.busy_input = 3;
  run.helper_input = 4;
  const int aged_output = inside_voq ? run.output : 5;

  wait_sweep(env);
  if (!configure_age(env, run.age_limit, -1, -1)) return env.finish(false);

  std::map<uint64_t, int64_t> sent;
  std::vector<int64_t> busy_starts;
  std::vector<uint64_t> cells;
  env.on_departure = [&](int port, uint64_t tag, int64_t start) {
    if (port == aged_output && std::find(cells.begin(), cells.end(), tag) != cells.end()) sent[tag] = start;
    if (port == run.output) busy_starts.push_back(start);
  };
  if (!build_backlog(env, run)) return env.finish(false);

  for (int index = 0; index <= behind; ++index) cells.push_back(env.send(run.busy_input, unicast(aged_output, kLowClass)));
  env.run_until([&] { return sent.count(cells.back()) != 0; },
                static_cast<int64_t>((behind + 1) * (run.age_limit + run.bound) + 400) * kSlot,
                "aged head and the cells behind it to leave");
  env.run(static_cast<int64_t>(watch) * kSlot);
  if (sent.size() != cells.size()) {
    env.model().error("only %zu of the %zu tier-0 cells left", sent.size(), cells.size());
    env.drain(drain_limit());
    return env.finish(false);
  }

  // every cell behind the aged head waits for its own age, because tier 6 outweighs it at input 3 and in the VOQ
  check_wait(env, run, "aged head", head_slot(env, cells[0]), slot_at(env, sent[cells[0]]));
  for (size_t index = 1; index < cells.size(); ++index) {
    char name[32];
    std::snprintf(name, sizeof(name), "cell %zu behind", index);
    check_wait(env, run, name, slot_at(env, sent[cells[index - 1]]), slot_at(env, sent[cells[index]]));
  }
  for (size_t index = 0; index < cells.size() && !inside_voq; ++index) {
    char name[32];
    std::snprintf(name, sizeof(name), "output 5 cell %zu", index);
    check_busy_output(env, busy_starts, sent[cells[index]], watch, name);
  }

  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.on_departure = nullptr;
  env.check_buffers_free();
  return env.finish(true);
}

}  // namespace mv
