#pragma once

#include <cstdint>
#include <string>
#include <vector>

#include "harness.h"
#include "options.h"

namespace mv {

// Bernoulli and ON-OFF sources, unicast or multicast through configured groups
struct TrafficSpec {
  double load = 0.5;
  double multicast = 0.0;
  int fanout_min = 2;
  int fanout_max = 8;
  int groups = 16;
  int classes = kClasses;
  bool on_off = false;
  double peak = 1.0;
  double on_probability = 0.1;
  double off_probability = 0.1;
  std::string pattern = "uniform";
  int hot_output = 0;
  uint64_t inputs = kPortMask;
  std::string arrivals = "bernoulli";
  std::vector<double> input_load;
  // chance that a cell arrives with ECT set, and with CE set
  double ect = 0.0;
  double ce = 0.0;

  void read(Options& options);
};

class Traffic {
 public:
  Traffic(Env& env, const TrafficSpec& spec);

  void configure_groups();
  void slot();
  uint64_t offered() const { return offered_; }
  uint64_t offered_from(int input) const { return offered_by_input_[input]; }
  double input_load(int input) const;
  const std::vector<uint64_t>& bitmaps() const { return bitmaps_; }
  TrafficSpec spec;

 private:
  Header next_header(int input);
  bool arrival(int input);

  Env& env_;
  std::vector<uint64_t> bitmaps_;
  std::vector<bool> on_;
  std::vector<double> credit_;
  std::vector<uint64_t> offered_by_input_;
  uint64_t offered_ = 0;
};

uint64_t random_bitmap(Random& random, int fanout);

}  // namespace mv
