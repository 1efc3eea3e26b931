#include "harness.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <cstring>

#include "Vmv_switch.h"
#include "Vmv_switch_mv_cell_stream_if.h"
#include "ports.h"
#include "regs.h"
#include "verilated.h"
#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace mv {

namespace {

constexpr int kGroupReadExtra = 8;
constexpr int kSweepSlack = 4;

}  // namespace

Env::Env(const std::string& test, uint64_t seed, int argc, char** argv)
    : context_(new VerilatedContext), random_(seed), rx_(kPorts), tx_(kPorts), test_name(test) {
  context_->randReset(2);
  context_->randSeed(static_cast<int>(seed % 1000000007ull) + 1);
  context_->commandArgs(argc, argv);
  top_.reset(new Vmv_switch(context_.get(), "top"));
  watchdog_cycles = std::max<int64_t>(4 * kGroups, 20000);
  shadow_.out_enable = kPortMask;
  shadow_.reserved_min.fill(kBufferCells / 64);
  for (TxSink& sink : tx_) {
    sink.cell.assign(kCellBytes, 0);
    sink.stalled_beat.assign(kBeatBytes, 0);
  }

  // random inputs ahead of the first reset
  top_->clk = 0;
  top_->rst_n = 0;
  top_->psel = 0;
  top_->penable = 0;
  top_->rx_tvalid = 0;
  top_->tx_tready = 0;
  top_->eval();
  register_covers();
  reset(8);
}

void Env::register_covers() {
#if VM_COVERAGE
  static const char* const names[kCoverCount] = {
      "c_group_rewrite_waiting", "c_single_beat_then_good", "c_reset_in_rx_cell", "c_reset_in_tx_cell",
      "c_enable_during_flush",   "c_xoff_at_limit_checked", "c_reset_flush_xoff"};
  VerilatedCovContext* coverage = context_->coveragep();
  for (int index = 0; index < kCoverCount; ++index)
    VL_COVER_INSERT(coverage, "harness", &covers_[index], "page", "v_user/harness", "comment", names[index]);
  for (int kind = 1; kind < kCellKinds; ++kind) {
    std::string name = std::string("c_malformed_") + kind_name(static_cast<CellKind>(kind));
    std::replace(name.begin(), name.end(), ' ', '_');
    VL_COVER_INSERT(coverage, "harness", &malformed_covers_[kind], "page", "v_user/harness", "comment",
                    name.c_str());
  }
  for (int phase = 0; phase < kSlot; ++phase) {
    std::string name = "c_disable_apply_phase" + std::to_string(phase);
    VL_COVER_INSERT(coverage, "harness", &disable_phase_covers_[phase], "page", "v_user/harness", "comment",
                    name.c_str());
  }
#endif
}

Env::~Env() {
  covers_[kCoverXoffAtLimitChecked] += static_cast<uint32_t>(model_.xoff_must_high());
  covers_[kCoverEnableDuringFlush] += model_.enables_during_flush;
  for (int phase = 0; phase < kSlot; ++phase) disable_phase_covers_[phase] += model_.disable_applies[phase];
  // final() deletes the models of the hierarchical blocks, and their counts with them
#if VM_COVERAGE
  context_->coveragep()->write();
#endif
  top_->final();
}

void Env::reset(int low_cycles) {
  if (rst_n_ && cycle_ > 0) {
    bool flushing = false;
    for (int port = 0; port < kPorts; ++port) {
      if (rx_[port].in_cell) ++covers_[kCoverResetInRxCell];
      if (tx_[port].beat > 0) ++covers_[kCoverResetInTxCell];
      flushing |= model_.flush_running(port);
    }
    if (flushing && !is_zero(top_->xoff)) ++covers_[kCoverResetFlushXoff];
  }
  rst_n_ = false;
  reset_start_ = cycle_;
  model_.reset_begin(cycle_);
  for (RxSource& source : rx_) {
    if (source.in_cell || (source.beat > 0 && !source.queue.empty())) source.queue.pop_front();
    source.presenting = false;
    source.beat = 0;
    source.hold = 0;
    source.in_cell = false;
    source.last_first = -1;
  }
  for (TxSink& sink : tx_) {
    sink.beat = 0;
    sink.stalled = false;
  }
  for (RxSource& source : rx_) source.xoff_history.clear();
  for (TxSink& sink : tx_) {
    sink.present = -1;
    sink.last_accepted = -1;
  }
  apb_state_ = ApbState::Idle;
  apb_queued_ = false;
  apb_poll_ = false;
  int_enable_ = 0;
  flush_poll_previous_ = -1;
  shadow_ = ActiveConfig();
  apply_done_ = apply_copy_ = -1;
  for (int index = 0; index < low_cycles; ++index) step();
  rst_n_ = true;
  model_.reset_end(cycle_);
  last_progress_ = cycle_;
}

void Env::drive_rx(int input) {
  RxSource& source = rx_[input];
  if (!rst_n_ || source.queue.empty()) {
    source.presenting = false;
    put_bit(top_->rx_tvalid, input, false);
    return;
  }
  if (!source.presenting) {
    // the line card pauses a class at a cell boundary while its xoff is high, and starts a cell of another class
    uint8_t seen = 0;
    if (source.xoff_delay >= 0 && static_cast<int>(source.xoff_history.size()) > source.xoff_delay)
      seen = source.xoff_history[source.xoff_history.size() - 1 - source.xoff_delay];
    auto paused_frame = [&](const Frame& candidate) { return (seen >> (candidate.bytes[0] & 7)) & 1; };
    if (source.beat == 0 && !source.in_cell && paused_frame(source.queue.front())) {
      auto other = std::find_if(source.queue.begin(), source.queue.end(),
                                [&](const Frame& candidate) { return !paused_frame(candidate); });
      if (other != source.queue.end()) std::rotate(source.queue.begin(), other, other + 1);
    }
    Frame& frame = source.queue.front();
    bool paused = source.beat == 0 && paused_frame(frame);
    if (source.hold > 0) {
      --source.hold;
    } else if (!paused && !random_.chance(source.gap)) {
      source.presenting = true;
      int offset = source.beat * kBeatBytes;
      put_bytes(top_->rx_tdata, input * kDataWidth, frame.bytes.data() + offset, kBeatBytes);
      put_ones(top_->rx_tkeep, input * kBeatBytes, kBeatBytes);
      if (source.beat == frame.bad_keep_beat) put_bit(top_->rx_tkeep, input * kBeatBytes + frame.bad_keep_byte, false);
      put_bit(top_->rx_tlast, input, source.beat == frame.beats - 1);
      put_bit(top_->rx_tuser, input, source.beat == frame.user_beat);
    }
  }
  put_bit(top_->rx_tvalid, input, source.presenting);
}

void Env::sample_rx(int input, bool ready) {
  RxSource& source = rx_[input];
  int64_t since = cycle_ - model_.slot_origin();
  source.xoff_history.push_back(xoff_bits(input));
  if (source.xoff_history.size() > 4096) source.xoff_history.pop_front();
  if (!rst_n_) {
    // before the first clock edge the random initial state shows on the outputs
    if (ready && cycle_ > 0) model_.error("rx_tready[%d] high during reset at cycle %lld", input, static_cast<long long>(cycle_));
    return;
  }
  if (since < kGroups) {
    if (ready)
      model_.error("rx_tready[%d] high at cycle %lld, %lld cycles after reset, before the group-table sweep ends", input,
                   static_cast<long long>(cycle_), static_cast<long long>(since));
  } else if (since > kGroups + kSweepSlack) {
    bool expected = source.in_cell || source.last_first < 0 || cycle_ >= source.last_first + kSlot;
    if (ready != expected)
      model_.error("rx_tready[%d] is %d at cycle %lld, expected %d (%s)", input, ready, static_cast<long long>(cycle_),
                   expected, source.in_cell ? "inside a cell" : "between cells");
  }
  if (!(source.presenting && ready)) return;

  Frame& frame = source.queue.front();
  last_progress_ = cycle_;
  if (source.beat == 0) {
    CellKind kind = model_.record(frame.tag).kind;
    if (kind != CellKind::Good) ++malformed_covers_[static_cast<int>(kind)];
    if (kind == CellKind::Good && source.single_beat_first >= 0 && cycle_ == source.single_beat_first + kSlot)
      ++covers_[kCoverSingleBeatThenGood];
    source.single_beat_first = frame.beats == 1 ? cycle_ : -1;
    source.in_cell = true;
    source.last_first = cycle_;
    model_.first_beat(frame.tag, cycle_);
  }
  ++source.beat;
  source.presenting = false;
  if (source.beat == frame.beats) {
    model_.last_beat(frame.tag, cycle_);
    source.in_cell = false;
    source.beat = 0;
    ++source.accepted_cells;
    source.queue.pop_front();
  }
  if (!source.queue.empty()) {
    const Frame& next = source.queue.front();
    source.hold = source.beat < static_cast<int>(next.delay.size()) ? next.delay[source.beat] : 0;
  }
}

void Env::sample_tx(int output) {
  TxSink& sink = tx_[output];
  bool valid = get_bit(top_->tx_tvalid, output);
  if (!rst_n_) {
    if (valid && cycle_ > 0) model_.error("tx_tvalid[%d] high during reset at cycle %lld", output, static_cast<long long>(cycle_));
    return;
  }
  uint8_t beat[kBeatBytes];
  bool last = get_bit(top_->tx_tlast, output);
  if (sink.ready && sink.last_accepted == cycle_ - 1) model_.back_to_back_check(output, cycle_, valid);
  if (valid || sink.stalled) get_bytes(top_->tx_tdata, output * kDataWidth, beat, kBeatBytes);
  if (sink.stalled) {
    if (!valid)
      model_.error("tx_tvalid[%d] fell at cycle %lld without tx_tready", output, static_cast<long long>(cycle_));
    else if (std::memcmp(beat, sink.stalled_beat.data(), kBeatBytes) != 0 || last != sink.stalled_last)
      model_.error("tx_tdata[%d] or tx_tlast changed at cycle %lld while stalled", output,
                   static_cast<long long>(cycle_));
  }
  if (!valid) {
    sink.stalled = false;
    return;
  }
  if (sink.beat == 0 && sink.present < 0) sink.present = cycle_;
  if (!all_ones(top_->tx_tkeep, output * kBeatBytes, kBeatBytes))
    model_.error("tx_tkeep[%d] not all ones at cycle %lld", output, static_cast<long long>(cycle_));
  if (!sink.ready) {
    sink.stalled = true;
    std::memcpy(sink.stalled_beat.data(), beat, kBeatBytes);
    sink.stalled_last = last;
    return;
  }

  sink.stalled = false;
  last_progress_ = cycle_;
  if (sink.beat == 0) sink.start = cycle_;
  std::memcpy(sink.cell.data() + sink.beat * kBeatBytes, beat, kBeatBytes);
  if (last != (sink.beat == kBeats - 1)) {
    model_.error("tx_tlast[%d] is %d on beat %d at cycle %lld", output, last, sink.beat,
                 static_cast<long long>(cycle_));
    sink.beat = 0;
    sink.present = -1;
    return;
  }
  if (++sink.beat < kBeats) return;
  sink.beat = 0;
  sink.last_accepted = cycle_;
  ++sink.cells;
  model_.egress_sent(output);
  model_.departure(output, sink.cell.data(), sink.start, sink.present, cycle_);
  sink.present = -1;
  if (on_departure) on_departure(output, payload_tag(sink.cell.data()), sink.start);
}

void Env::sample_apb() {
  bool ready = top_->pready;
  if (!rst_n_) {
    if (ready && cycle_ > 0) model_.error("pready high during reset at cycle %lld", static_cast<long long>(cycle_));
    return;
  }
  if (apb_state_ != ApbState::Access || !ready) return;
  if (apb_poll_) {
    apb_done_ = true;
    if (top_->pslverr) model_.error("FLUSH_BUSY read returned pslverr");
    if (cycle_ - apb_access_start_ > 1) model_.error("FLUSH_BUSY read took %lld wait states", static_cast<long long>(cycle_ - apb_access_start_));
    flush_busy_seen(top_->prdata, cycle_);
    return;
  }
  apb_result_.data = top_->prdata;
  apb_result_.error = top_->pslverr;
  apb_result_.done_cycle = cycle_;
  ApbVerdict verdict = apb_verdict(apb_write_, apb_address_, apb_data_, apb_access_start_);
  if (verdict.error != apb_result_.error)
    model_.error("%s 0x%03x (data 0x%08x, penable at cycle %lld) returned pslverr %d, expected %d (%s)",
                 apb_write_ ? "write to" : "read of", apb_address_ & 0xFFF, apb_data_,
                 static_cast<long long>(apb_access_start_), apb_result_.error, verdict.error, verdict.rule);
  // the copy follows the port, and a refused write changes nothing
  if (apb_write_ && !apb_result_.error) shadow_written(apb_address_ & 0xFFF, apb_data_);
  uint32_t offset = apb_address_ & 0xFFF;
  if (apb_write_ && (offset == reg::kMarkEnable || offset == reg::kEgressMark ||
                     (offset >= reg::kMarkCfg && offset < reg::kMarkCfg + 4 * kClasses)))
    model_.marking_touched = true;
  // a counter clear starts with its write and is done by the first read that shows it no longer running
  if (!apb_result_.error && (apb_address_ & 0xFFF) == reg::kCtrl && apb_write_ && (apb_data_ & reg::kCtrlStatClear))
    model_.stat_clear_written(cycle_);
  if (!apb_result_.error && !apb_write_ && (apb_address_ & 0xFFF) == reg::kCtrl && !(top_->prdata & reg::kCtrlStatClear))
    model_.stat_clear_seen_done(apb_access_start_);
  if (!apb_result_.error && !apb_write_ && (apb_address_ & 0xFFF) == reg::kStatus &&
      !(top_->prdata & reg::kStatusClearRunning))
    model_.stat_clear_seen_done(apb_access_start_);
  // an injection naming memory 3 or an input of N or more flips nothing
  if (apb_write_ && !apb_result_.error && (apb_address_ & 0xFFF) == reg::kErrInject) {
    int memory = static_cast<int>((apb_data_ >> 8) & 3);
    int input = static_cast<int>((apb_data_ >> 16) & 0x1F);
    if (memory < reg::kMemories && input < kPorts) model_.error_injected(input, memory, apb_data_ & 1, cycle_);
  }
  // irq follows an INT_ENABLE write from its pready cycle
  if (apb_write_ && apb_address_ == reg::kIntEnable && !top_->pslverr) int_enable_ = apb_data_ & reg::kIntAll;
  bool quantum = apb_address_ >= reg::kDrrQuantum && apb_address_ < reg::kDrrQuantum + 4 * kClasses;
  if (apb_write_ && quantum && !top_->pslverr) model_.quantum_written((apb_address_ - reg::kDrrQuantum) / 4, apb_data_);

  // a scenario's own FLUSH_BUSY read tells the model as much as the poll does
  if (!apb_write_ && apb_address_ == reg::kFlushBusy && !top_->pslverr) {
    bool running = false;
    for (int output = 0; output < kPorts; ++output) running |= model_.flush_running(output);
    if (running) flush_busy_seen(top_->prdata, cycle_);
  }
  apb_result_.waits = static_cast<int>(cycle_ - apb_access_start_);
  apb_done_ = true;
  last_progress_ = cycle_;

  // group-table accesses wait for the sweep, every other access takes at most one wait state
  int64_t origin = model_.slot_origin();
  bool group_data = apb_address_ == reg::kGroupData;
  if (group_data) {
    if (cycle_ < origin + kGroups)
      model_.error("GROUP_DATA access completed at cycle %lld, before the group-table sweep ended",
                   static_cast<long long>(cycle_));
    int64_t bound = std::max(apb_access_start_, origin + kGroups + kSweepSlack) + 1 + (apb_write_ ? 0 : kGroupReadExtra);
    if (cycle_ > bound)
      model_.error("GROUP_DATA %s took %d wait states", apb_write_ ? "write" : "read", apb_result_.waits);
  } else if (apb_address_ == reg::kStatLow) {
    if (apb_result_.waits > 64) model_.error("STAT_LOW read took %d wait states", apb_result_.waits);
  } else if (apb_result_.waits > 1) {
    model_.error("APB access to 0x%03x took %d wait states", apb_address_, apb_result_.waits);
  }
}

void Env::check_idle_outputs() {
  if (cycle_ == 0) return;
  if (!rst_n_ && !is_zero(top_->xoff)) model_.error("xoff high during reset at cycle %lld", static_cast<long long>(cycle_));
  // irq comes from a flop, so it is low only from the first edge in reset
  if (top_->irq && !rst_n_ && cycle_ > reset_start_)
    model_.error("irq high during reset at cycle %lld", static_cast<long long>(cycle_));
  if (top_->irq && rst_n_ && int_enable_ == 0 && !allow_irq)
    model_.error("irq high at cycle %lld with INT_ENABLE zero", static_cast<long long>(cycle_));
}

uint8_t Env::xoff_bits(int input) const {
  uint8_t bits = 0;
  for (int cls = 0; cls < kClasses; ++cls)
    if (get_bit(top_->xoff, input * kClasses + cls)) bits = static_cast<uint8_t>(bits | (1u << cls));
  return bits;
}

void Env::step() {
  bool slot_start = rst_n_ && cycle_ >= model_.slot_origin() && (cycle_ - model_.slot_origin()) % kSlot == 0;
  if (rst_n_ && cycle_ >= model_.slot_origin()) {
    std::vector<uint8_t> xoff(kPorts);
    for (int input = 0; input < kPorts; ++input) xoff[input] = xoff_bits(input);
    model_.xoff_check(cycle_, xoff);
  }
  if (slot_start && per_slot) per_slot();
  poll_flush_busy();

  // drive
  top_->rst_n = rst_n_;
  for (int input = 0; input < kPorts; ++input) drive_rx(input);
  for (int output = 0; output < kPorts; ++output) {
    TxSink& sink = tx_[output];
    sink.ready = sink.ready_probability >= 1.0 || random_.chance(sink.ready_probability);
    put_bit(top_->tx_tready, output, sink.ready);
  }
  if (apb_state_ == ApbState::Idle && apb_queued_ && rst_n_) {
    apb_state_ = ApbState::Setup;
    apb_queued_ = false;
  }
  top_->psel = apb_state_ != ApbState::Idle;
  top_->penable = apb_state_ == ApbState::Access;
  top_->pwrite = apb_write_;
  top_->paddr = apb_address_ & 0xFFF;
  top_->pwdata = apb_data_;

  top_->clk = 0;
  top_->eval();
  context_->timeInc(1);

  // sample ahead of the rising edge
  for (int input = 0; input < kPorts; ++input) sample_rx(input, get_bit(top_->rx_tready, input));
  const Vmv_switch_mv_cell_stream_if& cells = *top_->__PVT__mv_switch__DOT__cells;
  for (int output = 0; output < kPorts; ++output)
    model_.egress_beat(output, cycle_, rst_n_ && get_bit(cells.valid, output) && get_bit(cells.last, output));
  if (rst_n_)
    for (int output = 0; output < kPorts; ++output)
      if (get_bit(cells.valid, output) && get_bit(cells.first, output)) {
        uint8_t head[kBeatBytes];
        get_bytes(cells.data[output], 0, head, kBeatBytes);
        model_.egress_first(output, payload_tag(head), decode_header(head));
        if (on_crossbar_first) on_crossbar_first(output, head, cycle_);
      }
  for (int output = 0; output < kPorts; ++output) sample_tx(output);
  sample_apb();
  check_idle_outputs();

  top_->clk = 1;
  top_->eval();
  context_->timeInc(1);
  ++cycle_;
  model_.tick(cycle_);

  if (apb_done_) {
    apb_done_ = false;
    apb_poll_ = false;
    apb_state_ = ApbState::Idle;
  } else if (apb_state_ == ApbState::Setup) {
    apb_state_ = ApbState::Access;
    apb_access_start_ = cycle_;
  }

  bool busy = (access_busy() && !apb_poll_) || !sources_idle() || model_.open_cells() > 0;
  if (busy && cycle_ - last_progress_ > watchdog_cycles) {
    std::printf("ERROR watchdog: no progress for %lld cycles at cycle %lld (open cells %zu)\n",
                static_cast<long long>(watchdog_cycles), static_cast<long long>(cycle_), model_.open_cells());
    model_.print_open(10);
    std::printf("FAIL %s\n", test_name.c_str());
    std::fflush(stdout);
    std::exit(1);
  }
  if (context_->gotFinish()) {
    std::printf("ERROR design called $finish at cycle %lld\nFAIL %s\n", static_cast<long long>(cycle_),
                test_name.c_str());
    std::exit(1);
  }
}

void Env::run(int64_t cycles) {
  for (int64_t index = 0; index < cycles; ++index) step();
}

void Env::run_until(const std::function<bool()>& done, int64_t limit, const char* what) {
  int64_t start = cycle_;
  while (!done()) {
    if (cycle_ - start > limit) {
      model_.error("timed out after %lld cycles waiting for %s", static_cast<long long>(limit), what);
      return;
    }
    step();
  }
}

void Env::start_access(bool write, uint32_t address, uint32_t data) {
  while (apb_poll_) step();
  apb_queued_ = true;
  apb_write_ = write;
  apb_address_ = address;
  apb_data_ = data;
}

ApbResult Env::access(bool write, uint32_t address, uint32_t data) {
  while (access_busy()) step();
  start_access(write, address, data);
  int64_t start = cycle_;
  while (access_busy()) {
    step();
    if (cycle_ - start > 4 * kGroups + 1000) {
      model_.error("APB access to 0x%03x never completed", address);
      apb_state_ = ApbState::Idle;
      apb_queued_ = false;
      break;
    }
  }
  return apb_result_;
}

// every access is checked against the register map where it completes
uint32_t Env::read(uint32_t address) { return access(false, address, 0).data; }

void Env::write(uint32_t address, uint32_t data) { access(true, address, data); }

ApbVerdict Env::apb_verdict(bool write, uint32_t address, uint32_t data, int64_t penable) const {
  address &= 0xFFF;
  auto in_array = [&](uint32_t base, int count) { return address >= base && address < base + 4u * count; };
  auto refused = [](const char* rule) {
    ApbVerdict verdict;
    verdict.error = true;
    verdict.rule = rule;
    return verdict;
  };
  bool read_only = address == reg::kId || address == reg::kBuild || address == reg::kBuild2 || address == reg::kStatus ||
                   address == reg::kFenced || address == reg::kEccFirst || address == reg::kEccCorrected ||
                   address == reg::kOutActive || address == reg::kFlushBusy || address == reg::kStatLow ||
                   address == reg::kStatHigh || in_array(reg::kBufUsed, kPorts);
  bool writable = address == reg::kCtrl || address == reg::kIntStatus || address == reg::kIntEnable ||
                  address == reg::kOutEnable || address == reg::kClassTier || address == reg::kLossless ||
                  address == reg::kRateCfg || address == reg::kAgeLimit || address == reg::kXonHyst ||
                  address == reg::kAlpha || in_array(reg::kReservedMin, kClasses) ||
                  in_array(reg::kDrrQuantum, kClasses) || address == reg::kGroupIndex || address == reg::kGroupData ||
                  address == reg::kErrInject || in_array(reg::kHeadroom, kClasses) || address == reg::kStatSelect ||
                  address == reg::kMarkEnable || address == reg::kEgressMark || in_array(reg::kMarkCfg, kClasses);
  if ((address & 3) || (!read_only && !writable)) return refused("unlisted address");
  if (!write) return ApbVerdict();
  if (read_only) return refused("read-only register");
  if (in_array(reg::kDrrQuantum, kClasses) && (data & 0xFFF) == 0) return refused("zero DRR_QUANTUM");

  // a lossless class without reserved cells never reaches the active set
  auto unreserved = [](uint32_t marks, const std::array<int, kClasses>& reserved) {
    for (int cls = 0; cls < kClasses; ++cls)
      if (((marks >> cls) & 1) && reserved[cls] == 0) return true;
    return false;
  };
  if (address == reg::kCtrl && (data & reg::kCtrlApply) && unreserved(shadow_.lossless, shadow_.reserved_min))
    return refused("CTRL.APPLY with a lossless class whose shadow RESERVED_MIN is zero");
  if (!apply_pending(penable)) return ApbVerdict();
  if (address == reg::kLossless && unreserved(data & 0xFF, shadow_.reserved_min))
    return refused("LOSSLESS write leaving a lossless class without reserved cells while an apply is pending");
  if (in_array(reg::kReservedMin, kClasses)) {
    std::array<int, kClasses> reserved = shadow_.reserved_min;
    reserved[(address - reg::kReservedMin) / 4] = static_cast<int>(data & 0xFFF);
    if (unreserved(shadow_.lossless, reserved))
      return refused("RESERVED_MIN write leaving a lossless class without reserved cells while an apply is pending");
  }
  return ApbVerdict();
}

void Env::shadow_written(uint32_t address, uint32_t data) {
  auto in_array = [&](uint32_t base) { return address >= base && address < base + 4u * kClasses; };
  if (address == reg::kOutEnable) shadow_.out_enable = data & kPortMask;
  else if (address == reg::kLossless) shadow_.lossless = data & 0xFF;
  else if (address == reg::kXonHyst) shadow_.xon_hyst = static_cast<int>(data & 0xFFF);
  else if (in_array(reg::kReservedMin)) shadow_.reserved_min[(address - reg::kReservedMin) / 4] = static_cast<int>(data & 0xFFF);
  else if (in_array(reg::kHeadroom)) shadow_.headroom[(address - reg::kHeadroom) / 4] = static_cast<int>(data & 0xFFF);
  else if (address == reg::kAlpha)
    for (int cls = 0; cls < kClasses; ++cls) shadow_.alpha[cls] = static_cast<int>((data >> (4 * cls)) & 0xF);
  else if (address == reg::kClassTier)
    for (int cls = 0; cls < kClasses; ++cls) shadow_.tier[cls] = static_cast<int>((data >> (3 * cls)) & 7);
  else if (in_array(reg::kDrrQuantum)) shadow_.quantum[(address - reg::kDrrQuantum) / 4] = static_cast<int>(data & 0xFFF);
  else if (address == reg::kRateCfg) shadow_.rate_cfg = data & 0xFFFF01FFu;
  else if (address == reg::kAgeLimit) shadow_.age_limit = static_cast<int>(data & 0xFFFF);
  else if (address == reg::kMarkEnable) shadow_.mark_enable = data & 0xFF;
  else if (address == reg::kEgressMark) shadow_.egress_mark = static_cast<int>(data & 0x7F);
  else if (in_array(reg::kMarkCfg)) {
    int cls = static_cast<int>((address - reg::kMarkCfg) / 4);
    shadow_.mark_min[cls] = static_cast<int>(data & 0xFFF);
    shadow_.mark_span[cls] = static_cast<int>((data >> 16) & 0xF);
    shadow_.mark_pexp[cls] = static_cast<int>((data >> 24) & 0xF);
  } else if (address == reg::kCtrl && (data & reg::kCtrlApply)) {
    apply_done_ = cycle_;
    apply_copy_ = model_.next_slot_start(cycle_ + 1);
  }
}

void Env::check_shadow_copy() {
  auto compare = [&](uint32_t address, uint32_t expected, const char* name) {
    uint32_t seen = read(address);
    if (seen != expected)
      model_.error("%s (0x%03x) reads 0x%08x, the copy of accepted writes holds 0x%08x", name, address, seen, expected);
  };
  compare(reg::kOutEnable, static_cast<uint32_t>(shadow_.out_enable), "OUT_ENABLE");
  compare(reg::kLossless, shadow_.lossless, "LOSSLESS");
  compare(reg::kXonHyst, static_cast<uint32_t>(shadow_.xon_hyst), "XON_HYST");
  uint32_t alpha = 0;
  for (int cls = 0; cls < kClasses; ++cls) alpha |= static_cast<uint32_t>(shadow_.alpha[cls]) << (4 * cls);
  compare(reg::kAlpha, alpha, "ALPHA");
  uint32_t tiers = 0;
  for (int cls = 0; cls < kClasses; ++cls) tiers |= static_cast<uint32_t>(shadow_.tier[cls]) << (3 * cls);
  compare(reg::kClassTier, tiers, "CLASS_TIER");
  compare(reg::kRateCfg, shadow_.rate_cfg, "RATE_CFG");
  compare(reg::kAgeLimit, static_cast<uint32_t>(shadow_.age_limit), "AGE_LIMIT");
  for (int cls = 0; cls < kClasses; ++cls) {
    compare(reg::kReservedMin + 4 * cls, static_cast<uint32_t>(shadow_.reserved_min[cls]), "RESERVED_MIN");
    compare(reg::kHeadroom + 4 * cls, static_cast<uint32_t>(shadow_.headroom[cls]), "HEADROOM");
    compare(reg::kDrrQuantum + 4 * cls, static_cast<uint32_t>(shadow_.quantum[cls]), "DRR_QUANTUM");
  }
  // the mark registers are read only where a case wrote them
  if (!model_.marking_touched) return;
  compare(reg::kMarkEnable, shadow_.mark_enable, "MARK_ENABLE");
  compare(reg::kEgressMark, static_cast<uint32_t>(shadow_.egress_mark), "EGRESS_MARK");
  for (int cls = 0; cls < kClasses; ++cls)
    compare(reg::kMarkCfg + 4 * cls,
            reg::mark_cfg(shadow_.mark_min[cls], shadow_.mark_span[cls], shadow_.mark_pexp[cls]), "MARK_CFG");
}

void Env::expect_read(uint32_t address, uint32_t expected, const char* name) {
  uint32_t seen = read(address);
  if (seen != expected) model_.error("%s (0x%03x) reads 0x%08x, expected 0x%08x", name, address, seen, expected);
}

void Env::expect_error(bool write, uint32_t address, uint32_t data, const char* name) {
  ApbResult result = access(write, address, data);
  if (!result.error) model_.error("%s to 0x%03x did not return pslverr", name, address);
  if (!write && result.data != 0) model_.error("%s to 0x%03x read 0x%08x, expected zero", name, address, result.data);
}

void Env::write_group(int group, uint64_t bitmap) {
  write(reg::kGroupIndex, static_cast<uint32_t>(group));
  ApbResult result = access(true, reg::kGroupData, static_cast<uint32_t>(bitmap));
  if (result.error) model_.error("GROUP_DATA write returned pslverr");
  if (model_.cells_waiting_on_group(group, result.done_cycle) > 0) ++covers_[kCoverGroupRewriteWaiting];
  model_.group_write(group, bitmap, result.done_cycle);
  std::printf("NOTE group %d written 0x%llx, GROUP_DATA write completed in cycle %lld\n", group,
              static_cast<unsigned long long>(bitmap), static_cast<long long>(result.done_cycle));
}

bool Env::set_out_enable(uint64_t mask) { return !access(true, reg::kOutEnable, static_cast<uint32_t>(mask)).error; }

bool Env::apply_config() {
  ApbResult result = access(true, reg::kCtrl, 1);
  if (result.error) {
    model_.error("CTRL.APPLY write returned pslverr, so no copy was made");
    return false;
  }
  model_.apply(shadow_, result.done_cycle);
  int64_t start = cycle_;
  while (read(reg::kCtrl) & 1) {
    if (cycle_ - start > 4 * kSlot + 64) {
      model_.error("CTRL.APPLY still reads 1 %lld cycles after the write", static_cast<long long>(cycle_ - start));
      break;
    }
  }
  return true;
}

Frame Env::make_frame(int input, Header header, CellKind kind) {
  Frame frame;
  switch (kind) {
    case CellKind::DestRange:
      if (header.multicast && kGroups < 4096) header.dest = random_.range(kGroups, 4095);
      else {
        header.multicast = false;
        header.dest = random_.range(kPorts, 4095);
      }
      break;
    case CellKind::Length:
      header.length = random_.chance(0.5) ? 0 : random_.range(241, 255);
      break;
    default:
      break;
  }
  frame.tag = model_.new_cell(input, kind, header);
  switch (kind) {
    case CellKind::EarlyEnd: frame.beats = random_.range(1, kBeats - 1); break;
    case CellKind::LateEnd: frame.beats = kBeats + random_.range(1, 3); break;
    default: frame.beats = kBeats; break;
  }
  frame.bytes.assign(static_cast<size_t>(std::max(frame.beats, kBeats)) * kBeatBytes, 0);
  encode_header(frame.bytes.data(), header);
  fill_payload(frame.bytes.data(), frame.tag);
  for (size_t index = kCellBytes; index < frame.bytes.size(); ++index) frame.bytes[index] = static_cast<uint8_t>(random_.next());

  switch (kind) {
    case CellKind::HeaderCheck: {
      int byte = random_.chance(0.5) ? random_.range(14, 15) : random_.range(0, 5);
      frame.bytes[byte] ^= static_cast<uint8_t>(1u << random_.below(8));
      if (header_check_ok(frame.bytes.data())) frame.bytes[15] ^= 1;
      break;
    }
    case CellKind::Reserved: {
      int choice = random_.below(3);
      // bits 4 and 5 of byte 0 are ECT and CE, so only bits 7:6 are reserved there
      if (choice == 0) frame.bytes[0] |= static_cast<uint8_t>(0x40 << random_.below(2));
      else if (choice == 1) frame.bytes[2] |= static_cast<uint8_t>(0x10 << random_.below(4));
      else frame.bytes[random_.range(6, 13)] |= static_cast<uint8_t>(1u << random_.below(8));
      uint16_t check = crc16(frame.bytes.data(), 14);
      frame.bytes[14] = static_cast<uint8_t>(check >> 8);
      frame.bytes[15] = static_cast<uint8_t>(check & 0xFF);
      break;
    }
    case CellKind::Keep:
      frame.bad_keep_beat = random_.below(kBeats);
      frame.bad_keep_byte = random_.below(kBeatBytes);
      break;
    case CellKind::User:
      frame.user_beat = random_.below(kBeats);
      break;
    default:
      break;
  }
  return frame;
}

uint64_t Env::send(int input, const Header& header, CellKind kind) {
  Frame frame = make_frame(input, header, kind);
  uint64_t tag = frame.tag;
  push_frame(input, std::move(frame));
  return tag;
}

void Env::withdraw(int input) {
  RxSource& source = rx_[input];
  bool started = source.in_cell || source.beat > 0 || source.presenting;
  while (source.queue.size() > (started ? 1u : 0u)) source.queue.pop_back();
}

bool Env::sources_idle() const {
  for (const RxSource& source : rx_)
    if (!source.queue.empty()) return false;
  return true;
}

void Env::set_tx_ready(double probability) {
  for (TxSink& sink : tx_) sink.ready_probability = probability;
}

void Env::set_rx_gap(double probability) {
  for (RxSource& source : rx_) source.gap = probability;
}

void Env::drain(int64_t limit_cycles) {
  per_slot = nullptr;
  set_tx_ready(1.0);
  int64_t start = cycle_;
  while (!sources_idle() || model_.open_cells() > 0) {
    if (cycle_ - start > limit_cycles) {
      model_.error("drain did not finish in %lld cycles: %zu cells still expected", static_cast<long long>(limit_cycles),
                   model_.open_cells());
      model_.print_open(10);
      return;
    }
    step();
  }

  // quiet period to catch late or duplicate cells
  int64_t quiet = static_cast<int64_t>(kEgressCells + 4 * kEngines + 16) * kSlot;
  int64_t last_seen = cycle_;
  while (cycle_ - last_seen < quiet) {
    bool any = false;
    for (int output = 0; output < kPorts; ++output) any |= get_bit(top_->tx_tvalid, output);
    if (any) last_seen = cycle_;
    if (cycle_ - start > limit_cycles) {
      model_.error("transmit did not go quiet after the drain");
      return;
    }
    step();
  }
}

void Env::check_buffers_free() {
  for (int input = 0; input < kPorts; ++input) {
    if (model_.possibly_fenced(input)) {
      check_fenced_buffer(input);
      continue;
    }
    uint32_t used = read(reg::kBufUsed + 4 * input) & 0xFFFF;
    if (used != 0) model_.error("BUF_USED[%d] reads %u after the drain, expected 0", input, used);
  }
}

// a fenced input frees nothing, so after a drain it holds what it held when the fence rose
void Env::check_fenced_buffer(int input) {
  uint32_t used = read(reg::kBufUsed + 4 * input) & 0xFFFF;
  int64_t low = 0;
  int64_t high = 0;
  model_.fenced_buffer_bounds(input, low, high);
  std::printf("RESULT %s BUF_USED[%d] of the fenced input %u, expected %lld to %lld\n", test_name.c_str(), input, used,
              static_cast<long long>(low), static_cast<long long>(high));
  if (used < low || used > high)
    model_.error("BUF_USED[%d] of the fenced input reads %u after the drain, expected %lld to %lld", input, used,
                 static_cast<long long>(low), static_cast<long long>(high));
}

int Env::finish(bool expect_no_drops) {
  check_shadow_copy();
  model_.mark_judge();
  if (model_.marking_touched || model_.mark_tally().copies > 0)
    model_.print_mark_tally(test_name);
  model_.check_mark_ramp(test_name);
  model_.print_egress_tally(test_name);
  model_.print_xoff_tally(test_name);
  model_.require_xoff_checks();
  model_.final_check(expect_no_drops);
  std::printf("RESULT %s back-to-back checks %llu\n", test_name.c_str(),
              static_cast<unsigned long long>(model_.back_to_back_checks()));
  std::printf("STAT %s cycles=%lld cells=%zu dropped=%llu\n", test_name.c_str(), static_cast<long long>(cycle_),
              model_.record_count(), static_cast<unsigned long long>(model_.dropped_cells()));
  if (model_.errors() == 0) {
    std::printf("PASS %s\n", test_name.c_str());
    return 0;
  }
  std::printf("FAIL %s errors=%d\n", test_name.c_str(), model_.errors());
  return 1;
}

void Env::poll_flush_busy() {
  if (!rst_n_ || !poll_flush || apb_state_ != ApbState::Idle || apb_queued_) return;
  bool running = false;
  for (int output = 0; output < kPorts; ++output) running |= model_.flush_running(output);
  if (!running) {
    flush_poll_previous_ = -1;
    return;
  }
  apb_poll_ = true;
  apb_queued_ = true;
  apb_write_ = false;
  apb_address_ = reg::kFlushBusy;
  apb_data_ = 0;
}

void Env::flush_busy_seen(uint32_t busy, int64_t cycle) {
  for (int output = 0; output < kPorts; ++output) {
    bool level = (busy >> output) & 1;
    const std::vector<OutPeriod>& periods = model_.out_periods(output);
    if (periods.empty()) {
      if (level) model_.error("FLUSH_BUSY[%d] high at cycle %lld, but the output was never disabled", output, static_cast<long long>(cycle));
      continue;
    }
    const OutPeriod& period = periods.back();
    if (period.done_known() || level) continue;
    // FLUSH_BUSY rises in the cycle after the copy
    if (cycle <= period.from + 1) continue;
    int64_t early = flush_poll_previous_ >= 0 ? flush_poll_previous_ - 2 : period.from;
    model_.flush_seen_done(output, std::max(early, period.from), cycle);
  }
  flush_poll_previous_ = cycle;
}

bool Env::set_lossless(uint32_t mask) { return !access(true, reg::kLossless, mask).error; }

bool Env::set_reserved_min(int cls, int cells) {
  return !access(true, reg::kReservedMin + 4 * cls, static_cast<uint32_t>(cells)).error;
}

bool Env::set_headroom(int cls, int cells) {
  return !access(true, reg::kHeadroom + 4 * cls, static_cast<uint32_t>(cells)).error;
}

bool Env::set_alpha(int cls, int value) {
  uint32_t packed = 0;
  for (int index = 0; index < kClasses; ++index) {
    int field = index == cls ? value & 0xF : shadow_.alpha[index];
    packed |= static_cast<uint32_t>(field) << (4 * index);
  }
  return !access(true, reg::kAlpha, packed).error;
}

bool Env::set_xon_hyst(int cells) { return !access(true, reg::kXonHyst, static_cast<uint32_t>(cells)).error; }

void Env::inject_error(int input, int memory, bool double_bit) {
  write(reg::kErrInject, reg::err_inject(memory, input, double_bit));
}

uint64_t Env::read_counter(int set, int port, int field) {
  write(reg::kStatSelect, reg::stat_select(set, port, field));
  uint64_t low = read(reg::kStatLow);
  uint32_t high = read(reg::kStatHigh);
  if (high >> 16) model_.error("STAT_HIGH reads 0x%08x, bits 31:16 must be zero", high);
  return low | (static_cast<uint64_t>(high & 0xFFFF) << 32);
}

void Env::stat_clear() {
  ApbResult result = access(true, reg::kCtrl, reg::kCtrlStatClear);
  if (result.error) model_.error("CTRL.STAT_CLEAR write returned pslverr");
  int64_t start = cycle_;
  while (read(reg::kCtrl) & reg::kCtrlStatClear) {
    if (cycle_ - start > 4 * kGroups + 1000) {
      model_.error("CTRL.STAT_CLEAR still reads 1 %lld cycles after the write", static_cast<long long>(cycle_ - start));
      break;
    }
  }
}

// every counter against the model, read at least 16 slots after the last event
void Env::check_counters() {
  run(16 * kSlot + 4);
  CounterExpectation expected = model_.counters();
  model_.print_flips(test_name);
  int mismatches = 0;
  auto in_range = [&](const char* name, int port, int cls, uint64_t seen, uint64_t low, uint64_t high) {
    if (seen >= low && seen <= high) return;
    // a broken counter path fails every counter, so only the first few are printed
    if (++mismatches > 8) {
      model_.silent_error();
      return;
    }
    if (low == high)
      model_.error("counter %s port %d class %d reads %llu, expected %llu", name, port, cls,
                   static_cast<unsigned long long>(seen), static_cast<unsigned long long>(low));
    else
      model_.error("counter %s port %d class %d reads %llu, expected %llu to %llu", name, port, cls,
                   static_cast<unsigned long long>(seen), static_cast<unsigned long long>(low),
                   static_cast<unsigned long long>(high));
  };
  std::array<uint64_t, kClasses> removed{};
  std::vector<uint64_t> discarded_output(kPorts, 0);
  uint64_t total_accepted = 0;
  uint64_t total_dropped = 0;
  uint64_t total_flushed = 0;
  uint64_t total_served = 0;
  uint64_t total_discarded = 0;
  for (int port = 0; port < kPorts; ++port) {
    for (int cls = 0; cls < kClasses; ++cls) {
      uint64_t accepted = read_counter(reg::kSetAccepted, port, cls);
      uint64_t dropped = read_counter(reg::kSetDropped, port, cls);
      uint64_t flushed = read_counter(reg::kSetFlushed, port, cls);
      uint64_t served = read_counter(reg::kSetServed, port, cls);
      uint64_t discarded = read_counter(reg::kSetDiscarded, port, cls);
      const CounterRange& accept = expected.accepted[port][cls];
      const CounterRange& drop = expected.dropped[port][cls];
      in_range("accepted", port, cls, accepted, accept.low, accept.high);
      in_range("dropped", port, cls, dropped, drop.low, drop.high);
      // every well-formed offered cell is either accepted or dropped
      const CounterRange& offered = expected.offered[port][cls];
      in_range("accepted + dropped", port, cls, accepted + dropped, offered.low, offered.high);
      in_range("flushed", port, cls, flushed, expected.flushed[port][cls].low, expected.flushed[port][cls].high);
      in_range("served", port, cls, served, expected.served[port][cls].low, expected.served[port][cls].high);
      in_range("discarded", port, cls, discarded, expected.discarded[port][cls].low,
               expected.discarded[port][cls].high);
      removed[cls] += flushed + discarded;
      discarded_output[port] += discarded;
      total_accepted += accepted;
      total_dropped += dropped;
      total_flushed += flushed;
      total_served += served;
      total_discarded += discarded;
    }
    in_range("malformed", port, 0, read_counter(reg::kSetMalformed, port, 0), expected.malformed[port].low,
             expected.malformed[port].high);
    uint64_t class_field = read_counter(reg::kSetMalformed, port, 5);
    in_range("malformed with a class field", port, 5, class_field, expected.malformed[port].low,
             expected.malformed[port].high);
    for (int memory = 0; memory < reg::kMemories; ++memory) {
      in_range("corrected", port, memory, read_counter(reg::kSetCorrected, port, memory),
               expected.corrected[port][memory].low, expected.corrected[port][memory].high);
      in_range("uncorrectable", port, memory, read_counter(reg::kSetUncorrectable, port, memory),
               expected.uncorrectable[port][memory].low, expected.uncorrectable[port][memory].high);
    }
  }
  for (int cls = 0; cls < kClasses; ++cls)
    in_range("flushed + discarded over all ports", -1, cls, removed[cls], expected.removed_total[cls].low,
             expected.removed_total[cls].high);
  in_range("flushed over all inputs and classes", -1, -1, total_flushed, expected.flushed_total.low,
           expected.flushed_total.high);
  for (int port = 0; port < kPorts; ++port)
    in_range("discarded over all classes", port, -1, discarded_output[port], expected.discarded_output[port].low,
             expected.discarded_output[port].high);

  for (int input = 0; input < kPorts; ++input)
    if (model_.possibly_fenced(input)) check_fenced_buffer(input);

  // selections outside the table read zero
  uint64_t total_marked = 0;
  for (int port = 0; port < kPorts; ++port)
    for (int cls = 0; cls < kClasses; ++cls) {
      // one counter of set 8 where no case wrote a mark register, every one where a case did
      if (!model_.marking_touched && (port != 0 || cls != 0)) continue;
      uint64_t marked = read_counter(reg::kSetMarked, port, cls);
      in_range("marked", port, cls, marked, expected.marked[port][cls].low, expected.marked[port][cls].high);
      total_marked += marked;
    }
  in_range("set 9", 0, 0, read_counter(9, 0, 0), 0, 0);
  in_range("set 15", 1, 1, read_counter(15, 1, 1), 0, 0);
  if (kPorts < 32) in_range("port N", kPorts, 0, read_counter(reg::kSetServed, kPorts, 0), 0, 0);
  in_range("memory 3", 0, 3, read_counter(reg::kSetCorrected, 0, 3), 0, 0);
  std::printf("RESULT %s counters accepted=%llu dropped=%llu flushed=%llu served=%llu discarded=%llu marked=%llu "
              "mismatches=%d\n",
              test_name.c_str(), static_cast<unsigned long long>(total_accepted),
              static_cast<unsigned long long>(total_dropped), static_cast<unsigned long long>(total_flushed),
              static_cast<unsigned long long>(total_served), static_cast<unsigned long long>(total_discarded),
              static_cast<unsigned long long>(total_marked), mismatches);
}

void Env::check_marked_counters() {
  run(16 * kSlot + 4);
  CounterExpectation expected = model_.counters();
  uint64_t total = 0;
  int mismatches = 0;
  for (int port = 0; port < kPorts; ++port)
    for (int cls = 0; cls < kClasses; ++cls) {
      uint64_t seen = read_counter(reg::kSetMarked, port, cls);
      const CounterRange& range = expected.marked[port][cls];
      total += seen;
      if (seen >= range.low && seen <= range.high) continue;
      if (++mismatches <= 8)
        model_.error("counter marked port %d class %d reads %llu, expected %llu to %llu", port, cls,
                     static_cast<unsigned long long>(seen), static_cast<unsigned long long>(range.low),
                     static_cast<unsigned long long>(range.high));
      else
        model_.silent_error();
    }
  std::printf("RESULT %s marked counters %llu, mismatches %d\n", test_name.c_str(), static_cast<unsigned long long>(total),
              mismatches);
}

void Env::wait_flush_done(int64_t limit_cycles) {
  int64_t start = cycle_;
  auto running = [&] {
    for (int output = 0; output < kPorts; ++output)
      if (model_.flush_running(output)) return true;
    return false;
  };
  while (running()) {
    if (cycle_ - start > limit_cycles) {
      uint32_t busy = read(reg::kFlushBusy);
      model_.error("flush not done %lld cycles after it began (FLUSH_BUSY 0x%x)", static_cast<long long>(limit_cycles), busy);
      return;
    }
    step();
  }
}

// INT_STATUS holds every bit in must and no bit outside may, and irq follows INT_ENABLE
void Env::check_int_status(uint32_t must, uint32_t may) {
  uint32_t status = read(reg::kIntStatus);
  if ((status & must) != must)
    model_.error("INT_STATUS reads 0x%02x, bits 0x%02x must be set", status, must);
  if (status & ~(may | must))
    model_.error("INT_STATUS reads 0x%02x, only bits 0x%02x may be set", status, may | must);
  bool irq = top_->irq;
  bool expected = (status & int_enable_) != 0;
  if (irq != expected)
    model_.error("irq is %d with INT_STATUS 0x%02x and INT_ENABLE 0x%02x", irq, status, int_enable_);
}

// after a drain: no flush, every enabled output in service, no pause, nothing held
void Env::check_quiescent() {
  run(4 * kSlot);
  uint64_t enabled = model_.requested_enable();
  uint32_t busy = read(reg::kFlushBusy);
  uint32_t active = read(reg::kOutActive);
  uint32_t status = read(reg::kStatus);
  if (busy != 0) model_.error("FLUSH_BUSY reads 0x%x after the drain", busy);
  if (active != static_cast<uint32_t>(enabled))
    model_.error("OUT_ACTIVE reads 0x%x after the drain, expected the enabled outputs 0x%llx", active,
                 static_cast<unsigned long long>(enabled));
  if (status & reg::kStatusFlushRunning) model_.error("STATUS reads 0x%x after the drain, no flush is running", status);
  for (int input = 0; input < kPorts; ++input)
    if (!model_.possibly_fenced(input) && xoff_bits(input) != 0)
      model_.error("xoff[%d] reads 0x%02x after the drain", input, xoff_bits(input));
  // a queued copy holds its cell's buffer, so free buffers also mean empty queues
  check_buffers_free();
}

}  // namespace mv
