#include "traffic.h"

#include <algorithm>

namespace mv {

void TrafficSpec::read(Options& options) {
  load = options.number("load", load);
  multicast = options.number("multicast", multicast);
  fanout_min = options.integer("fanout_min", fanout_min);
  fanout_max = options.integer("fanout_max", fanout_max);
  groups = options.integer("groups", groups);
  classes = options.integer("classes", classes);
  on_off = options.integer("on_off", on_off ? 1 : 0) != 0;
  peak = options.number("peak", peak);
  on_probability = options.number("on_probability", on_probability);
  off_probability = options.number("off_probability", off_probability);
  pattern = options.text("pattern", pattern);
  hot_output = options.integer("hot_output", hot_output);
  arrivals = options.text("arrivals", arrivals);
  ect = options.number("ect", ect);
  ce = options.number("ce", ce);
}

uint64_t random_bitmap(Random& random, int fanout) {
  fanout = std::min(fanout, kPorts);
  uint64_t bitmap = 0;
  int set = 0;
  while (set < fanout) {
    int port = random.below(kPorts);
    if (bitmap & (1ull << port)) continue;
    bitmap |= 1ull << port;
    ++set;
  }
  return bitmap;
}

Traffic::Traffic(Env& env, const TrafficSpec& traffic_spec)
    : spec(traffic_spec), env_(env), on_(kPorts, false), credit_(kPorts, 0.0), offered_by_input_(kPorts, 0) {
  double on_share = spec.on_probability / (spec.on_probability + spec.off_probability);
  for (int input = 0; input < kPorts; ++input) on_[input] = env_.random().chance(on_share);

  // periodic sources start at evenly spread phases so that they do not all arrive in one slot
  int active = 0;
  for (int input = 0; input < kPorts; ++input) active += (spec.inputs >> input) & 1;
  int rank = 0;
  for (int input = 0; input < kPorts; ++input)
    if ((spec.inputs >> input) & 1) credit_[input] = static_cast<double>(rank++) / std::max(active, 1);
}

double Traffic::input_load(int input) const {
  return input < static_cast<int>(spec.input_load.size()) ? spec.input_load[input] : spec.load;
}

void Traffic::configure_groups() {
  bitmaps_.clear();
  for (int group = 0; group < spec.groups; ++group) {
    int fanout = env_.random().range(spec.fanout_min, std::min(spec.fanout_max, kPorts));
    uint64_t bitmap = random_bitmap(env_.random(), fanout);
    bitmaps_.push_back(bitmap);
    env_.write_group(group, bitmap);
  }
}

Header Traffic::next_header(int input) {
  Random& random = env_.random();
  Header header;
  header.cls = random.below(spec.classes);
  header.length = random.range(1, kPayloadMax);
  header.flow = static_cast<uint16_t>(random.next());
  // no draw without the options, so that the traffic of the older cases is unchanged
  if (spec.ect > 0) header.ect = random.chance(spec.ect);
  if (spec.ce > 0) header.ce = random.chance(spec.ce);
  if (!bitmaps_.empty() && random.chance(spec.multicast)) {
    header.multicast = true;
    header.dest = random.below(static_cast<int>(bitmaps_.size()));
  } else if (spec.pattern == "hotspot") {
    header.dest = spec.hot_output;
  } else {
    header.dest = random.below(kPorts);
  }
  (void)input;
  return header;
}

bool Traffic::arrival(int input) {
  Random& random = env_.random();
  if (spec.on_off) {
    bool arrived = on_[input] && random.chance(spec.peak);
    if (on_[input]) on_[input] = !random.chance(spec.off_probability);
    else on_[input] = random.chance(spec.on_probability);
    return arrived;
  }
  if (spec.arrivals == "periodic") {
    credit_[input] += input_load(input);
    if (credit_[input] < 1.0) return false;
    credit_[input] -= 1.0;
    return true;
  }
  return random.chance(input_load(input));
}

void Traffic::slot() {
  for (int input = 0; input < kPorts; ++input) {
    if (!(spec.inputs & (1ull << input))) continue;
    if (!arrival(input)) continue;
    env_.send(input, next_header(input));
    ++offered_by_input_[input];
    ++offered_;
  }
}

}  // namespace mv
