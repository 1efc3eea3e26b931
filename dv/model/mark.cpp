#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstring>
#include <map>
#include <tuple>

#include "model.h"

namespace mv {

namespace {

uint64_t bit(int index) { return 1ull << index; }

constexpr int kStateBits = 521;
constexpr int kTap = 32;
constexpr uint32_t kSeed = 0x2B5C39E7;
// the ramp sample takes copies whose queue length is known to within this many cells
constexpr int kNarrow = 2;

struct RandomTable {
  std::array<uint8_t, kStateBits> state{};
  std::vector<uint16_t> numbers;
  int64_t slots = 0;

  RandomTable() {
    for (int index = 0; index < kStateBits; ++index) state[index] = (kSeed >> (index % 31)) & 1;
  }

  void record() {
    for (int output = 0; output < kPorts; ++output) {
      uint16_t number = 0;
      for (int index = 0; index < 16; ++index) number |= static_cast<uint16_t>(state[16 * output + index] << index);
      numbers.push_back(number);
    }
    ++slots;
  }

  // in place, because bit k + 32 is still the old one when bit k is updated
  void advance() {
    for (int index = 0; index < kStateBits - kTap; ++index) state[index] ^= state[index + kTap];
    for (int index = kStateBits - kTap; index < kStateBits; ++index) state[index] ^= state[index - (kStateBits - kTap)];
  }
};

RandomTable& random_table() {
  static RandomTable table;
  return table;
}

int64_t floor_div(int64_t value, int64_t divisor) {
  int64_t quotient = value / divisor;
  if ((value % divisor != 0) && ((value < 0) != (divisor < 0))) --quotient;
  return quotient;
}

}  // namespace

const char* header_change(const Header& arrived, const uint8_t* bytes, bool& marked) {
  marked = false;
  uint8_t plain[kHeaderBytes];
  encode_header(plain, arrived);
  if (std::memcmp(plain, bytes, kHeaderBytes) == 0) return nullptr;
  bool ce = (bytes[0] >> 5) & 1;
  if (arrived.ce && !ce) return "CE cleared";
  if (!arrived.ect && ce) return "CE set on a copy that arrived with ECT clear";
  if (arrived.ce) return "changed, though it arrived with CE set";
  if (!ce) return "changed without CE";
  Header with_ce = arrived;
  with_ce.ce = true;
  uint8_t expected[kHeaderBytes];
  encode_header(expected, with_ce);
  if (std::memcmp(expected, bytes, 14) != 0) return "CE set and another header byte changed";
  bool check_ok = bytes[14] == expected[14] && bytes[15] == expected[15];
  bool xor_ok = bytes[14] == (plain[14] ^ (kMarkCheckXor >> 8)) && bytes[15] == (plain[15] ^ (kMarkCheckXor & 0xFF));
  if (!check_ok || !xor_ok) return "CE set without the check bytes of the marked header";
  marked = true;
  return nullptr;
}

std::string header_bytes(const uint8_t* bytes) {
  std::string text;
  char byte[4];
  for (int index = 0; index < kHeaderBytes; ++index) {
    std::snprintf(byte, sizeof byte, "%02x", bytes[index]);
    text += byte;
  }
  return text;
}

bool ActiveConfig::marking_at_reset() const { return mark_enable == 0 && egress_mark == 0; }

MarkRamp mark_ramp(const ActiveConfig& config, int cls) {
  MarkRamp ramp;
  ramp.min = std::min(config.mark_min[cls], 2 * kBufferCells - 1);
  ramp.span = std::min(config.mark_span[cls], 12);
  ramp.bits = std::min(ramp.span + config.mark_pexp[cls], 16);
  return ramp;
}

uint16_t mark_random(int64_t slot, int output) {
  RandomTable& table = random_table();
  while (table.slots <= slot) {
    table.record();
    table.advance();
  }
  return table.numbers[static_cast<size_t>(slot) * kPorts + output];
}

// the state update against the sequence a(n + 521) = a(n + 32) xor a(n) written out
bool mark_random_self_test() {
  constexpr int kSlots = 6;
  std::vector<uint8_t> sequence(static_cast<size_t>(kStateBits) * (kSlots + 1));
  for (int index = 0; index < kStateBits; ++index) sequence[index] = (kSeed >> (index % 31)) & 1;
  for (size_t index = kStateBits; index < sequence.size(); ++index)
    sequence[index] = sequence[index - kStateBits + kTap] ^ sequence[index - kStateBits];
  for (int slot = 0; slot < kSlots; ++slot)
    for (int output = 0; output < kPorts; ++output) {
      uint16_t expected = 0;
      for (int index = 0; index < 16; ++index)
        expected |= static_cast<uint16_t>(sequence[static_cast<size_t>(kStateBits) * slot + 16 * output + index] << index);
      if (mark_random(slot, output) != expected) return false;
    }
  return true;
}

double MarkTally::tolerance(double sigmas) const { return sigmas * std::sqrt(ramp_variance) + 1.0; }

void Model::extend_spans(Spans& spans, int64_t cycle) {
  if (!spans.empty() && spans.back().second >= cycle - 1) spans.back().second = std::max(spans.back().second, cycle);
  else spans.emplace_back(cycle, cycle);
}

bool Model::spans_cover(const Spans& spans, int64_t from, int64_t to) {
  auto after = std::upper_bound(spans.begin(), spans.end(), std::make_pair(from, INT64_MAX));
  if (after == spans.begin()) return false;
  return std::prev(after)->second >= to;
}

bool Model::spans_touch(const Spans& spans, int64_t from, int64_t to) {
  auto after = std::upper_bound(spans.begin(), spans.end(), std::make_pair(to, INT64_MAX));
  if (after == spans.begin()) return false;
  return std::prev(after)->second >= from;
}

const ActiveConfig& Model::config_at(int64_t cycle) const {
  const ActiveConfig* config = &applies_.front().config;
  for (const ApplyEvent& event : applies_)
    if (event.copy <= cycle) config = &event.config;
  return *config;
}

void Model::mark_egress_arrival(int output, int64_t cycle) {
  const EgressOrder& order = egress_[output];
  MarkHeld held;
  held.tag = order.incoming.tag;
  held.cls = order.incoming.cls;
  held.arrived = cycle;
  mark_held_[output].push_back(held);
}

// Cells held in the cycle before the first beat, from the crossbar stream and the transmit port. A cell that reached
// the buffer in the last two cycles or that a flush may have discarded counts only towards the upper bound.
void Model::mark_egress_count(int output, uint64_t tag, int cls, int64_t present, Departure& departure) {
  const ActiveConfig& config = config_at(present - 1);
  int tier = config.tier[cls];
  int64_t before = present - 1;
  auto surely_gone = [&](const MarkHeld& cell) {
    for (const OutPeriod& period : out_[output])
      if (period.done_known() && period.done_late < before && cell.arrived <= period.done_early) return true;
    return false;
  };
  auto maybe_gone = [&](const MarkHeld& cell) {
    for (const OutPeriod& period : out_[output])
      if (period.from <= before && (!period.done_known() || period.done_late >= cell.arrived)) return true;
    return false;
  };

  int low = 1;
  int high = 1;
  const MarkHeld& last = mark_last_sent_[output];
  if (last.end >= before && config.tier[last.cls] >= tier) {
    ++low;
    ++high;
  }
  std::vector<MarkHeld>& held = mark_held_[output];
  MarkHeld self;
  self.tag = tag;
  self.cls = cls;
  self.arrived = -1;
  std::vector<MarkHeld> kept;
  for (const MarkHeld& cell : held) {
    if (cell.tag == tag) {
      self.arrived = cell.arrived;
      continue;
    }
    if (surely_gone(cell)) continue;
    kept.push_back(cell);
    if (cell.arrived > before || config.tier[cell.cls] < tier) continue;
    ++high;
    if (cell.arrived <= before - 2 && !maybe_gone(cell)) ++low;
  }
  held.swap(kept);
  self.end = departure.end;
  mark_last_sent_[output] = self;
  departure.crossed = self.arrived;
  departure.egress_low = std::min(low, kEgressCells);
  departure.egress_high = std::min(high, kEgressCells);
}

std::vector<uint8_t> Model::mark_early_cells() const {
  std::vector<uint8_t> early(records_.size(), 0);
  // the latest cycle in which a copy queued so far may leave its queue, per input and output
  std::map<std::pair<int, int>, int64_t> latest;
  for (const CellRecord& cell : records_) {
    if (cell.kind != CellKind::Good || cell.lost || cell.closed || cell.last_cycle < 0) continue;
    if (cell.first_cycle < slot_origin_ || (cell.must_drop && cell.departed == 0)) continue;
    int64_t from = 0;
    int64_t to = 0;
    enqueue_window(cell, from, to);
    uint64_t reach = cell.departed;
    for (const Expectation& expectation : expectations(cell)) reach |= expectation.may;
    for (int output = 0; output < kPorts; ++output) {
      if (!(reach & bit(output))) continue;
      auto found = latest.find({cell.input, output});
      if (found != latest.end() && found->second >= from) early[cell.tag] = 1;
    }
    for (int output = 0; output < kPorts; ++output) {
      if (!(reach & bit(output))) continue;
      int64_t leave = kNever;
      for (const Departure& departure : cell.departures)
        if (departure.output == output) leave = departure.present - kSlot - 4;
      int64_t& slot_latest = latest[{cell.input, output}];
      slot_latest = std::max(slot_latest, leave);
    }
  }
  return early;
}

void Model::mark_judge() {
  std::vector<uint8_t> early = mark_early_cells();
  struct Entry {
    uint64_t tag;
    int64_t slot;
    bool certain;
  };
  std::map<std::tuple<int, int, int>, std::vector<Entry>> queues;
  for (const CellRecord& cell : records_) {
    if (cell.kind != CellKind::Good || cell.lost || cell.closed || cell.last_cycle < 0) continue;
    if (cell.first_cycle < slot_origin_ || (cell.must_drop && cell.departed == 0)) continue;
    int64_t from = 0;
    int64_t to = 0;
    enqueue_window(cell, from, to);
    std::vector<Expectation> options = expectations(cell);
    uint64_t reach = cell.departed;
    uint64_t certain = options.empty() ? 0 : kPortMask;
    for (const Expectation& expectation : options) {
      reach |= expectation.may;
      certain &= expectation.queued;
    }
    if (!cell.must_admit || possibly_fenced(cell.input)) certain = 0;
    certain |= cell.departed;
    for (int output = 0; output < kPorts; ++output)
      if (reach & bit(output))
        queues[{cell.input, output, cell.header.cls}].push_back(
            {cell.tag, (from - slot_origin_) / kSlot, (certain & bit(output)) != 0});
  }

  for (auto& [key, entries] : queues) {
    auto [input, output, cls] = key;
    size_t count = entries.size();
    std::vector<int> certain_before(count + 1, 0);
    std::vector<int> possible_before(count + 1, 0);
    for (size_t index = 0; index < count; ++index) {
      certain_before[index + 1] = certain_before[index] + entries[index].certain;
      possible_before[index + 1] = possible_before[index] + 1;
    }
    // the copy itself and every copy behind it queued by the slot, in the order of the input
    auto length = [&](size_t index, int64_t slot, bool certain) {
      auto after = std::upper_bound(entries.begin() + static_cast<std::ptrdiff_t>(index) + 1, entries.end(), slot,
                                    [](int64_t value, const Entry& entry) { return value < entry.slot; });
      size_t end = static_cast<size_t>(after - entries.begin());
      const std::vector<int>& before = certain ? certain_before : possible_before;
      return 1 + before[end] - before[index + 1];
    };

    int64_t chain = INT64_MIN / 2;
    for (size_t index = 0; index < count; ++index) {
      CellRecord& cell = records_[entries[index].tag];
      Departure* departure = nullptr;
      for (Departure& candidate : cell.departures)
        if (candidate.output == output) departure = &candidate;
      if (!departure) continue;
      // The copies of one queue leave in order, in distinct slots, no earlier than the slot after the one in which
      // they were queued, or L slots after it where every queue of the cell's outputs was empty, and each is
      // presented no earlier than S + 4 cycles after it left. A copy presented sooner than that is not judged.
      int64_t dequeue_late = departure->present - kSlot - 4;
      int64_t earliest = early[cell.tag] ? 1 : kEngines;
      int64_t first = std::max(entries[index].slot + earliest, chain + 1);
      int64_t last = floor_div(dequeue_late - slot_origin_, kSlot);
      chain = last < first ? entries[index].slot : first;
      if (departure->judged) continue;
      departure->judged = true;
      int64_t queued_at = slot_origin_ + entries[index].slot * kSlot;
      mark_tally_.fastest_present = std::min(mark_tally_.fastest_present, departure->present - queued_at);
      if (departure->crossed >= 0)
        mark_tally_.fastest_crossing =
            std::min(mark_tally_.fastest_crossing, departure->crossed - (kSlot - 1) - queued_at);
      if (last < first) {
        ++mark_tally_.too_early;
        continue;
      }

      const Header& header = cell.header;
      if (!header.ect || header.ce) {
        ++mark_tally_.unmarkable;
        continue;
      }
      MarkTally& tally = mark_tally_;
      ++tally.copies;
      tally.marked += departure->marked;
      ++tally.input_copies[input];
      tally.input_marked[input] += departure->marked;
      ++tally.output_copies[output];
      tally.output_marked[output] += departure->marked;
      tally.widest_window = std::max(tally.widest_window, last - first + 1);
      tally.exact_windows += first == last;

      // every slot in which the copy may have left its queue
      int64_t dequeue_early = slot_origin_ + first * kSlot;
      bool queue_sure = true;
      bool pause_sure = true;
      bool any_sure = true;
      bool any_maybe = false;
      bool pause_maybe = false;
      bool ramp_same = true;
      MarkRamp ramp = mark_ramp(config_at(dequeue_early), cls);
      int length_low = length(index, first, true);
      int length_high = length(index, last, false);
      for (int64_t slot = first; slot <= last; ++slot) {
        int64_t start = slot_origin_ + slot * kSlot;
        const ActiveConfig& config = config_at(start);
        bool enabled = config.marks(cls);
        MarkRamp now = mark_ramp(config, cls);
        ramp_same &= enabled && now.min == ramp.min && now.span == ramp.span && now.bits == ramp.bits;
        int low = length(index, slot, true);
        int high = length(index, slot, false);
        int random = mark_random(slot, output) & ((1 << now.bits) - 1);
        bool queue_yes = enabled && (low >= now.top() || (low >= now.min && low - now.min > random));
        bool queue_may = enabled && (high >= now.top() || (high >= now.min && high - now.min > random));
        int64_t watch_from = std::max(start, dequeue_early) - 1;
        int64_t watch_to = std::min(start + kSlot - 1, dequeue_late) - 1;
        // in the slot of an apply the limit and the lossless mark may still be those before it
        const ActiveConfig& before = config_at(start - 1);
        bool lossless = config.is_lossless(cls) && before.is_lossless(cls);
        bool fenced = possibly_fenced(input);
        bool pause_yes = enabled && lossless && !fenced && spans_cover(xoff_high_[input][cls], watch_from, watch_to);
        bool pause_may = enabled && (fenced || spans_touch(xoff_high_[input][cls], watch_from, watch_to) ||
                                     (!lossless && spans_touch(limit_possible_[input][cls], watch_from, watch_to)));
        queue_sure &= queue_yes;
        pause_sure &= pause_yes;
        any_sure &= queue_yes || pause_yes;
        any_maybe |= queue_may || pause_may;
        pause_maybe |= pause_may;
      }

      if (first == last && length_low == length_high && length_low > ramp.min && length_low < ramp.top() &&
          config_at(dequeue_early).marks(cls)) {
        int mask = (1 << ramp.bits) - 1;
        int above = length_low - ramp.min;
        ++tally.exact_copies[input];
        tally.exact_agree[input] += (above > (mark_random(first, output) & mask)) == departure->marked;
        tally.exact_before[input] += (above > (mark_random(std::max<int64_t>(0, first - 1), output) & mask)) == departure->marked;
        tally.exact_after[input] += (above > (mark_random(first + 1, output) & mask)) == departure->marked;
      }
      const ActiveConfig& egress_config = config_at(departure->present - 1);
      int threshold = egress_config.egress_mark;
      bool egress_sure = threshold != 0 && departure->egress_low >= threshold;
      bool egress_maybe = threshold != 0 && departure->egress_high >= threshold;
      bool required = any_sure || egress_sure;
      bool forbidden = !any_maybe && !egress_maybe;
      if (required) {
        ++tally.required;
        if (egress_sure) ++tally.required_egress;
        else if (queue_sure) ++tally.required_queue;
        else ++tally.required_pause;
      } else if (forbidden) {
        ++tally.forbidden;
      } else {
        ++tally.allowed;
      }
      if ((required && !departure->marked) || (forbidden && departure->marked)) {
        if (required) ++tally.missed;
        else ++tally.unwanted;
        int mask = (1 << ramp.bits) - 1;
        error("output %d: cell %llu from input %d class %d presented at cycle %lld %s CE, but the mark is %s: "
              "queued in slot %lld and presented %lld cycles after its start, dequeue slots %lld to %lld, queue "
              "length %d to %d, MARK_ENABLE %d, MARK_MIN %d, span %d, bits %d, random %u (slot before %u, after %u), "
              "pause %s, egress held %d to %d against EGRESS_MARK %d",
              output, static_cast<unsigned long long>(cell.tag), input, cls,
              static_cast<long long>(departure->present), departure->marked ? "left with" : "left without",
              required ? "required" : "forbidden", static_cast<long long>(entries[index].slot),
              static_cast<long long>(departure->present - queued_at), static_cast<long long>(first),
              static_cast<long long>(last), length_low, length_high, config_at(dequeue_early).marks(cls), ramp.min,
              ramp.span, ramp.bits, static_cast<unsigned>(mark_random(first, output) & mask),
              static_cast<unsigned>(mark_random(std::max<int64_t>(0, first - 1), output) & mask),
              static_cast<unsigned>(mark_random(last + 1, output) & mask),
              pause_sure ? "throughout" : (pause_maybe ? "possible" : "never"), departure->egress_low,
              departure->egress_high, threshold);
      }

      // a queue length known to within a few cells inside the ramp, with no other rule that can mark
      if (ramp_same && !pause_maybe && !egress_maybe && length_high < ramp.top() && length_high > ramp.min &&
          length_high - length_low <= kNarrow) {
        double scale = std::ldexp(1.0, -ramp.bits);
        double low = std::max(0, length_low - ramp.min) * scale;
        double high = (length_high - ramp.min) * scale;
        double variance = low <= 0.5 && high >= 0.5 ? 0.25 : std::max(low * (1 - low), high * (1 - high));
        ++tally.ramp_copies;
        tally.ramp_marked += departure->marked;
        tally.ramp_low += low;
        tally.ramp_high += high;
        tally.ramp_variance += variance;
      }
    }
  }
}

void Model::print_mark_tally(const std::string& name) const {
  const MarkTally& tally = mark_tally_;
  std::printf(
      "RESULT %s marks: ECT copies %llu, marked %llu, required %llu (queue %llu, pause %llu, egress %llu), "
      "forbidden %llu, allowed %llu, missed %llu, unwanted %llu, copies that cannot be marked %llu, one-slot windows "
      "%llu, widest window %lld slots, presented too early to judge %llu, fastest copy on the crossbar %lld and "
      "presented %lld cycles after its enqueue slot start\n",
      name.c_str(), static_cast<unsigned long long>(tally.copies), static_cast<unsigned long long>(tally.marked),
      static_cast<unsigned long long>(tally.required), static_cast<unsigned long long>(tally.required_queue),
      static_cast<unsigned long long>(tally.required_pause), static_cast<unsigned long long>(tally.required_egress),
      static_cast<unsigned long long>(tally.forbidden), static_cast<unsigned long long>(tally.allowed),
      static_cast<unsigned long long>(tally.missed), static_cast<unsigned long long>(tally.unwanted),
      static_cast<unsigned long long>(tally.unmarkable), static_cast<unsigned long long>(tally.exact_windows),
      static_cast<long long>(tally.widest_window), static_cast<unsigned long long>(tally.too_early),
      static_cast<long long>(tally.fastest_crossing),
      static_cast<long long>(tally.fastest_present));
}

// The marks of the ramp sample are independent draws with the probabilities of their queue lengths, so the count is
// held to four standard deviations of the sum of those draws, plus one copy.
void Model::check_mark_ramp(const std::string& name) {
  const MarkTally& tally = mark_tally_;
  if (tally.ramp_copies == 0) return;
  double margin = tally.tolerance(4.0);
  double fraction = static_cast<double>(tally.ramp_marked) / static_cast<double>(tally.ramp_copies);
  std::printf("RESULT %s ramp sample: %llu copies, %llu marked (fraction %.4f), expected %.1f to %.1f (fraction %.4f "
              "to %.4f), tolerance %.1f copies\n",
              name.c_str(), static_cast<unsigned long long>(tally.ramp_copies),
              static_cast<unsigned long long>(tally.ramp_marked), fraction, tally.ramp_low, tally.ramp_high,
              tally.ramp_low / static_cast<double>(tally.ramp_copies),
              tally.ramp_high / static_cast<double>(tally.ramp_copies), margin);
  double marked = static_cast<double>(tally.ramp_marked);
  if (marked < tally.ramp_low - margin || marked > tally.ramp_high + margin)
    error("%llu of %llu copies in the ramp were marked, outside %.1f to %.1f", static_cast<unsigned long long>(tally.ramp_marked),
          static_cast<unsigned long long>(tally.ramp_copies), tally.ramp_low - margin, tally.ramp_high + margin);
}

}  // namespace mv
