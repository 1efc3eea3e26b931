#pragma once

#include <cstdint>
#include <deque>
#include <string>
#include <vector>

struct SchedulerParams {
  int ports = 8;
  int slot_cycles = 8;
  int latency = 3;
  int egress_cells = 64;
  int phase_match = 0;
  int phase_bind = 1;
  int phase_commit = 2;
  int phase_snapshot = 3;
  int key_width = 19;
};

// values on the scheduler inputs in one cycle, pair (i, j) at i*ports+j
struct CycleInputs {
  std::vector<uint32_t> voq_len;
  std::vector<uint32_t> voq_key;
  std::vector<uint32_t> ext_cand;
  uint32_t fenced = 0;
  uint32_t out_enable = 0;
  uint32_t credit_return = 0;
  uint32_t slot_count = 0;
};

struct MatchView {
  uint32_t valid = 0;
  std::vector<int> out;

  bool operator==(const MatchView& other) const;
  std::string text() const;
};

struct CommitView {
  uint32_t valid = 0;
  std::vector<uint32_t> bitmap;
  uint32_t src_valid = 0;
  std::vector<int> src;

  bool operator==(const CommitView& other) const;
  std::string text() const;
};

class SchedulerModel {
 public:
  explicit SchedulerModel(const SchedulerParams& params);

  void reset();
  void step(uint64_t cycle, const CycleInputs& in);

  // expectations produced by the last step
  bool match_due = false;
  bool commit_due = false;
  MatchView match;
  CommitView commit;

 private:
  struct Engine {
    uint64_t t0 = 0;
    uint64_t start_slot = 0;
    std::vector<uint8_t> request;
    std::vector<uint8_t> reserve;
    uint32_t reserve_out = 0;
    std::vector<int> input_match;
    std::vector<int> output_match;
    std::vector<int> grant;
    std::vector<uint8_t> claimed;
    std::vector<int> accept;
    MatchView presented;
    std::vector<uint32_t> ext_cand;
    uint32_t ext_enable = 0;
  };

  int pend(int input, int output) const;
  bool matched_elsewhere(const Engine* engine, int input, int output) const;
  int pend_out(int output) const;
  Engine snapshot(uint64_t cycle, uint64_t slot, const CycleInputs& in) const;
  void grant_stage(Engine& engine, const CycleInputs& in, std::vector<uint32_t>& claim) const;
  void update_hold(const std::vector<uint32_t>& claim, const Engine* committing);
  void accept_stage(Engine& engine, const CycleInputs& in) const;
  void update_stage(Engine& engine, int iteration);
  MatchView present(const Engine* engine, const CycleInputs& in) const;
  CommitView extend(const Engine* engine, const CycleInputs& in) const;

  SchedulerParams p_;
  int n_;
  std::deque<Engine> engines_;
  std::vector<int> credit_;
  std::vector<int> grant_ptr_;
  std::vector<int> accept_ptr_;
  std::vector<uint32_t> committed_;

  // age hold, [input] masks of outputs
  std::vector<uint32_t> hold_;
  std::deque<std::vector<uint32_t>> claim_history_;
  std::deque<std::vector<uint32_t>> commit_history_;
};
