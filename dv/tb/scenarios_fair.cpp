#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <string>
#include <vector>

#include "regs.h"
#include "scenarios.h"
#include "scenario_util.h"
#include "traffic.h"

namespace mv {

namespace {

constexpr uint32_t kRateShiftMask = 0xFu;
constexpr int kCeilingShift = 4;
constexpr uint32_t kCeilingMask = 0x1F0u;
constexpr int kFloorShift = 16;

int64_t slot_of(Env& env, int64_t cycle) { return (cycle - env.slot_origin()) / kSlot; }

bool arrivals_known(Env& env, const std::string& arrivals) {
  if (arrivals == "bernoulli" || arrivals == "periodic") return true;
  env.model().error("arrivals=%s is neither bernoulli nor periodic", arrivals.c_str());
  return false;
}

struct RateConfig {
  int shift = 0;
  int ceiling = 0;
  int floor = 0;
};

// negative fields keep their RATE_CFG value, and every other field is written back as read
bool set_rate_config(Env& env, int shift, int ceiling, RateConfig& active) {
  if (shift > 15 || ceiling > 31) {
    env.model().error("rate_k=%d or ceiling=%d does not fit RATE_CFG", shift, ceiling);
    return false;
  }
  uint32_t value = env.read(reg::kRateCfg);
  if (shift >= 0) value = (value & ~kRateShiftMask) | static_cast<uint32_t>(shift);
  if (ceiling >= 0) value = (value & ~kCeilingMask) | (static_cast<uint32_t>(ceiling) << kCeilingShift);
  if (shift >= 0 || ceiling >= 0) {
    env.write(reg::kRateCfg, value);
    env.apply_config();
    env.expect_read(reg::kRateCfg, value, "RATE_CFG");
  }
  active.shift = static_cast<int>(value & kRateShiftMask);
  active.ceiling = static_cast<int>((value & kCeilingMask) >> kCeilingShift);
  active.floor = static_cast<int>(value >> kFloorShift);
  return true;
}

// BUF_USED of a class that is alone in its input's buffer and stopped by the shared rule
int class_limit(Env& env, int cls) {
  int reserved = 0;
  int headroom = 0;
  for (int index = 0; index < kClasses; ++index) {
    reserved += env.shadow().reserved_min[index];
    if (env.shadow().is_lossless(index)) headroom += env.shadow().headroom[index];
  }
  int64_t pool = std::max(0, kBufferCells - reserved - headroom);
  int64_t shared = 0;
  while (shared < pool && 64 * shared < ((pool - shared) << env.shadow().alpha[cls])) ++shared;
  return env.shadow().reserved_min[cls] + static_cast<int>(shared);
}

// BUF_USED of chosen inputs, read in turn, one APB access at a time without blocking the slot
class BufferPoll {
 public:
  BufferPoll(Env& env, uint64_t inputs) : env_(env), inputs_(inputs), used_(kPorts, -1), read_cycle_(kPorts, -1) {}

  void slot() {
    if (pending_ >= 0 && !env_.access_busy()) {
      const ApbResult& result = env_.last_access();
      if (result.error) env_.model().error("BUF_USED[%d] read returned pslverr", pending_);
      used_[pending_] = static_cast<int>(result.data & 0xFFFF);
      read_cycle_[pending_] = result.done_cycle;
      pending_ = -1;
    }
    if (pending_ >= 0 || env_.access_busy() || inputs_ == 0) return;
    do next_ = (next_ + 1) % kPorts;
    while (!(inputs_ & bit(next_)));
    pending_ = next_;
    env_.start_access(false, reg::kBufUsed + 4 * static_cast<uint32_t>(next_), 0);
  }

  int used(int input) const { return used_[input]; }
  int64_t read_cycle(int input) const { return read_cycle_[input]; }

 private:
  Env& env_;
  uint64_t inputs_;
  std::vector<int> used_;
  std::vector<int64_t> read_cycle_;
  int pending_ = -1;
  int next_ = -1;
};

// shared run of the share scenarios: many inputs backlogged into one output

struct ShareRun {
  int hot = 0;
  uint64_t inputs = 0;
  std::vector<double> warmup_load;
  std::vector<double> load;
  std::string arrivals = "bernoulli";
  int warmup = 2000;
  int window = 10000;
  // slots every input must have been dropping before the window, negative for no check
  int settle = -1;
  bool drop_free = false;
  RateConfig rate;

  std::vector<uint64_t> served;
  std::vector<uint64_t> offered;
  std::vector<uint64_t> dropped;
  std::vector<int64_t> least_queued;
  std::vector<int64_t> first_drop;
  uint64_t total = 0;
  int64_t window_first = -1;
  bool measured = false;

  // the first window slots after every input is provably backlogged, counted from the first slot of traffic
  int64_t traffic_start = -1;
  int64_t early_first = -1;
  std::vector<uint64_t> early_served;
  std::vector<int64_t> early_least;
  uint64_t early_total = 0;
  bool early_measured = false;
  std::string early_problem;
};

// the least number of cells provably queued at each input for the hot output in any slot of the window,
// and the slot of each input's first admission drop
void backlog_evidence(Env& env, ShareRun& run, int64_t window_start, int64_t window_end) {
  int64_t slots = (window_end - window_start) / kSlot;
  int64_t first_slot = slot_of(env, window_start);
  std::vector<std::vector<int64_t>> change(kPorts, std::vector<int64_t>(static_cast<size_t>(slots) + 1, 0));
  std::vector<int64_t> before(kPorts, 0);
  run.dropped.assign(kPorts, 0);
  run.first_drop.assign(kPorts, -1);
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (!(run.inputs & bit(cell.input)) || cell.last_cycle < 0 || cell.kind != CellKind::Good) continue;
    bool in_window = cell.last_cycle >= window_start && cell.last_cycle < window_end;
    if (cell.departed == 0) {
      if (in_window) ++run.dropped[cell.input];
      int64_t slot = slot_of(env, cell.first_cycle) - first_slot + run.window_first;
      if (run.first_drop[cell.input] < 0 || slot < run.first_drop[cell.input]) run.first_drop[cell.input] = slot;
      continue;
    }
    auto add = [&](int64_t cycle, int delta) {
      int64_t slot = slot_of(env, cycle) - first_slot;
      if (slot < 0) before[cell.input] += delta;
      else if (slot <= slots) change[cell.input][static_cast<size_t>(slot)] += delta;
    };
    add(cell.last_cycle, 1);
    for (const Departure& departure : cell.departures)
      if (departure.output == run.hot) add(departure.cycle, -1);
  }

  // a received cell is queued one slot later, and at most E + L dequeued cells wait for the transmit port
  const int64_t downstream = kEgressCells + kEngines + 2;
  run.least_queued.assign(kPorts, 0);
  for (int input = 0; input < kPorts; ++input) {
    if (!(run.inputs & bit(input))) continue;
    int64_t count = before[input];
    int64_t least = count;
    for (int64_t slot = 0; slot < slots; ++slot) {
      count += change[input][static_cast<size_t>(slot)];
      least = std::min(least, count);
    }
    run.least_queued[input] = least - downstream;
  }
}

// Every input counts as backlogged from the slot after the first one at whose end it holds at least one cell beyond
// the E + L + 2 that may already have left its queues, as in the backlog evidence above.
void early_window(Env& env, ShareRun& run, int64_t traffic_end) {
  const int64_t downstream = kEgressCells + kEngines + 2;
  int64_t slots = (traffic_end - run.traffic_start) / kSlot;
  int64_t first_slot = slot_of(env, run.traffic_start);
  std::vector<std::vector<int64_t>> change(kPorts, std::vector<int64_t>(static_cast<size_t>(slots) + 1, 0));
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (!(run.inputs & bit(cell.input)) || cell.last_cycle < 0 || cell.kind != CellKind::Good) continue;
    if (cell.departed == 0) continue;
    auto add = [&](int64_t cycle, int delta) {
      int64_t slot = std::max<int64_t>(0, slot_of(env, cycle) - first_slot);
      if (slot <= slots) change[cell.input][static_cast<size_t>(slot)] += delta;
    };
    add(cell.last_cycle, 1);
    for (const Departure& departure : cell.departures)
      if (departure.output == run.hot) add(departure.cycle, -1);
  }

  std::vector<int64_t> count(kPorts, 0);
  for (int64_t slot = 0; slot < slots && run.early_first < 0; ++slot) {
    bool every = true;
    for (int input = 0; input < kPorts; ++input) {
      if (!(run.inputs & bit(input))) continue;
      count[input] += change[input][static_cast<size_t>(slot)];
      every &= count[input] - downstream >= 1;
    }
    if (every) run.early_first = slot + 1;
  }
  if (run.early_first < 0) {
    run.early_problem = "not every input was shown backlogged before the traffic stopped";
    return;
  }
  if (run.early_first + run.window > slots) {
    char text[160];
    std::snprintf(text, sizeof text, "the inputs were backlogged from slot %lld, too late for %d slots before slot %lld",
                  static_cast<long long>(run.early_first), run.window, static_cast<long long>(slots));
    run.early_problem = text;
    return;
  }

  int64_t from = run.traffic_start + run.early_first * kSlot;
  int64_t to = from + static_cast<int64_t>(run.window) * kSlot;
  run.early_served.assign(kPorts, 0);
  run.early_least.assign(kPorts, 0);
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (!(run.inputs & bit(cell.input)) || cell.kind != CellKind::Good) continue;
    for (const Departure& departure : cell.departures)
      if (departure.output == run.hot && departure.cycle >= from && departure.cycle < to) {
        ++run.early_served[cell.input];
        ++run.early_total;
      }
  }
  for (int input = 0; input < kPorts; ++input) {
    if (!(run.inputs & bit(input))) continue;
    int64_t queued = 0;
    int64_t least = INT64_MAX;
    for (int64_t slot = 0; slot < run.early_first + run.window; ++slot) {
      queued += change[input][static_cast<size_t>(slot)];
      if (slot >= run.early_first) least = std::min(least, queued);
    }
    run.early_least[input] = least - downstream;
  }
  run.early_measured = true;
}

void run_share(Env& env, ShareRun& run) {
  TrafficSpec spec;
  spec.pattern = "hotspot";
  spec.hot_output = run.hot;
  spec.classes = 1;
  spec.inputs = run.inputs;
  spec.arrivals = run.arrivals;
  spec.input_load = run.warmup_load;
  Traffic traffic(env, spec);
  env.set_rx_gap(0.0);
  env.set_tx_ready(1.0);

  run.served.assign(kPorts, 0);
  run.offered.assign(kPorts, 0);
  std::vector<uint64_t> offered_start(kPorts, 0);
  int64_t window_start = -1;
  int64_t window_end = -1;
  env.on_departure = [&](int output, uint64_t tag, int64_t start) {
    if (output != run.hot || window_start < 0 || start < window_start || (window_end >= 0 && start >= window_end)) return;
    if (tag < env.model().record_count()) ++run.served[env.model().record(tag).input];
  };

  // slots count from the first slot of traffic
  int64_t first_slot = env.slot() + 1;
  run.traffic_start = env.slot_origin() + first_slot * kSlot;
  env.per_slot = [&] {
    int64_t slot = env.slot() - first_slot;
    if (slot == run.warmup) {
      traffic.spec.input_load = run.load;
      window_start = env.cycle();
      run.window_first = slot;
      for (int input = 0; input < kPorts; ++input) offered_start[input] = traffic.offered_from(input);
    } else if (slot == run.warmup + run.window) {
      window_end = env.cycle();
      for (int input = 0; input < kPorts; ++input) run.offered[input] = traffic.offered_from(input) - offered_start[input];
    }
    if (window_end < 0) traffic.slot();
  };
  env.run_until([&] { return window_end >= 0; }, static_cast<int64_t>(run.warmup + run.window + 4) * kSlot,
                "share window");
  env.per_slot = nullptr;
  env.drain(drain_limit());
  env.on_departure = nullptr;

  for (uint64_t count : run.served) run.total += count;
  run.measured = window_start >= 0 && window_end > window_start;
  if (run.measured) backlog_evidence(env, run, window_start, window_end);
  if (window_end >= 0) early_window(env, run, window_end);
  else run.early_problem = "the traffic did not run to its end";
}

std::string share_list(const ShareRun& run, const std::vector<double>& values, const char* format) {
  std::ostringstream text;
  char item[48];
  for (int input = 0; input < kPorts; ++input) {
    if (!(run.inputs & bit(input))) continue;
    std::snprintf(item, sizeof item, format, input, values[input]);
    text << (text.tellp() > 0 ? " " : "") << item;
  }
  return text.str();
}

// shares against the expected fraction of each input, and the backlog, drop-onset and carried-load checks
int judge_share(Env& env, ShareRun& run, const std::vector<double>& expected, double tolerance, const char* rule) {
  const char* name = env.test_name.c_str();
  if (!run.measured) {
    env.model().error("the share window was not completed, so nothing was measured");
    return env.finish(false);
  }

  std::vector<double> share(kPorts, 0);
  std::vector<double> error(kPorts, 0);
  std::vector<double> queued(kPorts, 0);
  std::vector<double> offered(kPorts, 0);
  std::vector<double> dropped_by_input(kPorts, 0);
  std::vector<double> first_drop(kPorts, 0);
  double worst = 0;
  double lowest = 1;
  double highest = 0;
  int worst_input = -1;
  uint64_t dropped = 0;
  int64_t least = INT64_MAX;
  int unbacklogged = 0;
  int64_t settled = INT64_MAX;
  int settled_input = -1;
  for (int input = 0; input < kPorts; ++input) {
    if (!(run.inputs & bit(input))) continue;
    share[input] = run.total ? static_cast<double>(run.served[input]) / run.total : 0;
    error[input] = 100 * (share[input] - expected[input]) / expected[input];
    queued[input] = static_cast<double>(run.least_queued[input]);
    offered[input] = static_cast<double>(run.offered[input]);
    dropped_by_input[input] = static_cast<double>(run.dropped[input]);
    first_drop[input] = static_cast<double>(run.first_drop[input]);
    lowest = std::min(lowest, share[input]);
    highest = std::max(highest, share[input]);
    if (std::fabs(error[input]) > worst) {
      worst = std::fabs(error[input]);
      worst_input = input;
    }
    dropped += run.dropped[input];
    least = std::min(least, run.least_queued[input]);
    if (run.least_queued[input] < 1) ++unbacklogged;
    int64_t margin = run.first_drop[input] < 0 ? INT64_MIN : run.window_first - run.first_drop[input];
    if (margin < settled) {
      settled = margin;
      settled_input = input;
    }
  }

  std::printf("RESULT %s build=%s arrivals=%s rate_k=%d ceiling=%d floor=%d warmup=%lld slots=%d served=%llu "
              "dropped_in_window=%llu min_share=%.4f max_share=%.4f worst_error=%.1f%% (input %d) least_queued=%lld "
              "backlogged=%s\n",
              name, kBuildName, run.arrivals.c_str(), run.rate.shift, run.rate.ceiling, run.rate.floor,
              static_cast<long long>(run.window_first), run.window, static_cast<unsigned long long>(run.total),
              static_cast<unsigned long long>(dropped), lowest, highest, worst, worst_input,
              static_cast<long long>(least), unbacklogged == 0 ? "every input" : "not every input");
  std::printf("RESULT %s shares %s\n", name, share_list(run, share, "%d:%.4f").c_str());
  std::printf("RESULT %s error_percent %s\n", name, share_list(run, error, "%d:%+.1f").c_str());
  std::printf("RESULT %s offered %s\n", name, share_list(run, offered, "%d:%.0f").c_str());
  std::printf("RESULT %s dropped %s\n", name, share_list(run, dropped_by_input, "%d:%.0f").c_str());
  std::printf("RESULT %s least_queued %s\n", name, share_list(run, queued, "%d:%.0f").c_str());
  std::printf("RESULT %s first_drop_slot %s\n", name, share_list(run, first_drop, "%d:%.0f").c_str());
  if (settled == INT64_MIN)
    std::printf("RESULT %s latest_first_drop=never (input %d) class_limit=%d settle=%d\n", name, settled_input,
                class_limit(env, 0), run.settle);
  else
    std::printf("RESULT %s latest_first_drop=%lld (input %d) window_first_slot=%lld margin=%lld class_limit=%d "
                "settle=%d\n",
                name, static_cast<long long>(run.window_first - settled), settled_input,
                static_cast<long long>(run.window_first), static_cast<long long>(settled), class_limit(env, 0),
                run.settle);

  // shares from an empty switch, reported beside the measured ones and judged only for being there
  if (run.early_measured) {
    std::vector<double> early_share(kPorts, 0);
    std::vector<double> early_error(kPorts, 0);
    std::vector<double> early_queued(kPorts, 0);
    double early_worst = 0;
    int early_worst_input = -1;
    int64_t early_least = INT64_MAX;
    for (int input = 0; input < kPorts; ++input) {
      if (!(run.inputs & bit(input))) continue;
      early_share[input] = run.early_total ? static_cast<double>(run.early_served[input]) / run.early_total : 0;
      early_error[input] = 100 * (early_share[input] - expected[input]) / expected[input];
      early_queued[input] = static_cast<double>(run.early_least[input]);
      early_least = std::min(early_least, run.early_least[input]);
      if (std::fabs(early_error[input]) >= early_worst) {
        early_worst = std::fabs(early_error[input]);
        early_worst_input = input;
      }
    }
    std::printf("RESULT %s from_empty backlogged_from_slot=%lld slots=%d served=%llu worst_error=%.1f%% (input %d) "
                "tolerance=%.0f%% %s least_queued=%lld\n",
                name, static_cast<long long>(run.early_first), run.window,
                static_cast<unsigned long long>(run.early_total), early_worst, early_worst_input, 100 * tolerance,
                early_worst > 100 * tolerance ? "outside" : "within", static_cast<long long>(early_least));
    std::printf("RESULT %s from_empty_shares %s\n", name, share_list(run, early_share, "%d:%.4f").c_str());
    std::printf("RESULT %s from_empty_error_percent %s\n", name, share_list(run, early_error, "%d:%+.1f").c_str());
    std::printf("RESULT %s from_empty_least_queued %s\n", name, share_list(run, early_queued, "%d:%.0f").c_str());
    if (run.early_total == 0) env.model().error("no cell left output %d in the slots from an empty switch", run.hot);
  } else {
    env.model().error("the shares from an empty switch were not measured: %s", run.early_problem.c_str());
  }

  for (int input = 0; input < kPorts; ++input)
    if ((run.inputs & bit(input)) && run.least_queued[input] < 1)
      env.model().error("input %d was not shown backlogged through the window (least provably queued %lld cells)", input,
                        static_cast<long long>(run.least_queued[input]));
  if (run.settle >= 0 && settled < run.settle) {
    if (settled == INT64_MIN)
      env.model().error("input %d never reached its class limit, so its drop backlog never built up", settled_input);
    else
      env.model().error("input %d started dropping %lld slots before the window, its drop backlog needs %d slots to "
                        "settle, so the warmup is too short",
                        settled_input, static_cast<long long>(settled), run.settle);
  }
  for (int input = 0; input < kPorts; ++input)
    if (run.drop_free && (run.inputs & bit(input)) && run.first_drop[input] >= 0)
      env.model().error("input %d dropped a cell at slot %lld in a case meant to stay below the class limit", input,
                        static_cast<long long>(run.first_drop[input]));
  if (run.total < static_cast<uint64_t>(run.window) * 98 / 100)
    env.model().error("output %d carried %llu cells in %d backlogged slots", run.hot,
                      static_cast<unsigned long long>(run.total), run.window);
  if (worst > 100 * tolerance)
    env.model().error("input %d's share is %.1f%% away from %s, the limit is %.0f%%", worst_input, worst, rule,
                      100 * tolerance);
  env.check_buffers_free();
  return env.finish(false);
}

std::vector<double> parse_list(const std::string& text) {
  std::vector<double> values;
  std::stringstream stream(text);
  std::string item;
  while (std::getline(stream, item, ',')) values.push_back(std::atof(item.c_str()));
  return values;
}

}  // namespace

// every other input backlogged into one output at equal rates

int scenario_share(Env& env, Options& options) {
  ShareRun run;
  run.hot = options.integer("hot_output", 0);
  run.inputs = kPortMask & ~bit(run.hot);
  int inputs = kPorts - 1;
  run.window = options.integer("slots", 10000);
  run.warmup = options.integer("warmup", 2000);
  double warmup_load = options.number("warmup_load", 4.0 / inputs);
  double load = options.number("load", 1.2 / inputs);
  run.arrivals = options.text("arrivals", "bernoulli");
  double tolerance = options.number("tolerance", 0.05);
  int rate_shift = options.integer("rate_k", -1);
  int ceiling = options.integer("ceiling", -1);
  run.settle = options.integer("settle", -1);
  run.drop_free = options.integer("drop_free", 0) != 0;
  if (!options.all_used() || !arrivals_known(env, run.arrivals)) return 1;

  run.warmup_load.assign(kPorts, warmup_load);
  run.load.assign(kPorts, load);
  wait_sweep(env);
  if (!set_rate_config(env, rate_shift, ceiling, run.rate)) return env.finish(false);
  run_share(env, run);

  std::vector<double> expected(kPorts, 1.0 / inputs);
  char rule[32];
  std::snprintf(rule, sizeof rule, "1/%d", inputs);
  return judge_share(env, run, expected, tolerance, rule);
}

// three groups of inputs at offered rates 1:2:4 into one output, every queue dropping at its class limit

int scenario_share_weighted(Env& env, Options& options) {
  ShareRun run;
  run.hot = options.integer("hot_output", 0);
  run.inputs = kPortMask & ~bit(run.hot);
  run.window = options.integer("slots", 10000);
  run.warmup = options.integer("warmup", 12000);
  std::vector<double> rates = parse_list(options.text("rates", "0.25,0.5,1.0"));
  run.arrivals = options.text("arrivals", "bernoulli");
  double tolerance = options.number("tolerance", 0.10);
  int rate_shift = options.integer("rate_k", -1);
  int ceiling = options.integer("ceiling", -1);
  int settle = options.integer("settle", -1);
  int age_limit = options.integer("age_limit", -1);
  if (!options.all_used() || !arrivals_known(env, run.arrivals)) return 1;
  if (rates.empty()) {
    env.model().error("no group rates given");
    return env.finish(false);
  }

  // groups interleave over the inputs so that no group sits next to the rotating pointer's start
  int groups = static_cast<int>(rates.size());
  std::vector<int> group_of(kPorts, -1);
  std::vector<int> members(groups, 0);
  double total_rate = 0;
  run.load.assign(kPorts, 0);
  int rank = 0;
  for (int input = 0; input < kPorts; ++input) {
    if (!(run.inputs & bit(input))) continue;
    group_of[input] = rank++ % groups;
    ++members[group_of[input]];
    run.load[input] = rates[group_of[input]];
    total_rate += run.load[input];
  }
  run.warmup_load = run.load;

  wait_sweep(env);
  if (!set_rate_config(env, rate_shift, ceiling, run.rate)) return env.finish(false);
  if (age_limit >= 0) {
    env.write(reg::kAgeLimit, static_cast<uint32_t>(age_limit));
    env.apply_config();
    env.expect_read(reg::kAgeLimit, static_cast<uint32_t>(age_limit), "AGE_LIMIT");
  }
  // the drop backlog reaches 98% of its level four time constants (2^k slots) after drops start
  run.settle = settle >= 0 ? settle : 4 << run.rate.shift;
  run_share(env, run);
  if (!run.measured) return judge_share(env, run, {}, tolerance, "its proportional share");

  std::vector<double> expected(kPorts, 0);
  for (int input = 0; input < kPorts; ++input)
    if (run.inputs & bit(input)) expected[input] = run.load[input] / total_rate;

  std::ostringstream summary;
  for (int group = 0; group < groups; ++group) {
    uint64_t served = 0;
    uint64_t offered = 0;
    uint64_t dropped = 0;
    for (int input = 0; input < kPorts; ++input) {
      if (group_of[input] != group) continue;
      served += run.served[input];
      offered += run.offered[input];
      dropped += run.dropped[input];
    }
    double share = run.total ? static_cast<double>(served) / run.total : 0;
    double ideal = members[group] * rates[group] / total_rate;
    char item[160];
    std::snprintf(item, sizeof item, " group%d(rate=%.3f inputs=%d share=%.4f expected=%.4f error=%+.1f%% offered=%llu dropped=%llu)",
                  group, rates[group], members[group], share, ideal, 100 * (share - ideal) / ideal,
                  static_cast<unsigned long long>(offered), static_cast<unsigned long long>(dropped));
    summary << item;
  }
  std::printf("RESULT %s AGE_LIMIT=%u groups%s\n", env.test_name.c_str(), env.read(reg::kAgeLimit) & 0xFFFFu,
              summary.str().c_str());
  if (run.early_measured) {
    std::ostringstream early;
    for (int group = 0; group < groups; ++group) {
      uint64_t served = 0;
      for (int input = 0; input < kPorts; ++input)
        if (group_of[input] == group) served += run.early_served[input];
      double share = run.early_total ? static_cast<double>(served) / run.early_total : 0;
      char item[48];
      std::snprintf(item, sizeof item, " group%d=%.4f", group, share);
      early << item;
    }
    std::printf("RESULT %s from_empty groups%s\n", env.test_name.c_str(), early.str().c_str());
  }
  return judge_share(env, run, expected, tolerance, "its proportional share");
}

// an aged tier-0 head cell under a saturating higher tier, at its own input or inside a loaded VOQ

int scenario_starvation(Env& env, Options& options) {
  std::string mode = options.text("mode", "output");
  int age_limit = options.integer("age_limit", 300);
  int bound = options.integer("bound", 80);
  int rounds = options.integer("rounds", 3);
  int loaders = std::min(options.integer("loaders", std::min(kPorts - 1, 15)), kPorts - 1);
  double overload = options.number("overload", 1.3);
  double own_load = options.number("own_load", 0.5);
  int probe_class = options.integer("probe_class", 2);
  int high_class = options.integer("high_class", 5);
  int high_tier = options.integer("high_tier", 7);
  int settle = options.integer("settle", 200);
  bool idle_rule = options.integer("idle_rule", 0) != 0;
  if (!options.all_used()) return 1;
  bool inside_voq = mode == "class";
  if (!inside_voq && mode != "output") {
    env.model().error("mode=%s is neither output nor class", mode.c_str());
    return env.finish(false);
  }

  const int output = 0;
  const int probe_input = 0;
  wait_sweep(env);
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) {
    int tier = cls == probe_class ? 0 : cls == high_class ? high_tier : 3;
    tiers |= static_cast<uint32_t>(tier) << (3 * cls);
  }
  env.write(reg::kClassTier, tiers);
  env.write(reg::kAgeLimit, static_cast<uint32_t>(age_limit));
  env.apply_config();
  env.expect_read(reg::kClassTier, tiers, "CLASS_TIER");
  env.expect_read(reg::kAgeLimit, static_cast<uint32_t>(age_limit), "AGE_LIMIT");
  env.set_rx_gap(0.0);
  env.set_tx_ready(1.0);

  // the probe input holds only the probe in output mode, so BUF_USED shows when it leaves its queue
  BufferPoll poll(env, inside_voq ? 0 : bit(probe_input));
  uint64_t probe = UINT64_MAX;
  int64_t probe_tx = -1;
  uint64_t carried = 0;
  env.on_departure = [&](int port, uint64_t tag, int64_t start) {
    if (port != output) return;
    ++carried;
    if (tag == probe) probe_tx = start;
  };
  double each = overload / loaders;
  env.per_slot = [&] {
    poll.slot();
    Random& random = env.random();
    for (int input = 1; input <= loaders; ++input)
      if (random.chance(each)) env.send(input, unicast(output, high_class));
    if (inside_voq && random.chance(own_load)) env.send(probe_input, unicast(output, high_class));
  };
  env.run(static_cast<int64_t>(settle) * kSlot);

  // the probe queue has been empty since reset, or since the previous probe left
  int64_t quiet_since = 0;
  for (int round = 0; round < rounds; ++round) {
    probe = env.send(probe_input, unicast(output, probe_class));
    probe_tx = -1;
    env.run_until([&] { return env.model().record(probe).last_cycle >= 0; }, 100 * kSlot, "probe reception");
    int64_t received = env.model().record(probe).last_cycle;
    if (received < 0) break;
    int64_t head = slot_of(env, received) + 1;
    uint64_t carried_start = carried;
    int64_t limit = head + age_limit + bound;
    int64_t left = -1;
    env.run_until(
        [&] {
          if (!inside_voq && left < 0 && poll.read_cycle(probe_input) > received && poll.used(probe_input) == 0)
            left = slot_of(env, poll.read_cycle(probe_input));
          return probe_tx >= 0 && (inside_voq || left >= 0);
        },
        static_cast<int64_t>(age_limit + bound + 400) * kSlot, "probe departure");
    if (probe_tx < 0) {
      env.model().error("round %d: the probe cell did not leave within %d slots of reaching its queue head", round,
                        age_limit + bound + 400);
      break;
    }
    int64_t sent = inside_voq ? slot_of(env, probe_tx) : left;
    int64_t wait = sent - head;
    int64_t tx_wait = slot_of(env, probe_tx) - head;
    double busy = static_cast<double>(carried - carried_start) / std::max<int64_t>(1, tx_wait);
    std::printf("RESULT %s build=%s mode=%s round=%d wait=%lld slots (%s) transmit_wait=%lld AGE_LIMIT=%d bound=%d "
                "output_busy=%.3f\n",
                env.test_name.c_str(), kBuildName, mode.c_str(), round, static_cast<long long>(wait),
                inside_voq ? "first beat out" : "BUF_USED reads 0", static_cast<long long>(tx_wait), age_limit, bound,
                busy);
    if (sent > limit)
      env.model().error("round %d: the probe left its queue %lld slots after reaching its head, the bound is AGE_LIMIT + %d "
                        "= %d",
                        round, static_cast<long long>(wait), bound, age_limit + bound);
    // a cell arriving at a queue that stood empty past AGE_LIMIT has not waited either
    int64_t idle = head - quiet_since;
    quiet_since = slot_of(env, probe_tx);
    if (wait <= age_limit && idle > age_limit && !idle_rule)
      std::printf("NOTE round %d: the probe queue stood empty for %lld slots and the probe left after %lld slots, "
                  "checked by idle_rule=1\n",
                  round, static_cast<long long>(idle), static_cast<long long>(wait));
    else if (wait <= age_limit && idle > age_limit)
      env.model().error("round %d: a probe arriving at a queue empty for %lld slots left after %lld slots, ahead of the "
                        "saturating higher tier and before it aged",
                        round, static_cast<long long>(idle), static_cast<long long>(wait));
    else if (wait <= age_limit)
      env.model().error("round %d: the probe left after %lld slots, before it aged, so the higher tier did not hold the "
                        "output and the guard was not exercised",
                        round, static_cast<long long>(wait));
    if (busy < 0.95)
      env.model().error("round %d: output %d carried a cell in only %.1f%% of the slots the probe waited", round, output,
                        100 * busy);
    env.run(20 * kSlot);
  }
  env.per_slot = nullptr;
  env.run_until([&] { return !env.access_busy(); }, 64, "last BUF_USED read");
  env.drain(drain_limit());
  env.on_departure = nullptr;
  env.check_buffers_free();
  return env.finish(false);
}

// multicast mix at a set output load, latency of every class from first beat in to the last copy's first beat out

int scenario_latency(Env& env, Options& options) {
  double output_load = options.number("output_load", 0.8);
  TrafficSpec spec;
  spec.multicast = options.number("multicast", 0.25);
  spec.fanout_min = options.integer("fanout_min", 2);
  spec.fanout_max = options.integer("fanout_max", 8);
  spec.groups = options.integer("groups", 64);
  spec.arrivals = options.text("arrivals", "bernoulli");
  int slots = options.integer("slots", 20000);
  int warmup = options.integer("warmup", 1000);
  double percentile = options.number("percentile", 0.99);
  double bound = options.number("bound", 40);
  int top_class = options.integer("top_class", kClasses - 1);
  if (!options.all_used() || !arrivals_known(env, spec.arrivals)) return 1;

  wait_sweep(env);
  Traffic traffic(env, spec);
  traffic.configure_groups();
  double fanout = 0;
  for (uint64_t bitmap : traffic.bitmaps()) fanout += __builtin_popcountll(bitmap);
  fanout /= static_cast<double>(traffic.bitmaps().size());
  double per_input = output_load / ((1 - spec.multicast) + spec.multicast * fanout);
  traffic.spec.load = std::min(1.0, per_input);
  env.set_rx_gap(0.0);
  env.set_tx_ready(1.0);

  int64_t first_slot = env.slot() + 1;
  int64_t window_start = -1;
  int64_t window_end = -1;
  env.per_slot = [&] {
    int64_t slot = env.slot() - first_slot;
    if (slot == warmup) window_start = env.cycle();
    if (slot == warmup + slots) window_end = env.cycle();
    if (window_end < 0) traffic.slot();
  };
  env.run_until([&] { return window_end >= 0; }, static_cast<int64_t>(warmup + slots + 4) * kSlot, "latency window");
  env.per_slot = nullptr;
  env.drain(drain_limit());

  std::vector<std::vector<double>> latency(kClasses);
  std::vector<uint64_t> lost(kClasses, 0);
  uint64_t copies = 0;
  for (size_t tag = 0; tag < env.model().record_count(); ++tag) {
    const CellRecord& cell = env.model().record(tag);
    if (cell.kind != CellKind::Good || cell.first_cycle < window_start || cell.first_cycle >= window_end) continue;
    if (cell.departed == 0 || !env.model().complete(cell)) {
      ++lost[cell.header.cls];
      continue;
    }
    int64_t last = 0;
    for (const Departure& departure : cell.departures) last = std::max(last, departure.cycle);
    latency[cell.header.cls].push_back(static_cast<double>(last - cell.first_cycle) / kSlot);
    copies += cell.departures.size();
  }

  auto rank = [&](std::vector<double>& values, double fraction) {
    if (values.empty()) return 0.0;
    std::sort(values.begin(), values.end());
    size_t index = static_cast<size_t>(std::ceil(fraction * values.size()));
    return values[std::min(values.size(), std::max<size_t>(index, 1)) - 1];
  };
  std::ostringstream classes;
  for (int cls = 0; cls < kClasses; ++cls) {
    char item[48];
    std::snprintf(item, sizeof item, " %d:%.1f", cls, rank(latency[cls], percentile));
    classes << item;
  }
  std::vector<double>& top = latency[top_class];
  double mean = 0;
  for (double value : top) mean += value;
  mean = top.empty() ? 0 : mean / top.size();
  double tail = rank(top, percentile);
  double measured_load = static_cast<double>(copies) / (static_cast<double>(slots) * kPorts);
  std::printf("RESULT %s build=%s output_load=%.3f (set %.2f) per_input=%.4f mean_group_fanout=%.2f top_class=%d cells=%zu "
              "lost=%llu mean=%.1f p%.0f=%.1f max=%.1f slots, bound %.0f\n",
              env.test_name.c_str(), kBuildName, measured_load, output_load, traffic.spec.load, fanout, top_class,
              top.size(), static_cast<unsigned long long>(lost[top_class]), mean, 100 * percentile, tail,
              top.empty() ? 0.0 : top.back(), bound);
  std::printf("RESULT %s p%.0f_by_class%s\n", env.test_name.c_str(), 100 * percentile, classes.str().c_str());

  if (top.size() < 1000)
    env.model().error("only %zu top-class cells were measured, too few for the percentile", top.size());
  if (lost[top_class] > 0)
    env.model().error("%llu top-class cells of the window were not delivered to every output",
                      static_cast<unsigned long long>(lost[top_class]));
  if (tail >= bound)
    env.model().error("the %.0fth-percentile latency of class %d is %.1f slots, the target is under %.0f",
                      100 * percentile, top_class, tail, bound);
  env.check_buffers_free();
  return env.finish(false);
}

}  // namespace mv
