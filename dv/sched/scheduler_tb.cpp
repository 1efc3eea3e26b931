#include <cstdio>
#include <cstdlib>
#include <algorithm>
#include <cmath>
#include <cstring>
#include <deque>
#include <fstream>
#include <functional>
#include <iostream>
#include <memory>
#include <random>
#include <sstream>
#include <string>
#include <type_traits>
#include <vector>

#include "Vmv_sched_tb_top.h"
#include "scheduler_model.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace {

constexpr int kLastKeySample = 3 + 5 * 2;
constexpr int kResetCycles = 4;
constexpr size_t kReportedFailures = 5;
constexpr int kLaneQueues = 64;
constexpr uint32_t kAgeBit = 1u << 18;
constexpr int kTierShift = 15;

uint32_t class_key(int tier, uint32_t length) { return (static_cast<uint32_t>(tier) << kTierShift) | length; }

bool bit(uint32_t mask, int index) { return (mask >> index) & 1u; }

int popcount(uint32_t mask) { return __builtin_popcount(mask); }

// packed port images as 32-bit words
class Words {
 public:
  explicit Words(int bits = 0) : data_((bits + 31) / 32 + 1, 0) {}

  void put(int lo, int width, uint32_t value) {
    int word = lo >> 5, shift = lo & 31;
    uint64_t mask = ((width >= 32) ? 0xffffffffull : ((1ull << width) - 1)) << shift;
    uint64_t bits = (static_cast<uint64_t>(value) << shift) & mask;
    data_[word] = (data_[word] & ~static_cast<uint32_t>(mask)) | static_cast<uint32_t>(bits);
    if (shift + width > 32)
      data_[word + 1] = (data_[word + 1] & ~static_cast<uint32_t>(mask >> 32)) | static_cast<uint32_t>(bits >> 32);
  }

  uint32_t get(int lo, int width) const {
    uint64_t pair = data_[lo >> 5];
    if ((lo >> 5) + 1 < static_cast<int>(data_.size()))
      pair |= static_cast<uint64_t>(data_[(lo >> 5) + 1]) << 32;
    pair >>= (lo & 31);
    return static_cast<uint32_t>(pair & ((width >= 32) ? 0xffffffffull : ((1ull << width) - 1)));
  }

  std::vector<uint32_t>& data() { return data_; }
  const std::vector<uint32_t>& data() const { return data_; }

 private:
  std::vector<uint32_t> data_;
};

template <std::size_t W>
void store(VlWide<W>& port, const Words& words) {
  for (std::size_t k = 0; k < W; ++k) port[k] = words.data()[k];
}

template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
void store(T& port, const Words& words) {
  uint64_t value = words.data()[0] | (static_cast<uint64_t>(words.data()[1]) << 32);
  port = static_cast<T>(value);
}

template <std::size_t W>
Words load(const VlWide<W>& port) {
  Words words(static_cast<int>(W * 32));
  for (std::size_t k = 0; k < W; ++k) words.data()[k] = port[k];
  return words;
}

template <typename T, typename = std::enable_if_t<std::is_integral_v<T>>>
Words load(const T& port) {
  Words words(64);
  uint64_t value = static_cast<uint64_t>(port);
  words.data()[0] = static_cast<uint32_t>(value);
  words.data()[1] = static_cast<uint32_t>(value >> 32);
  return words;
}

struct Options {
  std::string test = "live";
  uint64_t seed = 1;
  int slots = 0;
  int matrices = 10000;
  std::string report;
  std::string matrix_file;
  bool model_only = false;
  int snapshot_phase = 3;
  int key_lag = -1;
  std::string coverage_file;
};

struct Knobs {
  bool queue_lengths = false;
  int len_max = 3;
  double len_zero = 0.4;
  double arrival = 0.1;
  bool live_keys = true;
  int key_hold = 40;
  double key_small = 0.5;
  double ext_density = 0.3;
  double credit_return = 0.3;
  double enable_flip = 0.02;
  double fence_flip = 0.01;
};

class Bench {
 public:
  explicit Bench(const Options& options);
  int run();

 private:
  using Hook = std::function<void(int phase, uint64_t slot)>;

  bool start();
  bool cycles(uint64_t slots, const Hook& drive, const Hook& observe);
  void fail(const std::string& text);
  std::string where(uint64_t slot, int phase) const;

  uint32_t random_key();
  uint32_t random_mask(double density);
  void random_keys();
  void random_stimulus(const Knobs& knobs, int phase, uint64_t slot);
  void return_credits(double probability, uint32_t allowed);
  void set_queue(int i, int j, int64_t cells) { queue_[i * n_ + j] = cells; }
  uint32_t& key(int i, int j) { return in_.voq_key[i * n_ + j]; }

  bool test_random(const Knobs& knobs, uint64_t slots);
  bool test_one_cell();
  bool test_len_pend();
  bool test_credit();
  bool test_extension();
  bool test_fence();
  bool test_disable();
  bool test_target();
  bool test_share(bool equal_keys, int busy_queues);
  bool test_age_claim();
  bool test_age_accept();
  bool test_age_extend();
  bool test_second_bind();

  bool override_cleared(int64_t served_slot, int phase, uint64_t slot) const;
  void expect_sequence(const char* what, const std::vector<int>& seen, const std::vector<int>& expected);

  Options options_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmv_sched_tb_top> top_;
  SchedulerParams params_;
  std::unique_ptr<SchedulerModel> model_;
  std::mt19937_64 rng_;

  int n_ = 0;
  int s_ = 0;
  int l_ = 0;
  int e_ = 0;
  int len_width_ = 0;
  int key_width_ = 0;
  int cfg_other_width_ = 0;
  uint64_t cycle_ = 0;

  CycleInputs in_;
  Words cfg_other_;
  bool queue_mode_ = false;
  std::vector<int64_t> queue_;
  std::vector<int> outstanding_;
  std::vector<uint32_t> expected_commit_;
  std::vector<uint32_t> served_last_slot_;
  bool stop_on_mismatch_ = true;
  int mismatches_ = 0;

  MatchView seen_match_;
  CommitView seen_commit_;
  std::vector<std::string> failures_;
};

Bench::Bench(const Options& options) : options_(options), rng_(options.seed) {
  context_ = std::make_unique<VerilatedContext>();
  context_->randReset(2);
  context_->randSeed(static_cast<int>(options.seed & 0x7fffffff));
  top_ = std::make_unique<Vmv_sched_tb_top>(context_.get());
}

void Bench::fail(const std::string& text) {
  failures_.push_back(text);
  if (failures_.size() > kReportedFailures) return;
  std::cout << "FAIL " << options_.test << ": " << text << "\n";
  if (!options_.report.empty()) {
    std::ofstream report(options_.report, std::ios::app);
    report << "build N=" << n_ << " S=" << s_ << " L=" << l_ << " test " << options_.test
           << " seed " << options_.seed << ": " << text << "\n";
  }
}

std::string Bench::where(uint64_t slot, int phase) const {
  std::ostringstream os;
  os << "slot " << slot << " cycle " << cycle_ << " phase " << phase;
  return os.str();
}

bool Bench::start() {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->eval();
  n_ = top_->build_ports;
  s_ = top_->build_slot_cycles;
  l_ = top_->build_engines;
  e_ = top_->build_egress_cells;
  len_width_ = top_->build_len_width;
  key_width_ = top_->build_key_width;
  if (n_ < 2 || n_ > 32 || key_width_ != 19 || s_ < 4) {
    fail("unexpected build constants");
    return false;
  }
  if (top_->build_phase_snapshot != static_cast<unsigned>(options_.snapshot_phase))
    std::cout << "note: model snapshot phase " << options_.snapshot_phase
              << ", package PhSnapshot " << top_->build_phase_snapshot << "\n";

  params_.ports = n_;
  params_.slot_cycles = s_;
  params_.latency = l_;
  params_.egress_cells = e_;
  params_.phase_snapshot = options_.snapshot_phase;
  params_.key_width = key_width_;
  model_ = std::make_unique<SchedulerModel>(params_);

  in_.voq_len.assign(n_ * n_, 0);
  in_.voq_key.assign(n_ * n_, 0);
  in_.ext_cand.assign(n_, 0);
  in_.fenced = 0;
  in_.out_enable = n_ == 32 ? 0xffffffffu : ((1u << n_) - 1);
  in_.credit_return = 0;
  queue_.assign(n_ * n_, 0);
  outstanding_.assign(n_, 0);
  expected_commit_.assign(n_, 0);
  served_last_slot_.assign(n_, 0);

  // unused configuration fields get fixed random contents
  cfg_other_width_ = top_->build_cfg_other_width;
  cfg_other_ = Words(cfg_other_width_);
  for (int lo = 0; lo < cfg_other_width_; lo += 16)
    cfg_other_.put(lo, std::min(16, cfg_other_width_ - lo), static_cast<uint32_t>(rng_()));
  store(top_->cfg_other, cfg_other_);

  for (int k = 0; k < kResetCycles; ++k) {
    top_->clk = 0;
    top_->eval();
    top_->clk = 1;
    top_->eval();
  }
  top_->clk = 0;
  top_->rst_n = 1;
  cycle_ = 0;
  return true;
}

uint32_t Bench::random_key() {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  return unit(rng_) < 0.5 ? static_cast<uint32_t>(rng_() & 3u)
                          : static_cast<uint32_t>(rng_() & ((1u << key_width_) - 1));
}

uint32_t Bench::random_mask(double density) {
  std::bernoulli_distribution pick(density);
  uint32_t mask = 0;
  for (int k = 0; k < n_; ++k)
    if (pick(rng_)) mask |= 1u << k;
  return mask;
}

void Bench::random_keys() {
  for (auto& value : in_.voq_key) value = random_key();
}

void Bench::return_credits(double probability, uint32_t allowed) {
  std::bernoulli_distribution pick(probability);
  in_.credit_return = 0;
  for (int j = 0; j < n_; ++j)
    if (bit(allowed, j) && outstanding_[j] > 0 && pick(rng_)) in_.credit_return |= 1u << j;
}

bool Bench::cycles(uint64_t slots, const Hook& drive, const Hook& observe) {
  uint64_t end = cycle_ + slots * s_;
  for (; cycle_ < end; ++cycle_) {
    int phase = static_cast<int>(cycle_ % s_);
    uint64_t slot = cycle_ / s_;

    // dequeues of the last slot are visible from PhMatch
    if (phase == params_.phase_match) {
      if (queue_mode_) {
        for (int i = 0; i < n_; ++i)
          for (int j = 0; j < n_; ++j) {
            if (!bit(served_last_slot_[i], j)) continue;
            if (queue_[i * n_ + j] <= 0) {
              fail(where(slot, phase) + ": VOQ (" + std::to_string(i) + "," + std::to_string(j) +
                   ") served a cell it did not hold");
              return false;
            }
            --queue_[i * n_ + j];
          }
      }
      served_last_slot_.assign(n_, 0);
      expected_commit_.assign(n_, 0);
    }

    in_.credit_return = 0;
    drive(phase, slot);
    in_.slot_count = static_cast<uint32_t>(slot & 0xffff);

    int64_t len_limit = (int64_t{1} << len_width_) - 1;
    if (queue_mode_)
      for (int k = 0; k < n_ * n_; ++k)
        in_.voq_len[k] = static_cast<uint32_t>(std::min(queue_[k], len_limit));
    if (phase == params_.phase_snapshot)
      for (int i = 0; i < n_; ++i)
        for (int j = 0; j < n_; ++j)
          if (bit(expected_commit_[i], j) && in_.voq_len[i * n_ + j] == 0)
            in_.voq_len[i * n_ + j] = 1;
    for (int j = 0; j < n_; ++j)
      if (bit(in_.credit_return, j)) {
        if (outstanding_[j] <= 0) {
          fail(where(slot, phase) + ": stimulus returned a credit never taken");
          return false;
        }
        --outstanding_[j];
      }

    // drive and evaluate
    if (!options_.model_only) {
      Words len(n_ * n_ * len_width_), key(n_ * n_ * key_width_), ext(n_ * n_);
      for (int k = 0; k < n_ * n_; ++k) {
        len.put(k * len_width_, len_width_, in_.voq_len[k]);
        key.put(k * key_width_, key_width_, in_.voq_key[k]);
      }
      for (int i = 0; i < n_; ++i) ext.put(i * n_, n_, in_.ext_cand[i]);
      store(top_->voq_len, len);
      store(top_->voq_key, key);
      store(top_->ext_cand, ext);
      top_->fenced = in_.fenced;
      top_->cfg_out_enable = in_.out_enable;
      top_->credit_return = in_.credit_return;
      top_->clk = 0;
      top_->eval();

      if (top_->phase != static_cast<unsigned>(phase) ||
          top_->slot_count != static_cast<unsigned>(slot & 0xffff) ||
          top_->slot_start != (phase == 0 ? 1u : 0u)) {
        fail(where(slot, phase) + ": slot timer out of step");
        return false;
      }
    }

    model_->step(cycle_, in_);

    int width = n_ > 1 ? 32 - __builtin_clz(static_cast<uint32_t>(n_ - 1)) : 1;
    if (model_->match_due) {
      if (options_.model_only) {
        seen_match_ = model_->match;
      } else {
        Words out = load(top_->match_out);
        seen_match_.valid = static_cast<uint32_t>(top_->match_valid);
        seen_match_.out.assign(n_, 0);
        for (int i = 0; i < n_; ++i) seen_match_.out[i] = static_cast<int>(out.get(i * width, width));
      }
      if (!(seen_match_ == model_->match)) {
        ++mismatches_;
        fail(where(slot, phase) + ": match expected [" + model_->match.text() + "] seen [" +
             seen_match_.text() + "]");
        if (stop_on_mismatch_) return false;
      }
    }
    if (model_->commit_due) {
      if (options_.model_only) {
        seen_commit_ = model_->commit;
      } else {
        Words bitmap = load(top_->commit_bitmap), src = load(top_->src);
        seen_commit_.valid = static_cast<uint32_t>(top_->commit_valid);
        seen_commit_.src_valid = static_cast<uint32_t>(top_->src_valid);
        seen_commit_.bitmap.assign(n_, 0);
        seen_commit_.src.assign(n_, 0);
        for (int i = 0; i < n_; ++i) seen_commit_.bitmap[i] = bitmap.get(i * n_, n_);
        for (int j = 0; j < n_; ++j) seen_commit_.src[j] = static_cast<int>(src.get(j * width, width));
      }
      if (!(seen_commit_ == model_->commit)) {
        ++mismatches_;
        fail(where(slot, phase) + ": commit expected [" + model_->commit.text() + "] seen [" +
             seen_commit_.text() + "]");
        if (stop_on_mismatch_) return false;
      }
      for (int i = 0; i < n_; ++i) {
        expected_commit_[i] = bit(model_->commit.valid, i) ? model_->commit.bitmap[i] : 0;
        served_last_slot_[i] = bit(seen_commit_.valid, i) ? seen_commit_.bitmap[i] : 0;
      }
      for (int j = 0; j < n_; ++j) {
        if (!bit(seen_commit_.src_valid, j)) continue;
        if (++outstanding_[j] > e_) {
          fail(where(slot, phase) + ": output " + std::to_string(j) + " sent a cell with no egress room");
          return false;
        }
      }
    }

    observe(phase, slot);
    if (!failures_.empty() && stop_on_mismatch_) return false;

    if (!options_.model_only) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
    }
  }
  return true;
}

void Bench::random_stimulus(const Knobs& knobs, int phase, uint64_t slot) {
  std::uniform_real_distribution<double> unit(0.0, 1.0);
  if (phase == 0) {
    if (unit(rng_) < knobs.enable_flip) in_.out_enable ^= 1u << (rng_() % n_);
    if (unit(rng_) < knobs.fence_flip) in_.fenced ^= 1u << (rng_() % n_);
  }

  if (knobs.live_keys || (phase == 0 && slot % knobs.key_hold == 0)) random_keys();

  if (knobs.queue_lengths) {
    if (phase == 1)
      for (auto& cells : queue_)
        if (unit(rng_) < knobs.arrival) ++cells;
  } else {
    std::uniform_int_distribution<int> cells(1, knobs.len_max);
    for (auto& value : in_.voq_len) value = unit(rng_) < knobs.len_zero ? 0 : cells(rng_);
  }

  for (auto& mask : in_.ext_cand) mask = random_mask(knobs.ext_density);
  return_credits(knobs.credit_return, ~0u);
}

bool Bench::test_random(const Knobs& knobs, uint64_t slots) {
  queue_mode_ = knobs.queue_lengths;
  random_keys();
  uint64_t matched = 0, extended = 0;
  bool ok = cycles(
      slots, [&](int phase, uint64_t slot) { random_stimulus(knobs, phase, slot); },
      [&](int phase, uint64_t) {
        if (phase != params_.phase_commit) return;
        matched += popcount(seen_commit_.valid);
        extended += popcount(seen_commit_.src_valid) - popcount(seen_commit_.valid);
      });
  std::cout << options_.test << ": " << slots << " slots, " << matched << " matched pairs, " << extended
            << " extensions\n";
  if (ok && (matched == 0 || (knobs.ext_density > 0 && extended == 0)))
    fail("stimulus produced no matches or no extensions");
  return ok && failures_.empty();
}

// one cell at (3,5) under a lighter long queue at (4,5)
bool Bench::test_one_cell() {
  queue_mode_ = true;
  const int hot = 3, other = 4, out = 5;
  set_queue(other, out, 1000);
  const std::vector<uint64_t> arrivals = {7, 8, 30};
  std::vector<uint64_t> expected_slots;
  for (uint64_t slot : arrivals) expected_slots.push_back(slot + l_);
  std::vector<uint64_t> seen_slots;

  bool ok = cycles(
      50,
      [&](int phase, uint64_t slot) {
        random_keys();
        key(hot, out) = 500000;
        key(other, out) = 1000;
        if (phase == 1)
          for (uint64_t arrival : arrivals)
            if (slot == arrival) ++queue_[hot * n_ + out];
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < static_cast<uint64_t>(l_)) return;
        for (int i = 0; i < n_; ++i) {
          uint32_t bitmap = bit(seen_commit_.valid, i) ? seen_commit_.bitmap[i] : 0;
          uint32_t allowed = (i == hot || i == other) ? (1u << out) : 0;
          if (bitmap & ~allowed) fail(where(slot, phase) + ": commit on an empty VOQ of input " + std::to_string(i));
        }
        if (!bit(seen_commit_.src_valid, out)) {
          fail(where(slot, phase) + ": output 5 idle with cells waiting");
          return;
        }
        if (seen_commit_.src[out] == hot) seen_slots.push_back(slot);
      });
  if (ok && seen_slots != expected_slots) {
    std::ostringstream os;
    os << "VOQ (3,5) committed in slots";
    for (uint64_t slot : seen_slots) os << " " << slot;
    os << ", expected";
    for (uint64_t slot : expected_slots) os << " " << slot;
    fail(os.str());
  }
  return ok && failures_.empty();
}

// a VOQ of two cells is reserved by two engines and skipped by the third
bool Bench::test_len_pend() {
  queue_mode_ = true;
  const int input = 2, hot = 6, cold = 1;
  set_queue(input, hot, 2);
  set_queue(input, cold, 1000);
  std::vector<int> seen;

  bool ok = cycles(
      6 + l_,
      [&](int, uint64_t) {
        random_keys();
        key(input, hot) = 400000;
        key(input, cold) = 1000;
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < static_cast<uint64_t>(l_)) return;
        for (int i = 0; i < n_; ++i)
          if (i != input && bit(seen_commit_.valid, i)) fail(where(slot, phase) + ": commit on an empty input");
        if (!bit(seen_commit_.valid, input) || popcount(seen_commit_.bitmap[input]) != 1) {
          fail(where(slot, phase) + ": input 2 not committed to a single output");
          return;
        }
        seen.push_back(__builtin_ctz(seen_commit_.bitmap[input]));
      });
  std::vector<int> expected = {hot, hot};
  while (expected.size() < seen.size()) expected.push_back(cold);
  if (ok && seen != expected) {
    std::ostringstream os;
    os << "input 2 outputs by slot from " << l_ << ":";
    for (int j : seen) os << " " << j;
    os << ", expected 6 6 then 1";
    fail(os.str());
  }
  return ok && failures_.empty();
}

// output 4 runs out of credit, input 0 falls back to output 5
bool Bench::test_credit() {
  queue_mode_ = true;
  const int out = 4, spare = 5, returned = 10;
  for (int i = 0; i < n_; ++i) set_queue(i, out, 1000);
  set_queue(0, spare, 1000);
  const uint64_t refill_slot = e_ + 3 * l_ + 10;
  const uint64_t total_slots = refill_slot + 4 * l_ + 20;

  int sent = 0, sent_before_refill = -1, refunds = 0;
  int64_t exhausted_slot = -1;
  bool ok = cycles(
      total_slots,
      [&](int, uint64_t slot) {
        for (int i = 0; i < n_; ++i) {
          key(i, out) = 300000 + static_cast<uint32_t>(rng_() % 1000);
          key(i, spare) = 1;
        }
        return_credits(1.0, ~(1u << out));
        if (slot >= refill_slot && refunds < returned && outstanding_[out] > 0) {
          in_.credit_return |= 1u << out;
          ++refunds;
        }
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit) return;
        if (slot == refill_slot) sent_before_refill = sent;
        if (bit(seen_commit_.src_valid, out) && ++sent == e_) exhausted_slot = static_cast<int64_t>(slot);
        bool quiet = exhausted_slot >= 0 && static_cast<int64_t>(slot) > exhausted_slot && slot < refill_slot;
        if (quiet && (!bit(seen_commit_.valid, 0) || seen_commit_.bitmap[0] != (1u << spare)))
          fail(where(slot, phase) + ": input 0 not moved to output 5 while output 4 has no credit");
      });
  if (ok && sent_before_refill != e_)
    fail("output 4 took " + std::to_string(sent_before_refill) + " cells before any credit return, expected " +
         std::to_string(e_));
  if (ok && sent != e_ + returned)
    fail("output 4 took " + std::to_string(sent) + " cells in all, expected " + std::to_string(e_ + returned));
  return ok && failures_.empty();
}

// extension of output 5 rotates over three matched candidates
bool Bench::test_extension() {
  queue_mode_ = false;
  const int ext_out = 5, empty_out = 4, off_out = 6;
  const std::vector<int> inputs = {1, 2, n_ - 2};
  const std::vector<int> primary = {0, 3, n_ - 1};
  in_.out_enable &= ~(1u << off_out);
  uint64_t extensions = 0;

  bool ok = cycles(
      3 * n_ + l_ + 2,
      [&](int, uint64_t) {
        random_keys();
        std::fill(in_.voq_len.begin(), in_.voq_len.end(), 0);
        std::fill(in_.ext_cand.begin(), in_.ext_cand.end(), 0);
        for (size_t k = 0; k < inputs.size(); ++k) {
          int i = inputs[k];
          in_.voq_len[i * n_ + primary[k]] = 1000;
          in_.voq_len[i * n_ + ext_out] = 1000;
          key(i, primary[k]) = 300000;
          key(i, ext_out) = 10;
          in_.ext_cand[i] = (1u << ext_out) | (1u << primary[k]);
        }
        in_.ext_cand[2] |= 1u << empty_out;
        in_.voq_len[1 * n_ + off_out] = 1000;
        in_.ext_cand[1] |= 1u << off_out;
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < static_cast<uint64_t>(l_)) return;
        int start = static_cast<int>(slot % n_);
        int winner = -1;
        for (int k = 0; k < n_ && winner < 0; ++k)
          for (int i : inputs)
            if (i == (start + k) % n_) winner = i;
        for (size_t k = 0; k < inputs.size(); ++k) {
          int i = inputs[k];
          uint32_t expected = (1u << primary[k]) | (i == winner ? (1u << ext_out) : 0u);
          uint32_t seen = bit(seen_commit_.valid, i) ? seen_commit_.bitmap[i] : 0;
          if (seen != expected) {
            std::ostringstream os;
            os << where(slot, phase) << ": input " << i << " bitmap 0x" << std::hex << seen << " expected 0x"
               << expected;
            fail(os.str());
          }
        }
        if (bit(seen_commit_.src_valid, ext_out)) ++extensions;
      });
  if (ok && extensions == 0) fail("no extension seen");
  return ok && failures_.empty();
}

// inputs fenced from the start and in mid-run are never matched
bool Bench::test_fence() {
  Knobs knobs;
  knobs.fence_flip = 0;
  knobs.enable_flip = 0;
  in_.fenced = (1u << 1) | (1u << 3);
  uint32_t fenced_at_match = 0;
  uint64_t matched = 0;
  bool ok = cycles(
      160,
      [&](int phase, uint64_t slot) {
        if (phase == 0 && slot == 40) in_.fenced |= 1u << (n_ - 2);
        if (phase == 0 && slot == 80) in_.fenced |= 1u;
        random_stimulus(knobs, phase, slot);
      },
      [&](int phase, uint64_t slot) {
        if (phase == params_.phase_match) {
          fenced_at_match = in_.fenced;
          if (seen_match_.valid & in_.fenced) fail(where(slot, phase) + ": fenced input matched");
        }
        if (phase == params_.phase_commit) {
          matched += popcount(seen_commit_.valid);
          if (seen_commit_.valid & fenced_at_match) fail(where(slot, phase) + ": fenced input committed");
          for (int j = 0; j < n_; ++j)
            if (bit(seen_commit_.src_valid, j) && bit(fenced_at_match, seen_commit_.src[j]))
              fail(where(slot, phase) + ": output sourced from a fenced input");
        }
      });
  if (ok && matched == 0) fail("no matches");
  return ok && failures_.empty();
}

// outputs disabled in mid-run leave every commit from that slot on
bool Bench::test_disable() {
  Knobs knobs;
  knobs.fence_flip = 0;
  knobs.enable_flip = 0;
  knobs.len_zero = 0.1;
  uint64_t before = 0, after_enable = 0;
  bool ok = cycles(
      200,
      [&](int phase, uint64_t slot) {
        if (phase == 0 && slot == 40) in_.out_enable &= ~(1u << 2);
        if (phase == 0 && slot == 80) in_.out_enable &= ~(1u << 5);
        if (phase == 0 && slot == 120) in_.out_enable |= 1u << 2;
        random_stimulus(knobs, phase, slot);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_match && phase != params_.phase_commit) return;
        uint32_t disabled = ~in_.out_enable;
        uint32_t used = 0;
        if (phase == params_.phase_match) {
          for (int i = 0; i < n_; ++i)
            if (bit(seen_match_.valid, i)) used |= 1u << seen_match_.out[i];
        } else {
          used = seen_commit_.src_valid;
          for (int i = 0; i < n_; ++i)
            if (bit(seen_commit_.valid, i)) used |= seen_commit_.bitmap[i];
          if (slot < 40 && bit(used, 2)) ++before;
          if (slot >= 120 + static_cast<uint64_t>(l_) && bit(used, 2)) ++after_enable;
        }
        if (used & disabled) fail(where(slot, phase) + ": disabled output served");
      });
  if (ok && (before == 0 || after_enable == 0)) fail("output 2 never served while enabled");
  return ok && failures_.empty();
}

// one engine sees each matrix from its first grant to its last accept
bool Bench::test_target() {
  queue_mode_ = false;
  stop_on_mismatch_ = false;
  const int hold = ((kLastKeySample + s_ - 1) / s_) * s_;
  const int count = options_.matrices;
  const uint64_t first_t0 = 2 * s_ + params_.phase_snapshot;

  std::vector<uint32_t> matrices(static_cast<size_t>(count) * n_ * n_);
  std::vector<int32_t> matchings(static_cast<size_t>(count) * n_, -1);
  std::vector<uint8_t> recorded(count, 0);
  for (auto& value : matrices) value = static_cast<uint32_t>(rng_() & ((1u << key_width_) - 1));
  std::fill(in_.voq_len.begin(), in_.voq_len.end(), 1000);

  uint64_t last_commit_slot = (first_t0 + static_cast<uint64_t>(count - 1) * hold) / s_ + l_;
  random_keys();
  bool ok = cycles(
      last_commit_slot + 1,
      [&](int, uint64_t) {
        if (cycle_ > first_t0 && (cycle_ - first_t0 - 1) % hold == 0) {
          uint64_t index = (cycle_ - first_t0 - 1) / hold;
          if (index < static_cast<uint64_t>(count))
            std::copy_n(matrices.begin() + index * n_ * n_, n_ * n_, in_.voq_key.begin());
        }
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_match) return;
        uint64_t start_cycle = (slot - l_) * s_ + params_.phase_snapshot;
        if (slot < static_cast<uint64_t>(l_) || start_cycle < first_t0 || (start_cycle - first_t0) % hold) return;
        uint64_t index = (start_cycle - first_t0) / hold;
        if (index >= static_cast<uint64_t>(count)) return;
        recorded[index] = 1;
        for (int i = 0; i < n_; ++i)
          if (bit(seen_match_.valid, i)) matchings[index * n_ + i] = seen_match_.out[i];
      });

  int missing = 0;
  for (uint8_t flag : recorded) missing += flag ? 0 : 1;
  if (missing) fail(std::to_string(missing) + " matrices without a recorded matching");
  if (mismatches_) fail(std::to_string(mismatches_) + " model mismatches in the target run");

  std::ofstream file(options_.matrix_file, std::ios::binary);
  if (!file) {
    fail("cannot write " + options_.matrix_file);
    return false;
  }
  int32_t header[2] = {count, n_};
  file.write(reinterpret_cast<const char*>(header), sizeof(header));
  for (int m = 0; m < count; ++m) {
    file.write(reinterpret_cast<const char*>(&matrices[static_cast<size_t>(m) * n_ * n_]), n_ * n_ * 4);
    file.write(reinterpret_cast<const char*>(&matchings[static_cast<size_t>(m) * n_]), n_ * 4);
  }
  std::cout << "target: " << count << " matrices, " << cycle_ << " cycles\n";
  return ok && failures_.empty();
}

// every other input backlogged into output 0 at equal periodic rates, the
// keys as old as the weight generator's event lag with busy_queues per lane,
// and each served queue revisited in the first event cycle after its dequeue
bool Bench::test_share(bool equal_keys, int busy_queues) {
  queue_mode_ = true;
  const int hot = 0;
  const int inputs = n_ - 1;
  const uint64_t warmup = 2000;
  const uint64_t window = 10000;
  const uint64_t windows = options_.slots > 0 ? (static_cast<uint64_t>(options_.slots) + window - 1) / window : 4;
  const int lag = options_.key_lag >= 0 ? options_.key_lag : (busy_queues + s_ - 3) / (s_ - 2) + 3;
  const double offered = 1.24;
  const double rate = offered / inputs;
  const double tolerance = 0.05;

  // keys as the weight generator forms them, from lengths lag slots old
  auto length_key = [&](int64_t cells) -> uint32_t {
    if (cells <= 0) return 0;
    double level = 1024.0 * std::log2(static_cast<double>(cells) / rate);
    return static_cast<uint32_t>(std::min(level, 32767.0));
  };

  std::uniform_real_distribution<double> unit(0.0, 1.0);
  std::vector<double> arrival_phase(n_, 0.0);
  for (int i = 0; i < n_; ++i) {
    arrival_phase[i] = unit(rng_);
    if (i != hot) set_queue(i, hot, 80 + static_cast<int64_t>(rng_() % 32));
  }
  std::deque<std::vector<int64_t>> history;

  // a head change reaches the lane one cycle after the dequeue and is visited
  // in the next phase 1, whose length sample and VOQ key follow 8 and 16 cycles
  // after the visit
  const int dequeue_phase = 3;
  const int served_phase = 1;
  const uint64_t sample_delay = 8;
  const uint64_t key_delay = 16;
  struct Visit {
    uint64_t sample = 0;
    int64_t cells = -1;
  };
  std::vector<std::deque<Visit>> visits(n_);
  std::vector<Visit> landed(n_);

  std::vector<uint64_t> served(n_ * windows, 0);
  std::vector<uint64_t> busy(windows, 0);
  int64_t shortest = queue_[1 * n_ + hot];

  bool ok = cycles(
      warmup + windows * window,
      [&](int phase, uint64_t slot) {
        const uint64_t now = slot * s_ + static_cast<uint64_t>(phase);
        if (phase == params_.phase_match) {
          history.push_back(queue_);
          if (history.size() > static_cast<size_t>(lag) + 1) history.pop_front();
        }
        if (phase == 1)
          for (int i = 0; i < n_; ++i) {
            if (i == hot) continue;
            arrival_phase[i] += rate;
            if (arrival_phase[i] >= 1.0) {
              arrival_phase[i] -= 1.0;
              ++queue_[i * n_ + hot];
            }
          }

        // served visits
        for (int i = 0; i < n_; ++i) {
          for (Visit& visit : visits[i])
            if (visit.sample == now) visit.cells = queue_[i * n_ + hot];
          while (!visits[i].empty() && visits[i].front().sample + key_delay - sample_delay <= now) {
            landed[i] = visits[i].front();
            visits[i].pop_front();
          }
        }

        // the newer of the served visit and the rotating lag
        const int64_t history_slot = static_cast<int64_t>(slot) - static_cast<int64_t>(history.size()) + 1;
        const int64_t history_sample = history_slot * s_ + params_.phase_match;
        for (int i = 0; i < n_; ++i) {
          int64_t cells = history.front()[i * n_ + hot];
          if (landed[i].cells >= 0 && static_cast<int64_t>(landed[i].sample) > history_sample) cells = landed[i].cells;
          key(i, hot) = equal_keys ? (cells > 0 ? 20000u : 0u) : length_key(cells);
        }
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase == params_.phase_commit && bit(seen_commit_.src_valid, hot)) {
          uint64_t head = slot * s_ + dequeue_phase + 1;
          uint64_t visit = head + 1;
          while (static_cast<int>(visit % s_) != served_phase) ++visit;
          visits[seen_commit_.src[hot]].push_back({visit + sample_delay, -1});
        }
        if (slot < warmup) return;
        if (phase == params_.phase_match)
          for (int i = 0; i < n_; ++i)
            if (i != hot) shortest = std::min(shortest, queue_[i * n_ + hot]);
        if (phase != params_.phase_commit || !bit(seen_commit_.src_valid, hot)) return;
        uint64_t index = (slot - warmup) / window;
        ++busy[index];
        ++served[index * n_ + seen_commit_.src[hot]];
      });
  if (!ok) return false;

  // each window on its own
  double worst = 0;
  for (uint64_t index = 0; index < windows; ++index) {
    double window_worst = 0;
    std::ostringstream os;
    for (int i = 0; i < n_; ++i) {
      if (i == hot) continue;
      uint64_t cells = served[index * n_ + i];
      double share = busy[index] ? static_cast<double>(cells) / static_cast<double>(busy[index]) : 0.0;
      window_worst = std::max(window_worst, std::fabs(share * inputs - 1.0));
      os << " " << cells;
    }
    worst = std::max(worst, window_worst);
    std::cout << options_.test << ": window " << index << " cells per input" << os.str() << ", worst share error "
              << 100 * window_worst << "%\n";
    if (served[index * n_ + hot] != 0) fail("output 0 served from its own input, which holds no cells for it");
    if (busy[index] < window)
      fail("output 0 idle in " + std::to_string(window - busy[index]) + " backlogged slots of window " +
           std::to_string(index));
  }
  std::cout << options_.test << ": " << windows << " windows of " << window << " slots, key lag " << lag
            << " slots, shortest queue " << shortest << ", worst share error " << 100 * worst << "%\n";
  if (shortest <= l_) fail("an input fell to " + std::to_string(shortest) + " cells, so it was not backlogged");
  if (worst > tolerance) {
    std::ostringstream text;
    text << "an input's share is " << 100 * worst << "% away from 1/" << inputs;
    fail(text.str());
  }
  return failures_.empty();
}

// the head change of a cell served in slot t clears its override in PhBind of slot t+1
bool Bench::override_cleared(int64_t served_slot, int phase, uint64_t slot) const {
  if (served_slot < 0) return false;
  int64_t now = static_cast<int64_t>(slot);
  return now > served_slot + 1 || (now == served_slot + 1 && phase >= params_.phase_bind);
}

void Bench::expect_sequence(const char* what, const std::vector<int>& seen, const std::vector<int>& expected) {
  if (seen == expected) return;
  std::ostringstream os;
  os << what << " seen";
  for (int value : seen) os << " " << value;
  os << ", expected";
  for (int value : expected) os << " " << value;
  fail(os.str());
}

// inputs 1 and 2 age on output 0 together, input 5 keeps it busy on tier 7
bool Bench::test_age_claim() {
  queue_mode_ = true;
  const int out = 0, first = 1, second = 2, busy = 5;
  const uint64_t start = 4, watched = 10;
  int64_t served_first = -1, served_second = -1;
  std::vector<int> sources;

  bool ok = cycles(
      start + l_ + watched,
      [&](int phase, uint64_t slot) {
        if (slot == start && phase == 0) {
          set_queue(first, out, 1);
          set_queue(second, out, 2);
          set_queue(busy, out, 1000);
        }
        random_keys();
        for (int i = 0; i < n_; ++i) key(i, out) = 0;
        if (queue_[first * n_ + out] > 0)
          key(first, out) = class_key(0, 4096) | (override_cleared(served_first, phase, slot) ? 0 : kAgeBit);
        if (queue_[second * n_ + out] > 0)
          key(second, out) = class_key(0, 4096) | (override_cleared(served_second, phase, slot) ? 0 : kAgeBit);
        if (queue_[busy * n_ + out] > 0) key(busy, out) = class_key(7, 2048);
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < start + l_) return;
        int source = bit(seen_commit_.src_valid, out) ? seen_commit_.src[out] : -1;
        if (source == first && served_first < 0) served_first = static_cast<int64_t>(slot);
        if (source == second && served_second < 0) served_second = static_cast<int64_t>(slot);
        sources.push_back(source);
      });

  // the pair that lost the first aged grant was never claimed, so it wins the next engine on its age
  std::vector<int> expected = {first, second};
  while (expected.size() < sources.size()) expected.push_back(busy);
  if (ok) expect_sequence("output 0 sources from the first engine", sources, expected);
  return ok && failures_.empty();
}

// input 3: an aged tier-0 head with four cells behind it on output 5, tier 7 on output 6
bool Bench::test_age_accept() {
  queue_mode_ = true;
  const int input = 3, aged = 5, busy = 6;
  const uint64_t start = 4, watched = 10;
  int64_t served_aged = -1;
  std::vector<int> outputs;

  bool ok = cycles(
      start + l_ + watched,
      [&](int phase, uint64_t slot) {
        if (slot == start && phase == 0) {
          set_queue(input, aged, 5);
          set_queue(input, busy, 1000);
        }
        std::fill(in_.voq_key.begin(), in_.voq_key.end(), 0);
        if (queue_[input * n_ + aged] > 0)
          key(input, aged) = class_key(0, 6000) | (override_cleared(served_aged, phase, slot) ? 0 : kAgeBit);
        if (queue_[input * n_ + busy] > 0) key(input, busy) = class_key(7, 2048);
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < start + l_) return;
        uint32_t bitmap = bit(seen_commit_.valid, input) ? seen_commit_.bitmap[input] : 0;
        for (int i = 0; i < n_; ++i)
          if (i != input && bit(seen_commit_.valid, i)) fail(where(slot, phase) + ": commit on an empty input");
        if (bit(bitmap, aged) && served_aged < 0) served_aged = static_cast<int64_t>(slot);
        outputs.push_back(popcount(bitmap) == 1 ? __builtin_ctz(bitmap) : -1);
      });

  // only the engine that claimed (3,5) ranks it by age, the others take tier 7
  std::vector<int> expected = {aged};
  while (expected.size() < outputs.size()) expected.push_back(busy);
  if (ok) expect_sequence("input 3 outputs from the first engine", outputs, expected);
  return ok && failures_.empty();
}

// multicast P of input 2 heads (2,1) and (2,4) and ages on output 4 after engine A has matched (2,1)
bool Bench::test_age_extend() {
  queue_mode_ = true;
  const int input = 2, heavy = 7, primary = 1, aged = 4;
  const uint64_t start = 4, watched = 10;
  bool left_primary = false, left_aged = false;
  int64_t served_aged = -1;
  std::vector<uint32_t> bitmaps;
  std::vector<int> sources;

  bool ok = cycles(
      start + l_ + watched,
      [&](int phase, uint64_t slot) {
        if (slot == start && phase == 0) {
          set_queue(input, primary, 1);
          set_queue(input, aged, 3);
        }
        bool late = slot > start + 1 || (slot == start + 1 && phase >= params_.phase_snapshot);
        if (slot == start + 1 && phase == params_.phase_snapshot) set_queue(heavy, aged, 1000);
        std::fill(in_.voq_key.begin(), in_.voq_key.end(), 0);
        if (queue_[input * n_ + primary] > 0) key(input, primary) = class_key(2, 3000);
        if (queue_[input * n_ + aged] > 0) {
          bool age = late && !override_cleared(served_aged, phase, slot);
          key(input, aged) = class_key(2, 1000) | (age ? kAgeBit : 0);
        }
        if (queue_[heavy * n_ + aged] > 0) key(heavy, aged) = class_key(2, 2000);

        // the tile offers P's other queue while P still heads it
        in_.ext_cand[input] = 0;
        if (bit(seen_match_.valid, input)) {
          if (seen_match_.out[input] == primary && !left_aged) in_.ext_cand[input] = 1u << aged;
          if (seen_match_.out[input] == aged && !left_primary) in_.ext_cand[input] = 1u << primary;
        }
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < start + l_) return;
        uint32_t bitmap = bit(seen_commit_.valid, input) ? seen_commit_.bitmap[input] : 0;
        if (bit(bitmap, primary)) left_primary = true;
        if (bit(bitmap, aged) && !left_aged) {
          left_aged = true;
          served_aged = static_cast<int64_t>(slot);
        }
        bitmaps.push_back(bitmap);
        sources.push_back(bit(seen_commit_.src_valid, aged) ? seen_commit_.src[aged] : -1);
      });

  // engine B holds (2,4) matched, so P leaves on output 4 with B one slot later
  std::vector<int> seen_bitmaps(bitmaps.begin(), bitmaps.end());
  std::vector<int> expected_bitmaps = {1 << primary, 1 << aged};
  std::vector<int> expected_sources = {-1, input};
  while (expected_bitmaps.size() < bitmaps.size()) expected_bitmaps.push_back(0);
  while (expected_sources.size() < sources.size()) expected_sources.push_back(heavy);
  if (ok) {
    expect_sequence("input 2 commit bitmaps from engine A", seen_bitmaps, expected_bitmaps);
    expect_sequence("output 4 sources from engine A", sources, expected_sources);
  }
  return ok && failures_.empty();
}

// two engines hold (3,0) matched, and the override of class a leaves its key in PhBind of the second commit
bool Bench::test_second_bind() {
  queue_mode_ = true;
  const int input = 3, out = 0, first_ext = 2, later_ext = 4, other_ext = 6;
  const uint64_t start = 4, watched = 8;
  int64_t served_aged = -1;
  std::vector<uint32_t> bitmaps;

  bool ok = cycles(
      start + l_ + watched,
      [&](int phase, uint64_t slot) {
        if (slot == start && phase == 0) {
          set_queue(input, out, 1000);
          set_queue(input, first_ext, 1000);
          set_queue(input, later_ext, 1000);
          set_queue(input, other_ext, 1000);
        }
        std::fill(in_.voq_key.begin(), in_.voq_key.end(), 0);
        if (slot < start) {
          in_.ext_cand[input] = 0;
          return_credits(1.0, ~0u);
          return;
        }

        // class a (tier 0) is aged until its served head changes, class b is tier 7
        bool aged = !override_cleared(served_aged, phase, slot);
        uint32_t class_a = class_key(0, 3000) | (aged ? kAgeBit : 0);
        uint32_t class_b = class_key(7, 1000);
        key(input, out) = std::max(class_a, class_b);
        for (int j : {first_ext, later_ext, other_ext}) key(input, j) = class_key(0, 100);

        // P (to 0 and 2) first, then P2 (to 0 and 4) while class a keeps its override, else Q (to 0 and 6).
        // Outside PhBind the candidates follow the keys of PhMatch, so a sample from another cycle shows.
        bool bind_aged = phase == params_.phase_bind ? aged : !override_cleared(served_aged, params_.phase_match, slot);
        in_.ext_cand[input] = 0;
        if (bit(seen_match_.valid, input) && seen_match_.out[input] == out) {
          if (served_aged < 0) in_.ext_cand[input] = 1u << first_ext;
          else in_.ext_cand[input] = bind_aged ? 1u << later_ext : 1u << other_ext;
        }
        return_credits(1.0, ~0u);
      },
      [&](int phase, uint64_t slot) {
        if (phase != params_.phase_commit || slot < start + l_) return;
        uint32_t bitmap = bit(seen_commit_.valid, input) ? seen_commit_.bitmap[input] : 0;
        if (served_aged < 0 && bit(bitmap, first_ext)) served_aged = static_cast<int64_t>(slot);
        if (bitmaps.size() < 2) bitmaps.push_back(bitmap);
      });

  std::vector<int> seen(bitmaps.begin(), bitmaps.end());
  std::vector<int> expected = {(1 << out) | (1 << first_ext), (1 << out) | (1 << other_ext)};
  if (ok) expect_sequence("input 3 bitmaps of the first two commits", seen, expected);
  return ok && failures_.empty();
}

int Bench::run() {
  if (!start()) return 1;
  const std::string& test = options_.test;
  auto slots = [&](uint64_t fallback) {
    return options_.slots > 0 ? static_cast<uint64_t>(options_.slots) : fallback;
  };
  bool ok = false;

  if (test == "live") {
    ok = test_random(Knobs{}, slots(2000));
  } else if (test == "held") {
    Knobs knobs;
    knobs.live_keys = false;
    knobs.queue_lengths = true;
    knobs.arrival = 0.05;
    knobs.ext_density = 0.2;
    ok = test_random(knobs, slots(2000));
  } else if (test == "scarce") {
    Knobs knobs;
    knobs.len_max = 8;
    knobs.len_zero = 0.2;
    knobs.credit_return = 0.03;
    ok = test_random(knobs, slots(2000));
  } else if (test == "queue") {
    Knobs knobs;
    knobs.queue_lengths = true;
    knobs.arrival = 1.0 / n_;
    knobs.key_hold = 10;
    knobs.live_keys = false;
    knobs.enable_flip = 0.005;
    knobs.fence_flip = 0.002;
    ok = test_random(knobs, slots(2000));
  } else if (test == "one_cell") {
    ok = test_one_cell();
  } else if (test == "len_pend") {
    ok = test_len_pend();
  } else if (test == "credit") {
    ok = test_credit();
  } else if (test == "extension") {
    ok = test_extension();
  } else if (test == "fence") {
    ok = test_fence();
  } else if (test == "disable") {
    ok = test_disable();
  } else if (test == "share") {
    ok = test_share(false, 1);
  } else if (test == "share_tie") {
    ok = test_share(true, 1);
  } else if (test == "share_lag") {
    ok = test_share(false, kLaneQueues);
  } else if (test == "age_claim") {
    ok = test_age_claim();
  } else if (test == "age_accept") {
    ok = test_age_accept();
  } else if (test == "age_extend") {
    ok = test_age_extend();
  } else if (test == "second_bind") {
    ok = test_second_bind();
  } else if (test == "target") {
    if (options_.matrix_file.empty()) {
      fail("target needs --matrix-file");
      return 1;
    }
    ok = test_target();
  } else {
    fail("unknown test");
    return 1;
  }

  if (!options_.model_only) top_->final();
#if VM_COVERAGE
  if (!options_.coverage_file.empty()) context_->coveragep()->write(options_.coverage_file.c_str());
#endif
  std::cout << (ok ? "PASS " : "FAIL ") << test << " (N=" << n_ << " S=" << s_ << " L=" << l_ << " seed "
            << options_.seed << ")";
  if (!ok) std::cout << " failures=" << failures_.size();
  std::cout << "\n";
  return ok ? 0 : 1;
}

}  // namespace

int main(int argc, char** argv) {
  Options options;
  for (int k = 1; k < argc; ++k) {
    std::string arg = argv[k];
    auto value = [&]() -> std::string { return k + 1 < argc ? argv[++k] : ""; };
    if (arg == "--test") options.test = value();
    else if (arg == "--seed") options.seed = std::stoull(value());
    else if (arg == "--slots") options.slots = std::stoi(value());
    else if (arg == "--matrices") options.matrices = std::stoi(value());
    else if (arg == "--matrix-file") options.matrix_file = value();
    else if (arg == "--report") options.report = value();
    else if (arg == "--snapshot-phase") options.snapshot_phase = std::stoi(value());
    else if (arg == "--model-only") options.model_only = true;
    else if (arg == "--key-lag") options.key_lag = std::stoi(value());
    else if (arg == "--coverage") options.coverage_file = value();
    else if (arg.rfind("+", 0) == 0) continue;
    else {
      std::cerr << "unknown option " << arg << "\n";
      return 2;
    }
  }
  Bench bench(options);
  return bench.run();
}
