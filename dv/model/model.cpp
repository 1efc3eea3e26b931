#include "model.h"

#include <algorithm>
#include <cstdarg>
#include <cstdio>
#include <cstring>

namespace mv {

namespace {

constexpr int kErrorPrintLimit = 40;

uint64_t bit(int index) { return 1ull << index; }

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

bool offered_to_admission(CellKind kind) {
  return kind != CellKind::HeaderCheck && kind != CellKind::Reserved && kind != CellKind::DestRange &&
         kind != CellKind::Length;
}

Model::Model()
    : input_sequence_(kPorts, 0),
      groups_(kGroups),
      held_upper_(kPorts),
      last_sequence_(kPorts, std::vector<std::array<int64_t, kClasses>>(kPorts)),
      voq_(kPorts, std::vector<int>(kPorts, 0)),
      served_(kPorts, std::vector<uint64_t>(kPorts, 0)),
      output_first_start_(kPorts, -1),
      output_cells_(kPorts, 0) {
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
  for (CellRecord& cell : records_) {
    if (cell.first_cycle < 0 || cell.lost) continue;
    if (cell.settled) continue;
    if (cell.kind != CellKind::Good && cell.last_cycle >= 0) continue;
    cell.lost = true;
  }
  for (auto& held : held_upper_) held.fill(0);
  for (auto& row : voq_) std::fill(row.begin(), row.end(), 0);
  while (!releases_.empty()) releases_.pop();
  open_.clear();
  for (auto& writes : groups_) writes.clear();
  for (CellRecord& cell : records_) cell.counted = false;
}

void Model::reset_end(int64_t first_cycle) {
  slot_origin_ = first_cycle;
  applies_.clear();
  ApplyEvent initial;
  initial.earliest = initial.latest = first_cycle;
  initial.config.out_enable = kPortMask;
  initial.config.reserved_min.fill(kBufferCells / 64);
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
    if (cell.kind == CellKind::Good && cell.last_cycle >= 0)
      for (int output = 0; output < kPorts; ++output)
        if ((bitmap & ~reach) & bit(output)) ++voq_[cell.input][output];
  }
}

void Model::apply(const ActiveConfig& shadow, int64_t write_cycle) {
  ApplyEvent event;
  event.earliest = next_slot_start(write_cycle + 1);
  event.latest = event.earliest + kSlot;
  event.config = shadow;
  event.config.out_enable &= kPortMask;
  applies_.push_back(event);
}

const ActiveConfig& Model::config_at(int64_t cycle) const {
  const ActiveConfig* config = &applies_.front().config;
  for (const ApplyEvent& event : applies_)
    if (event.earliest <= cycle) config = &event.config;
  return *config;
}

std::vector<uint64_t> Model::enable_options(int64_t from, int64_t to) const {
  std::vector<uint64_t> options;
  const ActiveConfig* settled = &applies_.front().config;
  for (const ApplyEvent& event : applies_)
    if (event.latest <= from) settled = &event.config;
  options.push_back(settled->out_enable);
  for (const ApplyEvent& event : applies_)
    if (event.latest > from && event.earliest <= to) add_unique(options, event.config.out_enable);
  return options;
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

void Model::first_beat(uint64_t tag, int64_t cycle) {
  CellRecord& cell = records_[tag];
  cell.first_cycle = cycle;
  if (!offered_to_admission(cell.kind)) return;

  if (cell.header.multicast) cell.header_sets = group_options(cell.header.dest, cycle);
  else cell.header_sets.assign(1, bit(cell.header.dest));

  // admission is monotone in use, so an upper bound on use that admits proves the cell admitted
  const ActiveConfig& config = config_at(cycle);
  const auto& held = held_upper_[cell.input];
  int64_t used = 0;
  int64_t reserved = 0;
  int64_t shared_used = 0;
  for (int cls = 0; cls < kClasses; ++cls) {
    used += held[cls];
    reserved += config.reserved_min[cls];
    shared_used += std::max(0, held[cls] - config.reserved_min[cls]);
  }
  int64_t pool = std::max<int64_t>(0, kBufferCells - reserved);
  bool below_reserved = held[cell.header.cls] < config.reserved_min[cell.header.cls];
  cell.must_admit = used < kBufferCells && (below_reserved || shared_used < pool);

  ++held_upper_[cell.input][cell.header.cls];
  cell.counted = true;
}

void Model::last_beat(uint64_t tag, int64_t cycle) {
  CellRecord& cell = records_[tag];
  cell.last_cycle = cycle;
  if (!offered_to_admission(cell.kind)) return;
  if (cell.kind != CellKind::Good) {
    releases_.push({cycle + 2 * kSlot, tag});
    return;
  }
  uint64_t reach = 0;
  for (uint64_t set : cell.header_sets) reach |= set;
  for (int output = 0; output < kPorts; ++output)
    if (reach & bit(output)) ++voq_[cell.input][output];
  releases_.push({cycle + 3 * kSlot, tag});
  if (cell.must_admit) open_.insert(tag);
}

std::vector<uint64_t> Model::candidates(const CellRecord& cell) const {
  std::vector<uint64_t> result;
  if (cell.kind != CellKind::Good || cell.last_cycle < 0) return result;
  int64_t slot = (cell.last_cycle - slot_origin_) / kSlot;
  int64_t from = slot_origin_ + slot * kSlot;
  int64_t to = from + 3 * kSlot - 1;
  for (uint64_t set : cell.header_sets)
    for (uint64_t enable : enable_options(from, to)) add_unique(result, set & enable);
  return result;
}

bool Model::complete(const CellRecord& cell) const { return contains(candidates(cell), cell.departed); }

void Model::release(CellRecord& cell) {
  if (!cell.counted) return;
  cell.counted = false;
  --held_upper_[cell.input][cell.header.cls];
}

void Model::tick(int64_t cycle) {
  while (!releases_.empty() && releases_.top().cycle <= cycle) {
    CellRecord& cell = records_[releases_.top().tag];
    releases_.pop();
    if (cell.lost) continue;
    if (cell.kind != CellKind::Good) {
      release(cell);
      continue;
    }
    std::vector<uint64_t> options = candidates(cell);
    bool any_nonempty = false;
    for (uint64_t set : options) any_nonempty |= set != 0;
    if (!any_nonempty) {
      cell.settled = true;
      release(cell);
      open_.erase(cell.tag);
    }
  }
}

void Model::departure(int output, const uint8_t* bytes, int64_t start_cycle) {
  uint64_t tag = payload_tag(bytes);
  if (tag >= records_.size()) {
    error("output %d cycle %lld: cell with no known tag left (bytes 16..23 do not name an offered cell)", output,
          static_cast<long long>(start_cycle));
    return;
  }
  CellRecord& cell = records_[tag];
  uint8_t header[16];
  encode_header(header, cell.header);
  bool header_same = true;
  if (cell.kind == CellKind::Good)
    for (int index = 0; index < 16; ++index) header_same &= header[index] == bytes[index];
  if (!payload_ok(bytes, tag) || !header_same)
    error("output %d cycle %lld: cell %llu from input %d left with changed bytes", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input);

  if (cell.kind != CellKind::Good) {
    error("output %d cycle %lld: malformed cell %llu (%s) from input %d was transmitted", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), kind_name(cell.kind), cell.input);
    return;
  }
  if (cell.lost) {
    error("output %d cycle %lld: cell %llu from input %d held across a reset was transmitted", output,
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
  uint64_t reach = 0;
  for (uint64_t set : candidates(cell)) reach |= set;
  if (!(reach & bit(output))) {
    error("output %d cycle %lld: cell %llu from input %d is not destined to this output (allowed 0x%llx)", output,
          static_cast<long long>(start_cycle), static_cast<unsigned long long>(tag), cell.input,
          static_cast<unsigned long long>(reach));
    return;
  }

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
  cell.departures.push_back({output, start_cycle});
  ++served_[cell.input][output];
  if (voq_[cell.input][output] > 0) --voq_[cell.input][output];
  if (complete(cell)) {
    cell.settled = true;
    release(cell);
    open_.erase(tag);
  } else {
    open_.insert(tag);
  }
}

void Model::print_open(int limit) const {
  int printed = 0;
  for (uint64_t tag : open_) {
    if (printed++ == limit) break;
    const CellRecord& cell = records_[tag];
    std::vector<uint64_t> options = candidates(cell);
    std::printf("OPEN cell %llu input %d class %d %s dest %d first %lld last %lld expected 0x%llx departed 0x%llx\n",
                static_cast<unsigned long long>(tag), cell.input, cell.header.cls,
                cell.header.multicast ? "group" : "output", cell.header.dest, static_cast<long long>(cell.first_cycle),
                static_cast<long long>(cell.last_cycle),
                static_cast<unsigned long long>(options.empty() ? 0 : options.front()),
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
    std::vector<uint64_t> options = candidates(cell);
    if (cell.settled || contains(options, cell.departed)) {
      if (cell.departed == 0) ++dropped_;
      continue;
    }
    if (cell.departed == 0) {
      ++dropped_;
      if (cell.must_admit || expect_no_drops)
        error("cell %llu from input %d class %d (first beat cycle %lld): %s, never transmitted",
              static_cast<unsigned long long>(cell.tag), cell.input, cell.header.cls,
              static_cast<long long>(cell.first_cycle),
              cell.must_admit ? "admission had room" : "drop not expected in this test");
      continue;
    }
    error("cell %llu from input %d: transmitted on 0x%llx, expected 0x%llx", static_cast<unsigned long long>(cell.tag),
          cell.input, static_cast<unsigned long long>(cell.departed),
          static_cast<unsigned long long>(options.empty() ? 0 : options.front()));
  }
}

}  // namespace mv
