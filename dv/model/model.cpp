#include "model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace mv {

namespace {

constexpr int kErrorPrintLimit = 40;

uint64_t bit(int index) { return 1ull << index; }

int popcount(uint64_t value) { return __builtin_popcountll(value); }

bool contains(const std::vector<uint64_t>& values, uint64_t value) {
  return std::find(values.begin(), values.end(), value) != values.end();
}

void add_unique(std::vector<uint64_t>& values, uint64_t value) {
  if (!contains(values, value)) values.push_back(value);
}

}  // namespace

const char* kind_name(CellKind kind) {
  switch (kind) {
    case CellKind::Good: return "good";
    case CellKind::HeaderCheck: return "header check";
    case CellKind::Reserved: return "reserved field";
    case CellKind::DestRange: return "destination range";
    case CellKind::Length: return "payload length";
    case CellKind::Keep: return "byte qualifier";
    case CellKind::User: return "line error";
    case CellKind::EarlyEnd: return "early end";
    case CellKind::LateEnd: return "late end";
  }
  return "?";
}

ActiveConfig::ActiveConfig() {
  reserved_min.fill(kBufferCells / 64);
  headroom.fill(kBufferCells / 64);
  alpha.fill(6);
  for (int cls = 0; cls < kClasses; ++cls) tier[cls] = cls;
  quantum.fill(256);
  mark_min.fill(16);
  mark_span.fill(4);
  mark_pexp.fill(0);
}

int64_t OutPeriod::back_early() const {
  if (!reenabled) return kNever;
  return std::max(reenable, done_known() ? done_early : from + 4 * kSlot);
}

int64_t OutPeriod::back_late() const {
  if (!reenabled || !done_known()) return kNever;
  return std::max(reenable, done_late);
}

bool offered_to_admission(CellKind kind) {
  return kind != CellKind::HeaderCheck && kind != CellKind::Reserved && kind != CellKind::DestRange &&
         kind != CellKind::Length;
}

Model::Model()
    : input_sequence_(kPorts, 0),
      groups_(kGroups),
      held_upper_(kPorts),
      head_upper_(kPorts),
      sure_(kPorts),
      sure_copies_(kPorts, std::vector<std::array<int, kClasses>>(kPorts)),
      last_sequence_(kPorts, std::vector<std::array<int64_t, kClasses>>(kPorts)),
      voq_(kPorts, std::vector<int>(kPorts, 0)),
      served_(kPorts, std::vector<uint64_t>(kPorts, 0)),
      output_first_start_(kPorts, -1),
      output_cells_(kPorts, 0),
      out_(kPorts),
      fence_from_(kPorts, kNever),
      fence_seen_(kPorts, kNever),
      last_busy_(kPorts, -1),
      xoff_state_(kPorts),
      recent_admitted_(kPorts),
      recent_freed_(kPorts),
      recent_freed_head_(kPorts),
      egress_bound_(kPorts, 0),
      egress_cells_(kPorts),
      egress_latest_(kPorts, -1),
      egress_done_(kPorts, 0),
      egress_now_(kPorts, 0),
      xoff_high_(kPorts),
      limit_possible_(kPorts),
      mark_held_(kPorts),
      mark_last_sent_(kPorts) {
  reset_begin(0);
  reset_end(0);
}

void Model::error(const char* format, ...) {
  ++errors_;
  if (errors_ > kErrorPrintLimit) return;
  va_list args;
  va_start(args, format);
  std::printf("ERROR ");
  std::vprintf(format, args);
  std::printf("\n");
  va_end(args);
  if (errors_ == kErrorPrintLimit) std::printf("ERROR further errors not printed\n");
}

void Model::reset_begin(int64_t cycle) {
  (void)cycle;
  mark_judge();
  for (auto& row : xoff_high_)
    for (Spans& spans : row) spans.clear();
  for (auto& row : limit_possible_)
    for (Spans& spans : row) spans.clear();
  for (auto& held : mark_held_) held.clear();
  std::fill(mark_last_sent_.begin(), mark_last_sent_.end(), MarkHeld());

  // the output periods and fences that decided a finished cell are cleared below
  for (CellRecord& cell : records_) {
    if (cell.first_cycle < 0 || cell.lost || cell.closed) continue;
    bool malformed_done = cell.kind != CellKind::Good && cell.last_cycle >= 0;
    if (!cell.settled && !malformed_done) continue;
    cell.closed_expectations = expectations(cell);
    cell.closed = true;
  }

  for (CellRecord& cell : records_) {
    cell.sure = false;
    cell.sure_copies = 0;
    cell.counted = false;
    if (cell.first_cycle < 0 || cell.lost) continue;
    if (cell.settled) continue;
    if (cell.kind != CellKind::Good && cell.last_cycle >= 0) continue;
    cell.lost = true;
  }
  for (auto& held : held_upper_) held.fill(0);
  for (auto& held : head_upper_) held.fill(0);
  for (auto& held : sure_) held.fill(0);
  for (auto& row : sure_copies_)
    for (auto& copies : row) copies.fill(0);
  for (auto& row : voq_) std::fill(row.begin(), row.end(), 0);
  while (!releases_.empty()) releases_.pop();
  open_.clear();
  held_.clear();
  for (auto& writes : groups_) writes.clear();
  for (auto& periods : out_) periods.clear();
  requested_enable_ = kPortMask;
  std::fill(fence_from_.begin(), fence_from_.end(), kNever);
  std::fill(fence_seen_.begin(), fence_seen_.end(), kNever);
  injections_.clear();
  std::fill(last_busy_.begin(), last_busy_.end(), -1);
  for (auto& row : xoff_state_) row.fill(XoffState());
  recent_admits_.clear();
  xoff_history_.clear();
  recent_frees_.clear();
  late_releases_.clear();
  for (auto& row : recent_admitted_) row.fill(0);
  for (auto& row : recent_freed_) row.fill(0);
  for (auto& row : recent_freed_head_) row.fill(0);
  std::fill(egress_bound_.begin(), egress_bound_.end(), 0);
  std::fill(egress_done_.begin(), egress_done_.end(), 0);
  std::fill(egress_now_.begin(), egress_now_.end(), 0);
  for (auto& held : egress_cells_) held.clear();
  egress_reset();
  std::fill(egress_latest_.begin(), egress_latest_.end(), -1);
  quantum_floor_.fill(256);
  payload_ceiling_ = 0;
}

void Model::reset_end(int64_t first_cycle) {
  slot_origin_ = first_cycle;
  clear_start_ = first_cycle;
  clear_done_ = first_cycle - 1;
  clear_open_ = false;
  applies_.clear();
  ApplyEvent initial;
  initial.copy = initial.settled = first_cycle;
  applies_.push_back(initial);
}

int64_t Model::next_slot_start(int64_t cycle) const {
  int64_t offset = cycle - slot_origin_;
  if (offset <= 0) return slot_origin_;
  return slot_origin_ + ((offset + kSlot - 1) / kSlot) * kSlot;
}

void Model::group_write(int index, uint64_t bitmap, int64_t cycle) {
  int group = index % kGroups;
  bitmap &= kPortMask;
  groups_[group].push_back({cycle, bitmap});

  // cells that started fewer than S + 4 cycles ago may take the new bitmap too
  for (CellRecord& cell : records_) {
    if (!cell.header.multicast || cell.header.dest % kGroups != group) continue;
    if (cell.first_cycle < 0 || cell.first_cycle <= cycle - (kSlot + 4) || cell.first_cycle > cycle) continue;
    if (!offered_to_admission(cell.kind) || contains(cell.header_sets, bitmap)) continue;
    uint64_t reach = 0;
    for (uint64_t set : cell.header_sets) reach |= set;
    cell.header_sets.push_back(bitmap);
    drop_sure(cell);
    if (cell.kind == CellKind::Good && cell.last_cycle >= 0)
      for (int output = 0; output < kPorts; ++output)
        if ((bitmap & ~reach) & bit(output)) ++voq_[cell.input][output];
  }
}

int Model::cells_waiting_on_group(int index, int64_t cycle) const {
  int group = index % kGroups;
  int cells = 0;
  for (const CellRecord& cell : records_) {
    if (!cell.header.multicast || cell.header.dest % kGroups != group) continue;
    if (cell.kind != CellKind::Good || cell.closed || cell.lost || cell.last_cycle < 0) continue;
    if (cell.first_cycle > cycle - (kSlot + 4)) continue;
    if (cell.sure_copies & ~cell.departed) ++cells;
  }
  return cells;
}

void Model::apply(const ActiveConfig& shadow, int64_t write_cycle) {
  ApplyEvent event;
  event.copy = next_slot_start(write_cycle + 1);
  event.settled = event.copy + kSlot;
  event.config = shadow;
  event.config.out_enable &= kPortMask;

  // cell counts above 2C - 1 take effect as 2C - 1
  const int max_cells = 2 * kBufferCells - 1;
  for (int cls = 0; cls < kClasses; ++cls) {
    event.config.reserved_min[cls] = std::min(event.config.reserved_min[cls], max_cells);
    event.config.headroom[cls] = std::min(event.config.headroom[cls], max_cells);
    event.config.mark_min[cls] = std::min(event.config.mark_min[cls], max_cells);
  }
  event.config.xon_hyst = std::min(event.config.xon_hyst, max_cells);
  applies_.push_back(event);

  uint64_t enable = event.config.out_enable;
  if ((requested_enable_ & ~enable) && write_cycle >= slot_origin_)
    ++disable_applies[(write_cycle - slot_origin_) % kSlot];
  for (int output = 0; output < kPorts; ++output)
    if ((enable & ~requested_enable_ & bit(output)) && flush_running(output)) ++enables_during_flush;
  for (int output = 0; output < kPorts; ++output) {
    bool was = requested_enable_ & bit(output);
    bool now = enable & bit(output);
    std::vector<OutPeriod>& periods = out_[output];
    if (was && !now) {
      if (!periods.empty() && periods.back().reenabled && periods.back().back_late() > event.copy) {
        // disabled again before a held enable took effect
        periods.back().reenabled = false;
        periods.back().reenable = kNever;
      } else {
        OutPeriod period;
        period.from = event.copy;
        periods.push_back(period);
      }
      for (uint64_t tag : held_) {
        CellRecord& cell = records_[tag];
        if (cell.sure && (cell.sure_copies & bit(output))) drop_sure(cell);
      }
    } else if (!was && now && !periods.empty()) {
      periods.back().reenabled = true;
      periods.back().reenable = event.copy;
    }
  }
  requested_enable_ = enable;
  revisit(event.copy);
}

void Model::flush_seen_done(int output, int64_t early, int64_t late) {
  for (OutPeriod& period : out_[output]) {
    if (period.done_known()) continue;
    if (late < period.from + 4 * kSlot)
      error("output %d: flush reported done by cycle %lld, fewer than 4 slots after it began (cycle %lld at the earliest)",
            output, static_cast<long long>(late), static_cast<long long>(period.from));
    period.done_early = std::max(early, period.from);
    period.done_late = late;
  }
  revisit(late);
}

bool Model::flush_running(int output) const {
  for (const OutPeriod& period : out_[output])
    if (!period.done_known()) return true;
  return false;
}

bool Model::definitely_out(int output, int64_t cycle) const {
  for (const OutPeriod& period : out_[output])
    if (period.from <= cycle && cycle < period.back_early()) return true;
  return false;
}

bool Model::possibly_out(int output, int64_t cycle) const {
  for (const OutPeriod& period : out_[output])
    if (period.from <= cycle && cycle < period.back_late()) return true;
  return false;
}

bool Model::possibly_in_window(int output, int64_t from, int64_t to) const {
  for (const OutPeriod& period : out_[output])
    if (period.from <= from && period.back_early() > to) return false;
  return true;
}

bool Model::definitely_in_window(int output, int64_t from, int64_t to) const {
  for (const OutPeriod& period : out_[output])
    if (period.from <= to && period.back_late() > from) return false;
  return true;
}

bool Model::flushable(int output, int64_t from) const {
  for (const OutPeriod& period : out_[output])
    if (period.back_late() > from) return true;
  return false;
}

int64_t Model::flush_start_after(int output, int64_t from) const {
  int64_t start = kNever;
  for (const OutPeriod& period : out_[output])
    if (period.from >= from) start = std::min(start, period.from);
  return start;
}

bool Model::resolved(int output, int64_t from, int64_t to) const {
  for (const OutPeriod& period : out_[output]) {
    if (period.from <= from && period.back_early() > to) return true;
    if (period.done_known() && period.from >= from && period.back_early() > to) return true;
  }
  return false;
}

void Model::fence_seen(int input, int64_t cycle) {
  if (fence_from_[input] >= kNever) error("input %d reads fenced though no double-bit error was injected", input);
  if (cycle < fence_seen_[input])
    for (const auto& [seen, levels] : xoff_history_)
      if (seen >= cycle && seen < fence_seen_[input]) fenced_xoff_check(input, seen, levels[input]);
  fence_seen_[input] = std::min(fence_seen_[input], cycle);
}

void Model::stat_clear_written(int64_t cycle) {
  // a write while a clear may still run joins it or starts another, and events between may count or not
  if (cycle > clear_done_) clear_start_ = cycle - 2;
  clear_done_ = cycle + kStatClearCycles;
  clear_open_ = true;
}

void Model::stat_clear_seen_done(int64_t penable) {
  if (!clear_open_) return;
  clear_done_ = std::min(clear_done_, penable);
  clear_open_ = false;
}

std::vector<const ActiveConfig*> Model::configs_between(int64_t from, int64_t to) const {
  std::vector<const ActiveConfig*> result;
  const ActiveConfig* settled = &applies_.front().config;
  for (const ApplyEvent& event : applies_)
    if (event.settled <= from) settled = &event.config;
  result.push_back(settled);
  for (const ApplyEvent& event : applies_)
    if (event.settled > from && event.copy <= to) result.push_back(&event.config);
  return result;
}

std::vector<uint64_t> Model::group_options(int group, int64_t cycle) const {
  uint64_t before = 0;
  std::vector<uint64_t> same_cycle;
  for (const GroupWrite& write : groups_[group]) {
    if (write.cycle < cycle) before = write.bitmap;
    else if (write.cycle == cycle) same_cycle.push_back(write.bitmap);
  }
  std::vector<uint64_t> options{before};
  for (uint64_t value : same_cycle) add_unique(options, value);
  return options;
}

uint64_t Model::new_cell(int input, CellKind kind, const Header& header) {
  CellRecord cell;
  cell.tag = records_.size();
  cell.input = input;
  cell.sequence = input_sequence_[input]++;
  cell.kind = kind;
  cell.header = header;
  records_.push_back(cell);
  return cell.tag;
}

int64_t Model::upper_bound_used(int input) const {
  int64_t total = 0;
  for (int held : held_upper_[input]) total += held;
  return total;
}

// sure cells are admitted and still held, except those whose copies wait in an egress buffer after their commit, and
// only copies of the class itself can stand for freed cells of the class
int Model::lower_bound_used(int input, int cls) const {
  int slack = 0;
  for (int output = 0; output < kPorts; ++output)
    slack += std::min(egress_now_[output], sure_copies_[input][output][cls]);
  return std::max(0, sure_[input][cls] - slack);
}

void Model::fenced_buffer_bounds(int input, int64_t& low, int64_t& high) const {
  low = high = 0;
  // the fence rises when a double-bit word is read, no earlier than the earliest read of a flip that may be found
  int64_t fence = kNever;
  for (const FlipOutcome& flip : flip_outcomes())
    if (flip.injection.input == input && flip.injection.double_bit && !flip.injection.replaced && flip.found_possible)
      fence = std::min(fence, flip.read_early);
  fence = std::max(fence == kNever ? fence_from_[input] : fence, fence_from_[input]);
  for (const CellRecord& cell : records_) {
    if (cell.input != input || cell.lost || cell.closed || cell.first_cycle < 0) continue;
    if (!offered_to_admission(cell.kind) || cell.must_drop || cell.first_cycle >= fence_seen_[input]) continue;
    std::vector<Expectation> options = expectations(cell);
    int64_t from = 0;
    int64_t to = 0;
    if (cell.last_cycle >= 0) enqueue_window(cell, from, to);

    // a copy certainly queued, never sent and never flushed keeps the cell in the buffer
    bool kept = cell.must_admit && !options.empty();
    for (const Expectation& expectation : options) {
      uint64_t waiting = expectation.queued & ~cell.departed;
      bool unflushed = false;
      for (int output = 0; output < kPorts; ++output)
        if ((waiting & bit(output)) && !flushable(output, from)) unflushed = true;
      kept &= unflushed;
    }
    if (kept) ++low;

    // freed before the earliest fence: out of the counts after the last beat, or every copy gone by then
    bool gone = false;
    if (cell.kind != CellKind::Good) {
      gone = cell.last_cycle >= 0 && malformed_free_shown(cell.first_cycle, cell.last_cycle) < fence;
    } else if (cell.last_cycle >= 0 && !options.empty()) {
      gone = true;
      for (const Expectation& expectation : options) {
        if (cell.departed & ~expectation.may) continue;
        if (expectation.may == 0 && to >= fence) gone = false;
        for (int output = 0; output < kPorts; ++output) {
          if (!(expectation.may & bit(output))) continue;
          bool copy_gone = false;
          for (const Departure& departure : cell.departures)
            if (departure.output == output && departure.present < fence) copy_gone = true;
          for (const OutPeriod& period : out_[output])
            if (!(cell.departed & bit(output)) && period.from >= from && period.done_late < fence) copy_gone = true;
          gone &= copy_gone;
        }
      }
    }
    if (!gone) ++high;
  }
}

// copies committed to an output and not yet sent: at most one more per slot, less every cell sent, at most E, and no
// more than the copies that may still be queued for it
int Model::egress_bound(int output) const {
  int pending = 0;
  for (int input = 0; input < kPorts; ++input) pending += voq_[input][output];
  int bound = std::clamp(egress_bound_[output] + 1 - egress_done_[output], 0, kEgressCells);
  return std::min(bound, pending);
}

void Model::egress_slot_update() {
  for (int output = 0; output < kPorts; ++output) {
    egress_bound_[output] = egress_bound(output);
    egress_done_[output] = 0;
  }
}

Model::Bounds Model::bounds(int input) const {
  Bounds result;
  for (int cls = 0; cls < kClasses; ++cls) {
    result.use_up[cls] = held_upper_[input][cls];
    result.head_up[cls] = head_upper_[input][cls];
    result.use_low[cls] = lower_bound_used(input, cls);
    result.total_up += result.use_up[cls];
    result.total_low += result.use_low[cls];
  }
  return result;
}

namespace {

struct PoolBounds {
  int64_t free_low = 0;
  int64_t free_up = 0;
  std::array<int64_t, kClasses> shared_up{};
  std::array<int64_t, kClasses> shared_low{};
};

template <typename BoundsType>
PoolBounds pool_bounds(const BoundsType& bounds, const ActiveConfig& config) {
  PoolBounds result;
  int64_t pool = kBufferCells;
  int64_t sum_up = 0;
  int64_t sum_low = 0;
  for (int cls = 0; cls < kClasses; ++cls) {
    pool -= config.reserved_min[cls];
    if (config.is_lossless(cls)) pool -= config.headroom[cls];
    result.shared_up[cls] = std::max<int64_t>(0, bounds.use_up[cls] - config.reserved_min[cls]);
    result.shared_low[cls] =
        std::max<int64_t>(0, bounds.use_low[cls] - bounds.head_up[cls] - config.reserved_min[cls]);
    sum_up += result.shared_up[cls];
    sum_low += result.shared_low[cls];
  }
  pool = std::max<int64_t>(0, pool);
  result.free_low = std::max<int64_t>(0, pool - sum_up);
  result.free_up = std::max<int64_t>(0, pool - sum_low);
  return result;
}

int64_t scaled(int64_t free, int alpha) { return free << alpha; }

int64_t xon_point(const ActiveConfig& config, int cls, int64_t free) {
  return std::max<int64_t>(config.reserved_min[cls] + (scaled(free, config.alpha[cls]) >> 6) - config.xon_hyst,
                           config.reserved_min[cls] / 2);
}

}  // namespace

// the counts that xoff may show at a cycle: every admission at least one slot old, every free at least two slots old,
// and any of the later ones
Model::Bounds Model::view_bounds(int input) const {
  std::array<int, kClasses> head_limit{};
  for (const ApplyEvent& event : applies_)
    for (int cls = 0; cls < kClasses; ++cls) head_limit[cls] = std::max(head_limit[cls], event.config.headroom[cls]);
  Bounds result;
  for (int cls = 0; cls < kClasses; ++cls) {
    result.use_up[cls] = held_upper_[input][cls] + recent_freed_[input][cls];
    // no class is ever charged more headroom than the largest HEADROOM it was given
    result.head_up[cls] =
        std::min<int64_t>(head_limit[cls], head_upper_[input][cls] + recent_freed_head_[input][cls]);
    result.use_low[cls] = std::max(0, lower_bound_used(input, cls) - recent_admitted_[input][cls]);
    result.total_up += result.use_up[cls];
    result.total_low += result.use_low[cls];
  }
  return result;
}

Model::XoffFlags Model::xoff_flags(const Bounds& counts, int input, int cls, int64_t cycle, bool steady) const {
  (void)input;
  XoffFlags flags;
  flags.limit_definite = flags.xon_definite = flags.lossless_all = flags.lossy_all = true;
  for (const ActiveConfig* config : configs_between(cycle - kXoffFreeLatency, cycle)) {
    bool lossless = config->is_lossless(cls);
    flags.lossless_all &= lossless;
    flags.lossy_all &= !lossless;
    PoolBounds pool = pool_bounds(counts, *config);
    int reserved = config->reserved_min[cls];
    int alpha = config->alpha[cls];
    // with head[c] zero use[c] is the charge the limit looks at; with head[c] above zero the limit held at the last
    // headroom charge, and it still holds if no other class freed a cell and no configuration changed since
    int64_t own_low = std::max<int64_t>(0, counts.use_low[cls] - reserved);
    int64_t free_up = std::max<int64_t>(0, pool.free_up + pool.shared_low[cls] - own_low);
    bool head_known = counts.head_up[cls] == 0 || steady;
    flags.limit_definite &= lossless && head_known && counts.use_low[cls] >= reserved &&
                            64 * own_low >= scaled(free_up, alpha);
    bool limit_possible = counts.use_up[cls] >= reserved && 64 * pool.shared_up[cls] >= scaled(pool.free_low, alpha);
    flags.limit_possible |= lossless && limit_possible;
    flags.admission_possible |= limit_possible;
    flags.xon_definite &= counts.use_up[cls] <= xon_point(*config, cls, pool.free_low) && counts.head_up[cls] == 0;
    flags.xon_possible |= counts.use_low[cls] <= xon_point(*config, cls, pool.free_up);
  }
  return flags;
}

// a fenced input shows the active lossless marks, and an apply may take until the last cycle of its slot
void Model::fenced_xoff_check(int input, int64_t cycle, uint8_t level) {
  uint8_t settled = static_cast<uint8_t>(applies_.front().config.lossless);
  uint8_t either = 0;
  for (size_t index = 1; index < applies_.size(); ++index) {
    const ApplyEvent& event = applies_[index];
    if (cycle < event.copy) continue;
    uint8_t marks = static_cast<uint8_t>(event.config.lossless);
    if (cycle >= event.copy + kSlot - 1) {
      settled = marks;
    } else {
      either |= static_cast<uint8_t>(settled ^ marks);
    }
  }
  ++xoff_tally_.fenced;
  uint8_t wrong = static_cast<uint8_t>((level ^ settled) & ~either);
  if (wrong)
    error("xoff[%d] reads 0x%02x at cycle %lld on the fenced input, expected the lossless marks 0x%02x (either value "
          "on 0x%02x)",
          input, level, static_cast<long long>(cycle), settled, either);
}

void Model::xoff_check(int64_t cycle, const std::vector<uint8_t>& xoff) {
  clock_ = cycle;
  while (!recent_admits_.empty() && recent_admits_.front().until <= cycle) {
    --recent_admitted_[recent_admits_.front().input][recent_admits_.front().cls];
    recent_admits_.pop_front();
  }
  while (!recent_frees_.empty() && recent_frees_.front().until <= cycle) {
    const RecentCell& cell = recent_frees_.front();
    --recent_freed_[cell.input][cell.cls];
    if (cell.head) --recent_freed_head_[cell.input][cell.cls];
    recent_frees_.pop_front();
  }
  if (cycle > slot_origin_ && (cycle - slot_origin_) % kSlot == 0) egress_slot_update();
  for (int output = 0; output < kPorts; ++output) egress_now_[output] = egress_bound(output);
  xoff_history_.emplace_back(cycle, xoff);
  while (xoff_history_.size() > static_cast<size_t>(4 * kSlot)) xoff_history_.pop_front();

  for (int input = 0; input < kPorts; ++input) {
    uint8_t level = xoff[input];
    for (int cls = 0; cls < kClasses; ++cls)
      if ((level >> cls) & 1) extend_spans(xoff_high_[input][cls], cycle);
    if (fence_seen_[input] <= cycle) {
      fenced_xoff_check(input, cycle, level);
      for (XoffState& state : xoff_state_[input]) state.seen = false;
      continue;
    }
    Bounds counts = view_bounds(input);
    bool recent_apply = false;
    for (size_t index = 1; index < applies_.size(); ++index)
      recent_apply |= applies_[index].settled + kXoffFreeLatency >= cycle;
    for (int cls = 0; cls < kClasses; ++cls) {
      XoffState& state = xoff_state_[input][cls];
      int64_t others = counts.total_up - counts.use_up[cls];
      if (counts.head_up[cls] == 0) {
        state.head_era = false;
      } else if (!state.head_era) {
        state.head_era = true;
        state.head_steady = others == 0 && !recent_apply;
      }
      if (others != 0 || recent_apply) state.head_steady = false;
      XoffFlags flags = xoff_flags(counts, input, cls, cycle, state.head_era && state.head_steady);
      if (flags.admission_possible) extend_spans(limit_possible_[input][cls], cycle);
      bool high = (level >> cls) & 1;
      bool rose = state.seen && high && !state.level;
      bool fell = state.seen && !high && state.level;
      state.level = high;
      state.seen = true;
      ++xoff_tally_.cycles;

      if (flags.lossy_all) {
        ++xoff_tally_.lossy_low;
        state.xon_since = kNever;
        if (high)
          error("xoff[%d][%d] high at cycle %lld for a lossy class", input, cls, static_cast<long long>(cycle));
        continue;
      }
      // between a double-bit error and the read of FENCED only a lossy class is known
      if (possibly_fenced(input)) {
        state.seen = false;
        continue;
      }

      if (flags.limit_possible) ++xoff_tally_.limit_possible;
      if (flags.limit_possible) state.xon_since = kNever;
      else if (flags.xon_definite && state.xon_since == kNever) state.xon_since = cycle;

      if (flags.limit_definite) {
        ++xoff_tally_.limit_high;
        if (!high)
          error("xoff[%d][%d] low at cycle %lld with the class at its limit by every admission a slot old and every "
                "free (buffer cells %lld to %lld)",
                input, cls, static_cast<long long>(cycle), static_cast<long long>(counts.use_low[cls]),
                static_cast<long long>(counts.use_up[cls]));
      }
      if (state.xon_since <= cycle) {
        ++xoff_tally_.xon_low;
        if (high)
          error("xoff[%d][%d] high at cycle %lld, below its XON point with no headroom cell since cycle %lld and never "
                "at its limit since (at most %lld cells)",
                input, cls, static_cast<long long>(cycle), static_cast<long long>(state.xon_since),
                static_cast<long long>(counts.use_up[cls]));
      }
      if (rose) {
        ++xoff_tally_.rises;
        if (flags.lossless_all) ++xoff_tally_.lossless_rises;
        if (!flags.limit_possible)
          error("xoff[%d][%d] rose at cycle %lld with the class below its limit (at most %lld cells)", input, cls,
                static_cast<long long>(cycle), static_cast<long long>(counts.use_up[cls]));
      }
      if (fell) {
        ++xoff_tally_.falls;
        if (flags.lossless_all && !flags.xon_possible)
          error("xoff[%d][%d] fell at cycle %lld with the class above its XON point (at least %lld cells)", input, cls,
                static_cast<long long>(cycle), static_cast<long long>(counts.use_low[cls]));
      }
    }
  }
}

void Model::print_xoff_tally(const std::string& name) const {
  const XoffTally& tally = xoff_tally_;
  std::printf(
      "RESULT %s xoff checks: class cycles %llu, lossy low %llu, at the limit high %llu, below XON low %llu, rises "
      "%llu, falls %llu, fenced %llu, limit possible %llu\n",
      name.c_str(), static_cast<unsigned long long>(tally.cycles), static_cast<unsigned long long>(tally.lossy_low),
      static_cast<unsigned long long>(tally.limit_high), static_cast<unsigned long long>(tally.xon_low),
      static_cast<unsigned long long>(tally.rises), static_cast<unsigned long long>(tally.falls),
      static_cast<unsigned long long>(tally.fenced), static_cast<unsigned long long>(tally.limit_possible));
}

void Model::require_xoff_checks() {
  bool reached = xoff_tally_.lossless_rises > 0 || xoff_tally_.limit_possible > 0;
  if (reached && xoff_tally_.limit_high + xoff_tally_.rises == 0)
    error("a lossless class reached its limit, but xoff was never checked against the limit");
}

void Model::first_beat(uint64_t tag, int64_t cycle) {
  CellRecord& cell = records_[tag];
  cell.first_cycle = cycle;
  if (cell.kind == CellKind::Good) payload_ceiling_ = std::max(payload_ceiling_, cell.header.length);
  if (!offered_to_admission(cell.kind)) return;

  if (cell.header.multicast) cell.header_sets = group_options(cell.header.dest, cycle);
  else cell.header_sets.assign(1, bit(cell.header.dest));

  // every rule is monotone in use, so bounds on use that decide the rule decide the cell
  int cls = cell.header.cls;
  Bounds counts = bounds(cell.input);
  while (!late_releases_.empty() && late_releases_.front().reusable + kMalformedReuseSlack <= cycle)
    late_releases_.pop_front();
  for (const LateRelease& late : late_releases_) {
    if (late.input != cell.input) continue;
    ++counts.total_up;
    if (late.sure && cycle < late.reusable) ++counts.total_low;
    if (cycle >= late.decided) continue;
    ++counts.use_up[late.cls];
    if (late.head) ++counts.head_up[late.cls];
    if (late.sure) ++counts.use_low[late.cls];
  }
  bool admit_all = fence_from_[cell.input] >= kNever;
  bool drop_all = true;
  bool any_lossless = false;
  for (const ActiveConfig* config : configs_between(cycle, cycle)) {
    PoolBounds pool = pool_bounds(counts, *config);
    bool lossless = config->is_lossless(cls);
    any_lossless |= lossless;
    int reserved = config->reserved_min[cls];
    int alpha = config->alpha[cls];
    bool below_limit = counts.use_up[cls] < reserved || 64 * pool.shared_up[cls] < scaled(pool.free_low, alpha);
    bool headroom = lossless && counts.head_up[cls] < config->headroom[cls];
    admit_all &= counts.total_up < kBufferCells && (below_limit || headroom);
    if (lossless && !below_limit) cell.possibly_head = true;
    bool over_limit = counts.use_low[cls] - counts.head_up[cls] >= reserved &&
                      64 * pool.shared_low[cls] >= scaled(pool.free_up, alpha);
    drop_all &= counts.total_low >= kBufferCells || (!lossless && over_limit);
  }
  cell.must_admit = admit_all;
  cell.must_drop = drop_all || fence_seen_[cell.input] <= cycle;
  if (any_lossless && !cell.must_admit) ++possible_lossless_drops_;
  if (cell.must_admit) {
    recent_admits_.push_back({cycle + kXoffAdmitLatency, cell.input, cls, false});
    ++recent_admitted_[cell.input][cls];
  }

  ++held_upper_[cell.input][cls];
  last_busy_[cell.input] = kNever;
  if (cell.possibly_head) ++head_upper_[cell.input][cls];
  cell.counted = true;
  held_.insert(tag);
  if (cell.must_admit) {
    cell.sure = true;
    ++sure_[cell.input][cls];
  }
}

void Model::drop_sure(CellRecord& cell) {
  if (!cell.sure) return;
  --sure_[cell.input][cell.header.cls];
  for (int output = 0; output < kPorts; ++output)
    if (cell.sure_copies & bit(output)) --sure_copies_[cell.input][output][cell.header.cls];
  cell.sure = false;
  cell.sure_copies = 0;
}

// queued in the first slot that starts at least kEnqueueDelay cycles after the last beat
void Model::enqueue_window(const CellRecord& cell, int64_t& from, int64_t& to) const {
  int64_t due = cell.last_cycle + kEnqueueDelay - slot_origin_;
  int64_t slot = (due + kSlot - 1) / kSlot;
  from = slot_origin_ + slot * kSlot;
  to = from + kSlot - 1;
}

std::vector<Expectation> Model::expectations(const CellRecord& cell) const {
  if (cell.closed) return cell.closed_expectations;
  std::vector<Expectation> result;
  if (cell.kind != CellKind::Good || cell.last_cycle < 0) return result;
  int64_t from = 0;
  int64_t to = 0;
  enqueue_window(cell, from, to);
  for (uint64_t set : cell.header_sets) {
    Expectation expectation;
    for (int output = 0; output < kPorts; ++output) {
      if (!(set & bit(output))) continue;
      bool possible = possibly_in_window(output, from, to);
      bool definite = definitely_in_window(output, from, to);
      if (possible) expectation.may |= bit(output);
      if (definite) expectation.queued |= bit(output);
      if (definite && !flushable(output, from)) expectation.must |= bit(output);
    }
    if (cell.must_drop) expectation.must = expectation.may = expectation.queued = 0;
    // a fenced input never sends its queued cells and may drop a cell in reception
    if (possibly_fenced(cell.input)) expectation.must = 0;
    if (cell.last_cycle + 3 * kSlot >= fence_from_[cell.input]) expectation.queued = 0;
    result.push_back(expectation);
  }
  return result;
}

bool Model::satisfied(const CellRecord& cell) const {
  for (const Expectation& expectation : expectations(cell))
    if ((expectation.must & ~cell.departed) == 0 && (cell.departed & ~expectation.may) == 0) return true;
  return false;
}

bool Model::freed(const CellRecord& cell) const {
  if (possibly_fenced(cell.input)) return false;
  int64_t from = 0;
  int64_t to = 0;
  enqueue_window(cell, from, to);
  bool any = false;
  for (const Expectation& expectation : expectations(cell)) {
    if (cell.departed & ~expectation.may) continue;
    any = true;
    uint64_t waiting = expectation.may & ~cell.departed;
    for (int output = 0; output < kPorts; ++output)
      if ((waiting & bit(output)) && !resolved(output, from, to)) return false;
  }
  return any;
}

void Model::last_beat(uint64_t tag, int64_t cycle) {
  CellRecord& cell = records_[tag];
  cell.last_cycle = cycle;
  if (!offered_to_admission(cell.kind)) return;
  if (cell.kind != CellKind::Good) {
    releases_.push({malformed_free_shown(cell.first_cycle, cycle), tag});
    return;
  }
  std::vector<Expectation> options = expectations(cell);
  if (cell.sure) {
    if (options.size() == 1 && options[0].must == options[0].may && options[0].must != 0) {
      cell.sure_copies = options[0].must;
      for (int output = 0; output < kPorts; ++output)
        if (cell.sure_copies & bit(output)) ++sure_copies_[cell.input][output][cell.header.cls];
    } else {
      drop_sure(cell);
    }
  }
  uint64_t reach = 0;
  for (const Expectation& expectation : options) reach |= expectation.may;
  for (int output = 0; output < kPorts; ++output)
    if (reach & bit(output)) ++voq_[cell.input][output];
  releases_.push({cycle + 3 * kSlot, tag});
  if (cell.must_admit && !satisfied(cell)) open_.insert(tag);
}

void Model::release(CellRecord& cell) {
  drop_sure(cell);
  held_.erase(cell.tag);
  if (!cell.counted) return;
  cell.counted = false;
  --held_upper_[cell.input][cell.header.cls];
  if (upper_bound_used(cell.input) == 0) last_busy_[cell.input] = clock_;
  if (cell.possibly_head) --head_upper_[cell.input][cell.header.cls];

  // the free happened before the model saw the last copy leave, and xoff may show it up to two slots later
  recent_frees_.push_back({clock_ + kXoffFreeLatency, cell.input, cell.header.cls, cell.possibly_head});
  ++recent_freed_[cell.input][cell.header.cls];
  if (cell.possibly_head) ++recent_freed_head_[cell.input][cell.header.cls];
}

void Model::revisit(int64_t cycle) {
  (void)cycle;
  std::vector<uint64_t> done;
  for (uint64_t tag : held_) {
    const CellRecord& cell = records_[tag];
    if (cell.kind == CellKind::Good && cell.last_cycle >= 0 && !cell.lost && freed(cell)) done.push_back(tag);
  }
  for (uint64_t tag : done) {
    CellRecord& cell = records_[tag];
    cell.settled = true;
    release(cell);
    open_.erase(tag);
  }
  std::vector<uint64_t> answered;
  for (uint64_t tag : open_)
    if (satisfied(records_[tag])) answered.push_back(tag);
  for (uint64_t tag : answered) open_.erase(tag);
}

void Model::tick(int64_t cycle) {
  clock_ = cycle;
  while (!releases_.empty() && releases_.top().cycle <= cycle) {
    CellRecord& cell = records_[releases_.top().tag];
    releases_.pop();
    if (cell.lost) continue;
    if (cell.kind != CellKind::Good) {
      LateRelease late{malformed_free_decided(cell.first_cycle, cell.last_cycle),
                       malformed_reusable(cell.first_cycle, cell.last_cycle), cell.input, cell.header.cls,
                       cell.possibly_head, cell.sure};
      bool counted = cell.counted;
      release(cell);
      if (counted) late_releases_.push_back(late);
      continue;
    }
    if (freed(cell)) {
      cell.settled = true;
      release(cell);
      open_.erase(cell.tag);
    }
  }
}

void Model::departure(int output, const uint8_t* bytes, int64_t start_cycle, int64_t present_cycle,
                      int64_t end_cycle) {
  uint64_t tag = payload_tag(bytes);
  if (tag >= records_.size()) {
    error("output %d cycle %lld: cell with no known tag left (bytes 16..23 do not name an offered cell)", output,
          static_cast<long long>(start_cycle));
    return;
  }
  clock_ = end_cycle;
  ++egress_done_[output];
  egress_presented(output, tag, present_cycle);
  CellRecord& cell = records_[tag];
  bool marked = false;
  if (!payload_ok(bytes, tag))
    error("output %d cycle %lld: cell %llu from input %d left with changed payload bytes", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input);
  if (cell.kind == CellKind::Good) {
    const char* fault = header_change(cell.header, bytes, marked);
    if (fault)
      error("output %d cycle %lld: cell %llu from input %d left with header %s: %s", output,
            static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input,
            header_bytes(bytes).c_str(), fault);
  }

  if (cell.kind != CellKind::Good) {
    error("output %d cycle %lld: malformed cell %llu (%s) from input %d was transmitted", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), kind_name(cell.kind), cell.input);
    return;
  }
  if (cell.lost || cell.closed) {
    error("output %d cycle %lld: cell %llu from input %d received before a reset was transmitted after it", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input);
    return;
  }
  if (cell.last_cycle < 0) {
    error("output %d cycle %lld: cell %llu left before its last beat was received", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag));
    return;
  }
  if (cell.departed & bit(output)) {
    error("output %d cycle %lld: cell %llu from input %d transmitted twice", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input);
    return;
  }
  if (cell.must_drop) {
    error("output %d cycle %lld: cell %llu from input %d class %d was transmitted, but the admission rules drop it",
          output, static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input,
          cell.header.cls);
    return;
  }
  uint64_t reach = 0;
  for (const Expectation& expectation : expectations(cell)) reach |= expectation.may;
  if (!(reach & bit(output))) {
    error("output %d cycle %lld: cell %llu from input %d is not destined to this output (allowed 0x%llx)", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input,
          static_cast<unsigned long long>(reach));
    return;
  }
  for (const OutPeriod& period : out_[output])
    if (present_cycle > period.from && present_cycle < period.back_early())
      error("output %d: cell %llu from input %d first presented at cycle %lld, after the output left service at cycle "
            "%lld at the latest",
            output, static_cast<unsigned long long>(tag), cell.input, static_cast<long long>(present_cycle),
            static_cast<long long>(period.from));
  if (possibly_fenced(cell.input) && cell.first_cycle > fence_seen_[cell.input])
    error("output %d cycle %lld: cell %llu arrived at input %d after it was fenced and was transmitted", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input);

  int64_t& last = last_sequence_[cell.input][output][cell.header.cls];
  if (static_cast<int64_t>(cell.sequence) < last)
    error("output %d cycle %lld: cell %llu from input %d class %d overtook a later cell of the same queue", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input, cell.header.cls);
  last = std::max<int64_t>(last, static_cast<int64_t>(cell.sequence));

  int64_t earliest = cell.last_cycle + static_cast<int64_t>(kEngines) * kSlot + 1;
  if (start_cycle < earliest)
    error("output %d cycle %lld: cell %llu left %lld cycles after its last beat, sooner than L slots after queueing",
          output, static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag),
          static_cast<long long>(start_cycle - cell.last_cycle));

  if (output_first_start_[output] < 0) output_first_start_[output] = start_cycle;
  ++output_cells_[output];
  if (static_cast<int64_t>(output_cells_[output] - 1) * kSlot > start_cycle - output_first_start_[output])
    error("output %d cycle %lld: more than one cell per slot transmitted", output, static_cast<long long>(start_cycle));

  cell.departed |= bit(output);
  cell.departures.push_back({output, start_cycle, end_cycle, present_cycle});
  cell.departures.back().marked = marked;
  mark_egress_count(output, tag, cell.header.cls, present_cycle, cell.departures.back());
  ++served_[cell.input][output];
  if (voq_[cell.input][output] > 0) --voq_[cell.input][output];
  if (cell.sure && (cell.sure_copies & bit(output))) {
    cell.sure_copies &= ~bit(output);
    --sure_copies_[cell.input][output][cell.header.cls];
    if (cell.sure_copies == 0) drop_sure(cell);
  }
  if (satisfied(cell)) open_.erase(tag);
  else open_.insert(tag);
  if (freed(cell)) {
    cell.settled = true;
    release(cell);
  }
}

void Model::egress_beat(int output, int64_t cycle, bool last_beat) {
  if (last_beat) egress_latest_[output] = cycle;
  if (last_beat) egress_last(output, cycle);
  bool out = false;
  for (const OutPeriod& period : out_[output]) out |= period.from <= cycle && cycle < period.back_late();

  // the discards of a flush are not seen, so the buffer counts as empty until the output is surely back
  if (out) egress_cells_[output].clear();
  else if (last_beat) egress_cells_[output].push_back(cycle);
}

// The sent cell is taken to be the oldest one held. The cells left then look younger than they are, so the rule is
// never applied to a cell that is not old enough.
void Model::egress_sent(int output) {
  if (!egress_cells_[output].empty()) egress_cells_[output].pop_front();
}

void Model::quantum_written(int cls, int bytes) {
  bytes &= 0xFFF;
  if (bytes != 0) quantum_floor_[cls] = std::min(quantum_floor_[cls], bytes);
}

// called for the cycle after a last beat was accepted, with tx_tready high in both cycles
void Model::back_to_back_check(int output, int64_t cycle, bool valid) {
  const std::deque<int64_t>& held = egress_cells_[output];
  if (held.empty() || held.front() > cycle - kBackToBackLead) return;
  for (int quantum : quantum_floor_)
    if (quantum < payload_ceiling_) return;
  for (const OutPeriod& period : out_[output])
    if (period.from <= cycle && period.back_late() > cycle - 2 * kSlot) return;
  ++back_to_back_checks_;
  if (!valid)
    error("output %d: tx_tvalid low at cycle %lld after a last beat on a ready port, with %zu complete cells in the "
          "egress buffer, the oldest since cycle %lld and the newest since cycle %lld",
          output, static_cast<long long>(cycle), held.size(), static_cast<long long>(held.front()),
          static_cast<long long>(held.back()));
}

uint64_t Model::served_since(int output, int cls, int64_t cycle) const {
  uint64_t count = 0;
  for (const CellRecord& cell : records_) {
    if (cell.lost || cell.header.cls != cls || !(cell.departed & bit(output))) continue;
    for (const Departure& departure : cell.departures)
      if (departure.output == output && departure.cycle > clear_done_ && departure.end <= cycle) ++count;
  }
  return count;
}

// the ninth cycle after the last beat, or after the cycle S - 1 cycles after the first beat when that is later
int64_t Model::malformed_flag_cycle(uint64_t tag) const {
  const CellRecord& cell = records_[tag];
  if (cell.first_cycle < 0 || cell.last_cycle < 0) return kNever;
  return std::max(cell.last_cycle, cell.first_cycle + kSlot - 1) + 9;
}

// an event in these cycles against the last counter clear: cleared, perhaps counted, or counted
Model::ClearSide Model::clear_side(int64_t early, int64_t late) const {
  if (late < clear_start_) return ClearSide::Before;
  if (early > clear_done_) return ClearSide::After;
  return ClearSide::During;
}

CounterExpectation Model::counters() const {
  CounterExpectation result;
  result.accepted.resize(kPorts);
  result.dropped.resize(kPorts);
  result.flushed.resize(kPorts);
  result.malformed.resize(kPorts);
  result.served.resize(kPorts);
  result.discarded.resize(kPorts);
  result.marked.resize(kPorts);
  result.offered.resize(kPorts);
  result.corrected.resize(kPorts);
  result.uncorrectable.resize(kPorts);
  auto count = [](CounterRange& range, ClearSide side, bool certain = true, bool possible = true) {
    range.low += certain && possible && side == ClearSide::After;
    range.high += possible && side != ClearSide::Before;
  };

  // a corrected or uncorrectable word counts when it is read
  for (const FlipOutcome& flip : flip_outcomes()) {
    if (flip.injection.replaced || !flip.found_possible) continue;
    auto& range = (flip.injection.double_bit ? result.uncorrectable : result.corrected)[flip.injection.input]
                                                                                       [flip.injection.memory];
    count(range, clear_side(flip.read_early, flip.read_late), flip.found_certain);
  }
  std::vector<std::array<uint64_t, kClasses>> at_input(kPorts);
  for (auto& row : at_input) row.fill(0);
  std::vector<std::array<std::vector<uint64_t>, kClasses>> left_unsure(kPorts);
  for (auto& row : left_unsure)
    for (auto& outputs : row) outputs.assign(kPorts, 0);

  for (const CellRecord& cell : records_) {
    if (cell.lost || cell.closed || cell.first_cycle < slot_origin_) continue;
    int input = cell.input;
    int cls = cell.header.cls;
    if (cell.kind == CellKind::Good)
      for (const Departure& departure : cell.departures) {
        count(result.served[departure.output][cls], clear_side(departure.end, departure.end));
        if (departure.marked) count(result.marked[departure.output][cls], clear_side(departure.end, departure.end));
      }
    if (cell.last_cycle < 0) continue;
    if (cell.kind != CellKind::Good) {
      count(result.malformed[input], clear_side(cell.last_cycle, malformed_flag_cycle(cell.tag)));
      continue;
    }

    std::vector<Expectation> options = expectations(cell);
    bool queued_possible = cell.departed != 0;
    bool queued_definite = cell.departed != 0 || (cell.must_admit && !options.empty());
    for (const Expectation& expectation : options) {
      if (expectation.may != 0) queued_possible = true;
      if (expectation.queued == 0) queued_definite = cell.departed != 0;
    }
    if (cell.must_drop && cell.departed == 0) queued_possible = false;

    // queued in the enqueue slot, dropped at admission a few cycles after the first beat or with an empty set there
    int64_t from = 0;
    int64_t to = 0;
    enqueue_window(cell, from, to);
    int64_t decided_early = queued_definite ? from : cell.first_cycle;
    int64_t decided_late = cell.must_drop && !queued_possible ? cell.first_cycle + 4 : to + 2;
    ClearSide decided = clear_side(decided_early, decided_late);
    count(result.offered[input][cls], decided);
    count(result.accepted[input][cls], decided, queued_definite, queued_possible);
    count(result.dropped[input][cls], decided, !queued_possible, !queued_definite);

    if (cell.first_cycle > clear_done_) {
      bool lossless = false;
      for (const ActiveConfig* config : configs_between(cell.first_cycle, cell.first_cycle))
        lossless |= config->is_lossless(cls);
      if (lossless) ++result.lossless_offered;
      bool determinate = !options.empty() && !possibly_fenced(input);
      for (const Expectation& expectation : options)
        determinate &= expectation.must == expectation.may && expectation.must != 0;
      if (lossless && cell.departed == 0 && determinate) ++result.known_lossless_drops;
    }

    // only a flush of the output removes a copy, also at a fenced input, and it counts the copy while it runs
    uint64_t removable = 0;
    uint64_t removed = 0;
    std::array<ClearSide, 64> side{};
    for (int output = 0; output < kPorts; ++output) {
      if (flushable(output, from)) removable |= bit(output);
      if (resolved(output, from, to)) removed |= bit(output);
      int64_t early = kNever;
      int64_t late = 0;
      for (const OutPeriod& period : out_[output]) {
        if (period.back_late() <= from) continue;
        early = std::min(early, std::max(period.from, from));
        late = std::max(late, period.done_late);
      }
      side[output] = early < kNever ? clear_side(early, late) : ClearSide::Before;
    }
    uint64_t counted = 0;
    uint64_t maybe_counted = 0;
    for (int output = 0; output < kPorts; ++output) {
      if (side[output] == ClearSide::After) counted |= bit(output);
      if (side[output] != ClearSide::Before) maybe_counted |= bit(output);
    }
    int definite_copies = INT32_MAX;
    int possible_copies = 0;
    uint64_t possible_outputs = 0;
    uint64_t definite_outputs = kPortMask;
    bool any_option = false;
    for (const Expectation& expectation : options) {
      if (cell.departed & ~expectation.may) continue;
      any_option = true;
      uint64_t definite_set = queued_definite ? expectation.queued & removed & counted & ~cell.departed : 0;
      uint64_t possible_set = queued_possible ? expectation.may & removable & maybe_counted & ~cell.departed : 0;
      definite_copies = std::min(definite_copies, popcount(definite_set));
      definite_outputs &= definite_set;
      possible_copies = std::max(possible_copies, popcount(possible_set));
      possible_outputs |= possible_set;
    }
    if (definite_copies == INT32_MAX) definite_copies = 0;
    if (!any_option) definite_outputs = 0;
    result.flushed[input][cls].high += possible_copies;
    result.removed_total[cls].low += definite_copies;
    result.removed_total[cls].high += possible_copies;
    for (int output = 0; output < kPorts; ++output) {
      if (possible_outputs & bit(output)) ++result.discarded[output][cls].high;
      if (!(definite_outputs & bit(output))) continue;
      // a copy queued fewer than L - 1 slots before its flush began was still in its queue then
      if (flush_start_after(output, from) < from + static_cast<int64_t>(kEngines - 1) * kSlot)
        ++at_input[input][cls];
      else
        ++left_unsure[input][cls][output];
    }
  }

  // Every removed copy counts once, as flushed at its input or, when it had left the input, as discarded at its
  // output. A flush finds at most E cells in the egress buffer, committed ones included, so at most E of the copies
  // that may have left count as discarded.
  std::vector<uint64_t> egress_room(kPorts, 0);
  for (int output = 0; output < kPorts; ++output)
    for (const OutPeriod& period : out_[output])
      if (period.back_late() >= clear_start_) egress_room[output] += kEgressCells;
  auto beyond = [](uint64_t copies, uint64_t room) { return copies > room ? copies - room : 0; };
  for (int input = 0; input < kPorts; ++input)
    for (int cls = 0; cls < kClasses; ++cls) {
      CounterRange& flushed = result.flushed[input][cls];
      flushed.low = at_input[input][cls];
      for (int output = 0; output < kPorts; ++output)
        flushed.low += beyond(left_unsure[input][cls][output], egress_room[output]);
      result.flushed_total.low += at_input[input][cls];
      result.flushed_total.high += flushed.high;
    }
  result.discarded_output.resize(kPorts);
  for (int output = 0; output < kPorts; ++output) {
    uint64_t unsure = 0;
    for (int input = 0; input < kPorts; ++input)
      for (int cls = 0; cls < kClasses; ++cls) unsure += left_unsure[input][cls][output];
    result.flushed_total.low += beyond(unsure, egress_room[output]);
    for (int cls = 0; cls < kClasses; ++cls) {
      CounterRange& discarded = result.discarded[output][cls];
      discarded.high = std::min(discarded.high, egress_room[output]);
      result.discarded_output[output].high += discarded.high;
    }
    result.discarded_output[output].high = std::min(result.discarded_output[output].high, egress_room[output]);
  }
  return result;
}

void Model::print_open(int limit) const {
  int printed = 0;
  for (uint64_t tag : open_) {
    if (printed++ == limit) break;
    const CellRecord& cell = records_[tag];
    std::vector<Expectation> options = expectations(cell);
    std::printf(
        "OPEN cell %llu input %d class %d %s dest %d first %lld last %lld must 0x%llx may 0x%llx departed 0x%llx\n",
        static_cast<unsigned long long>(tag), cell.input, cell.header.cls, cell.header.multicast ? "group" : "output",
        cell.header.dest, static_cast<long long>(cell.first_cycle), static_cast<long long>(cell.last_cycle),
        static_cast<unsigned long long>(options.empty() ? 0 : options.front().must),
        static_cast<unsigned long long>(options.empty() ? 0 : options.front().may),
        static_cast<unsigned long long>(cell.departed));
  }
}

int Model::max_voq_length() const {
  int longest = 0;
  for (const auto& row : voq_)
    for (int length : row) longest = std::max(longest, length);
  return longest;
}

void Model::final_check(bool expect_no_drops) {
  dropped_ = 0;
  for (const CellRecord& cell : records_) {
    if (cell.lost || cell.first_cycle < 0 || cell.kind != CellKind::Good) continue;
    if (cell.last_cycle < 0) {
      error("cell %llu from input %d: reception never finished", static_cast<unsigned long long>(cell.tag),
            cell.input);
      continue;
    }
    std::vector<Expectation> options = expectations(cell);
    bool any_may = false;
    for (const Expectation& expectation : options) any_may |= expectation.may != 0;
    if (cell.departed == 0) {
      ++dropped_;
      bool any_must = false;
      for (const Expectation& expectation : options) any_must |= expectation.must != 0;
      bool all_must = !options.empty();
      for (const Expectation& expectation : options) all_must &= expectation.must != 0;
      if (all_must && cell.must_admit)
        error("cell %llu from input %d class %d (first beat cycle %lld): admission had room, never transmitted",
              static_cast<unsigned long long>(cell.tag), cell.input, cell.header.cls,
              static_cast<long long>(cell.first_cycle));
      else if (any_must && expect_no_drops)
        error("cell %llu from input %d class %d (first beat cycle %lld): drop not expected in this test, never "
              "transmitted",
              static_cast<unsigned long long>(cell.tag), cell.input, cell.header.cls,
              static_cast<long long>(cell.first_cycle));
      (void)any_may;
      continue;
    }
    if (satisfied(cell)) continue;
    error("cell %llu from input %d: transmitted on 0x%llx, expected at least 0x%llx and at most 0x%llx",
          static_cast<unsigned long long>(cell.tag), cell.input, static_cast<unsigned long long>(cell.departed),
          static_cast<unsigned long long>(options.empty() ? 0 : options.front().must),
          static_cast<unsigned long long>(options.empty() ? 0 : options.front().may));
  }
}

}  // namespace mv
