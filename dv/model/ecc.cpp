#include <algorithm>
#include <cstdio>

#include "model.h"

namespace mv {

namespace {

uint64_t bit(int index) { return 1ull << index; }

// a write in the cycle of an injection or next to it may or may not take the flip
constexpr int64_t kInjectSlack = 2;

int popcount(uint64_t value) { return __builtin_popcountll(value); }

}  // namespace

void Model::error_injected(int input, int memory, bool double_bit, int64_t cycle) {
  // a flip that no write of its memory can have used is replaced by the later one
  for (Injection& earlier : injections_)
    if (earlier.input == input && earlier.memory == memory && !earlier.replaced && upper_bound_used(input) == 0 &&
        last_busy_[input] < earlier.cycle)
      earlier.replaced = true;
  injections_.push_back({input, memory, double_bit, cycle, false});

  int64_t fence = kNever;
  for (const Injection& injection : injections_)
    if (injection.input == input && injection.double_bit && !injection.replaced) fence = std::min(fence, injection.cycle);
  fence_from_[input] = fence;
  if (double_bit) {
    for (uint64_t tag : held_) {
      CellRecord& cell = records_[tag];
      if (cell.input == input) drop_sure(cell);
    }
    revisit(cycle);
  }
}

// cells of the input since reset whose buffer cell was or may have been taken, in first-beat order
std::vector<const CellRecord*> Model::allocations(int input) const {
  std::vector<const CellRecord*> result;
  for (const CellRecord& cell : records_) {
    if (cell.input != input || cell.lost || cell.closed || cell.first_cycle < slot_origin_) continue;
    if (!offered_to_admission(cell.kind) || cell.must_drop || cell.first_cycle >= fence_seen_[input]) continue;
    result.push_back(&cell);
  }
  std::sort(result.begin(), result.end(),
            [](const CellRecord* left, const CellRecord* right) { return left->first_cycle < right->first_cycle; });
  return result;
}

bool Model::surely_allocated(const CellRecord& cell) const { return cell.must_admit || cell.departed != 0; }

// cycles in which the copy of the cell for the output may leave its queue, served or flushed
bool Model::copy_leave(const CellRecord& cell, int output, int64_t& early, int64_t& late) const {
  int64_t from = 0;
  int64_t to = 0;
  enqueue_window(cell, from, to);
  early = from + static_cast<int64_t>(kEngines - 1) * kSlot;
  late = kNever;
  for (const Departure& departure : cell.departures)
    if (departure.output == output) late = departure.present;
  if (late < kNever) return true;
  int64_t start = flush_start_after(output, from);
  for (const OutPeriod& period : out_[output])
    if (period.from == start && period.done_known()) {
      early = from;
      late = period.done_late;
      return true;
    }
  return false;
}

// the one destination set of a cell that every option agrees on, or false
bool Model::exact_set(const CellRecord& cell, uint64_t& set) const {
  std::vector<Expectation> options = expectations(cell);
  if (options.size() != 1 || options[0].queued != options[0].may) return false;
  set = options[0].queued;
  return true;
}

void Model::free_list_writes(int input, std::vector<WordWrite>& writes) const {
  std::vector<const CellRecord*> taken = allocations(input);
  struct Free {
    int64_t early;
    int64_t late;
    bool sure;
  };
  std::vector<Free> frees;
  for (const CellRecord* cell : taken) {
    bool sure = surely_allocated(*cell);
    if (cell->last_cycle < 0) continue;
    if (cell->kind != CellKind::Good) {
      // a cell that ends early leaves the counts no sooner than six cycles after its first beat
      int64_t late = std::max(cell->last_cycle + kSlot, malformed_free_shown(cell->first_cycle, cell->last_cycle));
      frees.push_back({cell->last_cycle, late, sure});
      continue;
    }
    int64_t from = 0;
    int64_t to = 0;
    enqueue_window(*cell, from, to);
    uint64_t set = 0;
    bool exact = exact_set(*cell, set);
    if (exact && set == 0) {
      frees.push_back({from, to + kSlot, sure});
      continue;
    }
    std::vector<Expectation> options = expectations(*cell);
    uint64_t reach = cell->departed;
    for (const Expectation& expectation : options) reach |= expectation.may;
    int64_t late = 0;
    bool removed = true;
    for (int output = 0; output < kPorts; ++output) {
      if (!(reach & bit(output))) continue;
      int64_t copy_early = 0;
      int64_t copy_late = 0;
      if (copy_leave(*cell, output, copy_early, copy_late)) late = std::max(late, copy_late);
      else if (!exact || (set & bit(output))) removed = false;
    }
    if (!removed && exact) continue;
    if (possibly_fenced(input) && late >= fence_from_[input]) sure = false;
    frees.push_back({from, removed ? late : kNever, sure && exact && removed});
  }

  for (const Free& free : frees) {
    WordWrite write;
    write.early = free.early;
    write.late = free.late;
    write.sure = free.sure;
    writes.push_back(write);
  }
}

// Pointers go out in order after reset and then in the order freed, so the word written by the free at position p is
// read when allocation C + p takes it. The word that takes a flip is written by the first free after the injection,
// so its position is the number of frees before the injection.
void Model::free_list_reads(int input, int64_t injected, std::vector<WordWrite>& writes) const {
  int64_t position_low = 0;
  int64_t position_high = 0;
  for (const WordWrite& write : writes) {
    if (write.sure && write.late < injected - kInjectSlack) ++position_low;
    if (write.early <= injected + kInjectSlack) ++position_high;
  }
  std::vector<int64_t> sure_taken;
  std::vector<int64_t> maybe_taken;
  for (const CellRecord* cell : allocations(input)) {
    maybe_taken.push_back(cell->first_cycle);
    if (surely_allocated(*cell)) sure_taken.push_back(cell->first_cycle);
  }
  size_t first_reader = static_cast<size_t>(kBufferCells + position_low);
  size_t last_reader = static_cast<size_t>(kBufferCells + position_high);
  for (WordWrite& write : writes) {
    write.read = WordWrite::kUnread;
    write.read_early = write.read_late = kNever;
    if (last_reader < sure_taken.size()) {
      write.read = WordWrite::kSurely;
      write.read_late = sure_taken[last_reader] + 5;
    } else if (first_reader < maybe_taken.size()) {
      write.read = WordWrite::kMaybe;
    }
    if (write.read != WordWrite::kUnread) write.read_early = maybe_taken[first_reader];
  }
}

void Model::count_writes(int input, std::vector<WordWrite>& writes) const {
  for (const CellRecord* cell : allocations(input)) {
    if (cell->kind != CellKind::Good || cell->last_cycle < 0) continue;
    int64_t from = 0;
    int64_t to = 0;
    enqueue_window(*cell, from, to);
    uint64_t set = 0;
    bool exact = exact_set(*cell, set);
    std::vector<Expectation> options = expectations(*cell);
    uint64_t reach = cell->departed;
    for (const Expectation& expectation : options) reach |= expectation.may;
    if (reach == 0) continue;
    bool sure = surely_allocated(*cell) && exact && set != 0;

    struct Leave {
      int output;
      int64_t early;
      int64_t late;
    };
    std::vector<Leave> leaves;
    for (int output = 0; output < kPorts; ++output) {
      int64_t early = 0;
      int64_t late = 0;
      if ((reach & bit(output)) && copy_leave(*cell, output, early, late)) leaves.push_back({output, early, late});
    }

    // the count is written when the cell is queued and read back by its first decrement
    WordWrite queued;
    queued.early = from;
    queued.late = to + kInjectSlack;
    queued.sure = sure;
    for (const Leave& leave : leaves) {
      queued.read_early = std::min(queued.read_early, leave.early);
      queued.read_late = std::min(queued.read_late, leave.late);
    }
    if (!leaves.empty()) queued.read = sure ? WordWrite::kSurely : WordWrite::kMaybe;
    writes.push_back(queued);

    // Every decrement writes the count, and the next decrement reads it, so the last one is never read. Decrements of
    // one commit merge into one write, so only the one decrement of a single copy is a sure write.
    bool single = exact && popcount(set) == 1;
    for (const Leave& leave : leaves) {
      WordWrite decrement;
      decrement.early = leave.early;
      decrement.late = leave.late;
      decrement.sure = sure && single;
      bool later = false;
      bool maybe_later = false;
      for (const Leave& other : leaves) {
        if (&other == &leave) continue;
        later |= other.early > leave.late;
        maybe_later |= other.late >= leave.early;
      }
      if (!exact || popcount(set) != static_cast<int>(leaves.size())) maybe_later = true;
      decrement.read = later ? WordWrite::kSurely : maybe_later ? WordWrite::kMaybe : WordWrite::kUnread;
      if (decrement.read != WordWrite::kUnread) {
        decrement.read_early = leave.early;
        decrement.read_late = kNever;
      }
      writes.push_back(decrement);
    }
  }
}

void Model::link_writes(int input, std::vector<WordWrite>& writes) const {
  // departures of each output by the cycle of their first beat, for the room left in its egress buffer
  std::vector<std::vector<int64_t>> presented(kPorts);
  for (const CellRecord& cell : records_) {
    if (cell.lost || cell.closed || cell.first_cycle < slot_origin_) continue;
    for (const Departure& departure : cell.departures) presented[departure.output].push_back(departure.present);
  }
  for (auto& cycles : presented) std::sort(cycles.begin(), cycles.end());
  std::vector<const CellRecord*> taken = allocations(input);

  for (int output = 0; output < kPorts; ++output)
    for (int cls = 0; cls < kClasses; ++cls) {
      struct Copy {
        const CellRecord* cell;
        int64_t queued_early;
        int64_t queued_late;
        int64_t leave_early;
        int64_t leave_late;
        bool sure;
      };
      std::vector<Copy> queue;
      bool clean = true;
      for (const CellRecord* cell : taken) {
        if (cell->kind != CellKind::Good || cell->header.cls != cls || cell->last_cycle < 0) continue;
        std::vector<Expectation> options = expectations(*cell);
        uint64_t reach = cell->departed;
        for (const Expectation& expectation : options) reach |= expectation.may;
        if (!(reach & bit(output))) continue;
        uint64_t set = 0;
        bool exact = exact_set(*cell, set);
        bool sure = surely_allocated(*cell) && exact && (set & bit(output));
        clean &= sure;
        int64_t from = 0;
        int64_t to = 0;
        enqueue_window(*cell, from, to);
        Copy copy{cell, from, to, 0, kNever, sure};
        if (!copy_leave(*cell, output, copy.leave_early, copy.leave_late)) copy.leave_early = sure ? kNever : from;
        queue.push_back(copy);
      }
      if (queue.empty()) continue;
      std::sort(queue.begin(), queue.end(),
                [](const Copy& left, const Copy& right) { return left.cell->sequence < right.cell->sequence; });

      // A copy is committed only while the egress buffer has room, so with k earlier copies of the queue still
      // waiting it cannot leave before k + 1 - E cells have been presented since it was queued. A flush frees room
      // unseen, so the rule holds only while the output has never been out of service.
      if (out_[output].empty())
        for (size_t index = 0; index < queue.size(); ++index) {
          int64_t waiting = 0;
          for (size_t earlier = 0; earlier < index; ++earlier)
            if (queue[earlier].leave_late >= queue[index].queued_early) ++waiting;
          int64_t needed = waiting + 1 - kEgressCells;
          if (needed <= 0) continue;
          const std::vector<int64_t>& cycles = presented[output];
          auto first = std::lower_bound(cycles.begin(), cycles.end(), queue[index].queued_early);
          if (cycles.end() - first >= needed)
            queue[index].leave_early = std::max(queue[index].leave_early, *(first + (needed - 1)));
          else
            queue[index].leave_early = std::max(queue[index].leave_early, kNever);
        }

      // the enqueue of copy k writes the link of copy k - 1 while the queue holds two or more cells, and the word is
      // read when copy k - 2 leaves with copy k + 1 already queued
      for (size_t index = 2; index < queue.size(); ++index) {
        const Copy& copy = queue[index];
        int holding_low = 0;
        int holding_high = 0;
        for (size_t earlier = 0; earlier < index; ++earlier) {
          if (queue[earlier].leave_early > copy.queued_late) ++holding_low;
          if (queue[earlier].leave_late >= copy.queued_early) ++holding_high;
        }
        if (holding_high < 2) continue;
        WordWrite write;
        write.early = copy.queued_early;
        write.late = copy.queued_late + kInjectSlack;
        write.sure = clean && holding_low >= 2;
        const Copy& leaving = queue[index - 2];
        if (index + 1 < queue.size()) {
          const Copy& behind = queue[index + 1];
          if (clean && behind.queued_late < leaving.leave_early) write.read = WordWrite::kSurely;
          else if (behind.queued_early <= leaving.leave_late) write.read = WordWrite::kMaybe;
        }
        if (!clean && write.read == WordWrite::kUnread && index + 1 < queue.size()) write.read = WordWrite::kMaybe;
        if (write.read != WordWrite::kUnread) {
          write.read_early = leaving.leave_early;
          write.read_late = write.read == WordWrite::kSurely ? leaving.leave_late : kNever;
        }
        writes.push_back(write);
      }
    }
}

std::vector<FlipOutcome> Model::flip_outcomes() const {
  std::vector<FlipOutcome> outcomes;
  for (int input = 0; input < kPorts; ++input) {
    std::array<std::vector<WordWrite>, 3> writes;
    bool listed = false;
    for (size_t index = 0; index < injections_.size(); ++index) {
      const Injection& injection = injections_[index];
      if (injection.input != input) continue;
      if (!listed) {
        free_list_writes(input, writes[0]);
        count_writes(input, writes[1]);
        link_writes(input, writes[2]);
        listed = true;
      }
      int64_t next = kNever;
      for (size_t later = index + 1; later < injections_.size(); ++later)
        if (injections_[later].input == input && injections_[later].memory == injection.memory) {
          next = injections_[later].cycle;
          break;
        }

      // The flip goes to the first word written after the injection, unless a later injection comes first. Any
      // write that may be that first one must be read for the flip to be surely found.
      std::vector<WordWrite>& memory = writes[injection.memory];
      if (injection.memory == 0) free_list_reads(input, injection.cycle, memory);
      int64_t start = injection.cycle + kInjectSlack;
      int64_t first_sure = kNever;
      for (const WordWrite& write : memory)
        if (write.sure && write.early > start) first_sure = std::min(first_sure, write.late);
      FlipOutcome outcome;
      outcome.injection = injection;
      bool all_read = first_sure < next - kInjectSlack;
      int64_t read_late = 0;
      for (const WordWrite& write : memory) {
        bool may_be_first = write.late >= injection.cycle - kInjectSlack && write.early <= first_sure &&
                            write.early <= next + kInjectSlack;
        if (!may_be_first) continue;
        all_read &= write.read == WordWrite::kSurely;
        read_late = std::max(read_late, write.read_late);
        if (write.read == WordWrite::kUnread) continue;
        outcome.found_possible = true;
        outcome.read_early = std::min(outcome.read_early, write.read_early);
      }
      outcome.found_certain = all_read && outcome.found_possible;
      outcome.read_late = outcome.found_certain ? read_late : kNever;
      outcomes.push_back(outcome);
    }
  }

  // Nothing is read at an input once its fence rises, at the first double-bit word found there. A fence seen on
  // FENCED comes from a double-bit flip, so where only one may have been found, it was.
  for (int input = 0; input < kPorts; ++input) {
    std::vector<FlipOutcome*> doubles;
    for (FlipOutcome& outcome : outcomes)
      if (outcome.injection.input == input && outcome.injection.double_bit && outcome.found_possible)
        doubles.push_back(&outcome);
    if (doubles.size() == 1 && fence_seen_[input] < kNever) {
      doubles[0]->found_certain = true;
      doubles[0]->read_late = std::min(doubles[0]->read_late, fence_seen_[input]);
    }
    std::vector<FlipOutcome> before = outcomes;
    for (size_t index = 0; index < outcomes.size(); ++index) {
      FlipOutcome& outcome = outcomes[index];
      if (outcome.injection.input != input || !outcome.found_possible) continue;
      int64_t fence_early = kNever;
      int64_t fence_late = kNever;
      for (size_t other = 0; other < before.size(); ++other) {
        const FlipOutcome& fence = before[other];
        if (other == index || fence.injection.input != input || !fence.injection.double_bit || !fence.found_possible)
          continue;
        fence_early = std::min(fence_early, fence.read_early);
        if (fence.found_certain) fence_late = std::min(fence_late, fence.read_late);
      }
      if (outcome.read_early > fence_late) outcome.found_possible = outcome.found_certain = false;
      else if (outcome.read_late >= fence_early) outcome.found_certain = false;
    }
  }
  return outcomes;
}

void Model::print_flips(const std::string& name) const {
  for (const FlipOutcome& flip : flip_outcomes()) {
    const char* found = flip.injection.replaced ? "replaced by the next injection"
                        : flip.found_certain    ? "read"
                        : flip.found_possible   ? "read or not"
                                                : "never read";
    std::printf("RESULT %s flip at input %d memory %d (%s-bit) injected at cycle %lld: %s\n", name.c_str(),
                flip.injection.input, flip.injection.memory, flip.injection.double_bit ? "double" : "single",
                static_cast<long long>(flip.injection.cycle), found);
  }
}

}  // namespace mv
