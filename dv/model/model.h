#pragma once

#include <array>
#include <cstdint>
#include <queue>
#include <set>
#include <string>
#include <vector>

#include "../tb/build.h"
#include "cell.h"

namespace mv {

enum class CellKind { Good, HeaderCheck, Reserved, DestRange, Length, Keep, User, EarlyEnd, LateEnd };

const char* kind_name(CellKind kind);

// the first four checks look at the header alone, so such cells are never offered to admission
bool offered_to_admission(CellKind kind);

struct Departure {
  int output;
  int64_t cycle;
};

struct CellRecord {
  uint64_t tag = 0;
  int input = 0;
  uint64_t sequence = 0;
  CellKind kind = CellKind::Good;
  Header header;
  int64_t first_cycle = -1;
  int64_t last_cycle = -1;
  std::vector<uint64_t> header_sets;
  bool must_admit = false;
  bool counted = false;
  bool lost = false;
  bool settled = false;
  uint64_t departed = 0;
  std::vector<Departure> departures;
};

struct ActiveConfig {
  uint64_t out_enable = kPortMask;
  std::array<int, kClasses> reserved_min{};
};

class Model {
 public:
  Model();

  // configuration seen at the APB port
  void reset_begin(int64_t cycle);
  void reset_end(int64_t first_cycle);
  void group_write(int index, uint64_t bitmap, int64_t cycle);
  void apply(const ActiveConfig& shadow, int64_t write_cycle);
  int64_t slot_origin() const { return slot_origin_; }
  int64_t next_slot_start(int64_t cycle) const;

  // cells
  uint64_t new_cell(int input, CellKind kind, const Header& header);
  CellRecord& record(uint64_t tag) { return records_[tag]; }
  size_t record_count() const { return records_.size(); }
  void first_beat(uint64_t tag, int64_t cycle);
  void last_beat(uint64_t tag, int64_t cycle);
  void departure(int output, const uint8_t* bytes, int64_t start_cycle);
  void tick(int64_t cycle);

  std::vector<uint64_t> candidates(const CellRecord& cell) const;
  bool complete(const CellRecord& cell) const;
  size_t open_cells() const { return open_.size(); }
  int voq_length(int input, int output) const { return voq_[input][output]; }
  int max_voq_length() const;
  uint64_t departures_from(int input, int output) const { return served_[input][output]; }
  int64_t upper_bound_used(int input) const;

  void final_check(bool expect_no_drops);
  void print_open(int limit) const;
  uint64_t dropped_cells() const { return dropped_; }

  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return errors_; }

 private:
  struct Pending {
    int64_t cycle;
    uint64_t tag;
    bool operator>(const Pending& other) const { return cycle > other.cycle; }
  };
  struct ApplyEvent {
    int64_t earliest;
    int64_t latest;
    ActiveConfig config;
  };
  struct GroupWrite {
    int64_t cycle;
    uint64_t bitmap;
  };

  std::vector<uint64_t> enable_options(int64_t from, int64_t to) const;
  const ActiveConfig& config_at(int64_t cycle) const;
  std::vector<uint64_t> group_options(int group, int64_t cycle) const;
  void release(CellRecord& cell);

  std::vector<CellRecord> records_;
  std::vector<uint64_t> input_sequence_;
  std::vector<ApplyEvent> applies_;
  std::vector<std::vector<GroupWrite>> groups_;
  std::priority_queue<Pending, std::vector<Pending>, std::greater<Pending>> releases_;
  std::set<uint64_t> open_;
  std::vector<std::array<int, kClasses>> held_upper_;
  std::vector<std::vector<std::array<int64_t, kClasses>>> last_sequence_;
  std::vector<std::vector<int>> voq_;
  std::vector<std::vector<uint64_t>> served_;
  std::vector<int64_t> output_first_start_;
  std::vector<uint64_t> output_cells_;
  int64_t slot_origin_ = 0;
  uint64_t dropped_ = 0;
  int errors_ = 0;
};

}  // namespace mv
