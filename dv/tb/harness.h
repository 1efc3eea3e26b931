#pragma once

#include <cstdint>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "../model/model.h"
#include "build.h"

class Vmv_switch;
class VerilatedContext;

namespace mv {

class Random {
 public:
  explicit Random(uint64_t seed) : engine_(seed) {}
  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(engine_); }
  int below(int limit) { return static_cast<int>(engine_() % static_cast<uint64_t>(limit)); }
  int range(int low, int high) { return low + below(high - low + 1); }
  bool chance(double probability) { return uniform() < probability; }
  uint64_t next() { return engine_(); }

 private:
  std::mt19937_64 engine_;
};

struct Frame {
  std::vector<uint8_t> bytes;
  int beats = kBeats;
  int bad_keep_beat = -1;
  int bad_keep_byte = 0;
  int user_beat = -1;
  std::vector<int> delay;
  uint64_t tag = 0;
};

struct RxSource {
  std::deque<Frame> queue;
  double gap = 0.0;
  bool presenting = false;
  int beat = 0;
  int hold = 0;
  bool in_cell = false;
  int64_t last_first = -1;
  int64_t single_beat_first = -1;
  uint64_t accepted_cells = 0;
  // cycles between xoff at the port and the line card acting on it, negative to ignore xoff
  int xoff_delay = 0;
  std::deque<uint8_t> xoff_history;
};

struct TxSink {
  double ready_probability = 1.0;
  bool ready = true;
  bool stalled = false;
  std::vector<uint8_t> stalled_beat;
  bool stalled_last = false;
  std::vector<uint8_t> cell;
  int beat = 0;
  int64_t start = -1;
  int64_t present = -1;
  int64_t last_accepted = -1;
  uint64_t cells = 0;
};

struct ApbResult {
  uint32_t data = 0;
  bool error = false;
  int64_t done_cycle = 0;
  int waits = 0;
};

// pslverr that the register map gives for an access, with the rule that refuses it
struct ApbVerdict {
  bool error = false;
  const char* rule = "accepted";
};

// cover points seen at the ports, written into the coverage data of a coverage build
enum Cover {
  kCoverGroupRewriteWaiting,
  kCoverSingleBeatThenGood,
  kCoverResetInRxCell,
  kCoverResetInTxCell,
  kCoverEnableDuringFlush,
  kCoverXoffAtLimitChecked,
  kCoverResetFlushXoff,
  kCoverCount
};

constexpr int kCellKinds = 9;

class Env {
 public:
  Env(const std::string& test, uint64_t seed, int argc, char** argv);
  ~Env();

  void step();
  void run(int64_t cycles);
  void run_until(const std::function<bool()>& done, int64_t limit, const char* what);
  void reset(int low_cycles);

  // apb master
  ApbResult access(bool write, uint32_t address, uint32_t data);
  uint32_t read(uint32_t address);
  void write(uint32_t address, uint32_t data);
  void expect_read(uint32_t address, uint32_t expected, const char* name);
  void expect_error(bool write, uint32_t address, uint32_t data, const char* name);
  void start_access(bool write, uint32_t address, uint32_t data);
  bool access_busy() const { return apb_state_ != ApbState::Idle || apb_queued_; }
  const ApbResult& last_access() const { return apb_result_; }
  void write_group(int group, uint64_t bitmap);
  bool apply_config();
  // shadow writes, true when accepted
  bool set_out_enable(uint64_t mask);
  bool set_lossless(uint32_t mask);
  bool set_reserved_min(int cls, int cells);
  bool set_headroom(int cls, int cells);
  bool set_alpha(int cls, int value);
  bool set_xon_hyst(int cells);
  void inject_error(int input, int memory, bool double_bit);
  ApbVerdict apb_verdict(bool write, uint32_t address, uint32_t data, int64_t penable) const;
  bool apply_pending(int64_t penable) const { return apply_done_ < penable && penable < apply_copy_; }
  // the shadow registers read back against the copy that follows every accepted write
  void check_shadow_copy();

  // statistics, flush and interrupt checks against the model
  uint64_t read_counter(int set, int port, int field);
  void check_counters();
  // counter set 8 alone, for the cases that change nothing else the full check would add
  void check_marked_counters();
  void stat_clear();
  void wait_flush_done(int64_t limit_cycles);
  void check_int_status(uint32_t must, uint32_t may);
  void check_quiescent();
  uint8_t xoff_bits(int input) const;
  uint32_t int_enable() const { return int_enable_; }
  bool poll_flush = true;

  // cells
  uint64_t send(int input, const Header& header, CellKind kind = CellKind::Good);
  Frame make_frame(int input, Header header, CellKind kind);
  void push_frame(int input, Frame frame) { rx_[input].queue.push_back(std::move(frame)); }
  bool sources_idle() const;
  // drops every frame whose first beat has not been presented
  void withdraw(int input);
  void set_tx_ready(double probability);
  void set_rx_gap(double probability);

  void drain(int64_t limit_cycles);
  void check_buffers_free();
  void check_fenced_buffer(int input);
  int finish(bool expect_no_drops);

  int64_t cycle() const { return cycle_; }
  int64_t slot_origin() const { return model_.slot_origin(); }
  int64_t slot() const { return (cycle_ - model_.slot_origin()) / kSlot; }
  bool in_reset() const { return !rst_n_; }

  Model& model() { return model_; }
  Random& random() { return random_; }
  RxSource& rx(int input) { return rx_[input]; }
  TxSink& tx(int output) { return tx_[output]; }
  ActiveConfig& shadow() { return shadow_; }
  Vmv_switch& top() { return *top_; }

  std::function<void()> per_slot;
  std::function<void(int output, uint64_t tag, int64_t start)> on_departure;
  // header bytes of each first beat on the crossbar stream into an egress buffer
  std::function<void(int output, const uint8_t* header, int64_t cycle)> on_crossbar_first;
  int64_t watchdog_cycles;
  bool allow_irq = false;
  std::string test_name;

 private:
  enum class ApbState { Idle, Setup, Access };

  void drive_rx(int input);
  void sample_rx(int input, bool ready);
  void sample_tx(int output);
  void sample_apb();
  void check_idle_outputs();
  void poll_flush_busy();
  void flush_busy_seen(uint32_t busy, int64_t cycle);
  void shadow_written(uint32_t address, uint32_t data);

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vmv_switch> top_;
  Model model_;
  Random random_;
  std::vector<RxSource> rx_;
  std::vector<TxSink> tx_;
  ActiveConfig shadow_;
  int64_t cycle_ = 0;
  bool rst_n_ = false;
  int64_t reset_start_ = 0;
  int64_t last_progress_ = 0;

  ApbState apb_state_ = ApbState::Idle;
  bool apb_queued_ = false;
  bool apb_write_ = false;
  uint32_t apb_address_ = 0;
  uint32_t apb_data_ = 0;
  int64_t apb_access_start_ = 0;
  ApbResult apb_result_;
  bool apb_done_ = false;
  bool apb_poll_ = false;
  ApbResult user_result_;
  uint32_t int_enable_ = 0;
  int64_t flush_poll_previous_ = -1;
  // pready of the last accepted CTRL.APPLY write and the slot start of its copy
  int64_t apply_done_ = -1;
  int64_t apply_copy_ = -1;

  void register_covers();
  uint32_t covers_[kCoverCount] = {};
  uint32_t malformed_covers_[kCellKinds] = {};
  uint32_t disable_phase_covers_[kSlot] = {};
};

}  // namespace mv
