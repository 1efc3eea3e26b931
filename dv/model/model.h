#pragma once

#include <algorithm>
#include <array>
#include <cstdint>
#include <deque>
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

constexpr int64_t kNever = INT64_MAX / 4;

// xoff rises three cycles after the first beat of the cell that reaches the limit and follows a free within two
// slots (Flow control)
constexpr int64_t kXoffAdmitLatency = 3;
constexpr int64_t kXoffFreeLatency = 2 * kSlot;

// An admitted cell found malformed leaves the admission counts and BUF_USED from cycle max(t + 3, a + 6), with t its
// last beat and a its first. A first beat from max(t + 4, a + 7) on is decided without it, an earlier one with it.
constexpr int64_t kMalformedShownLast = 3;
constexpr int64_t kMalformedShownFirst = 6;
constexpr int64_t kMalformedDecidedLast = 4;
constexpr int64_t kMalformedDecidedFirst = 7;

inline int64_t malformed_free_shown(int64_t first, int64_t last) {
  return std::max(last + kMalformedShownLast, first + kMalformedShownFirst);
}

inline int64_t malformed_free_decided(int64_t first, int64_t last) {
  return std::max(last + kMalformedDecidedLast, first + kMalformedDecidedFirst);
}

// Its buffer cell is held for the full-buffer rule up to a first beat in max(t + S + 3, a + S + 6). Each other cell of
// the input leaving the counts within eight cycles can hold the hand-out back by a cycle, taken here as four slots at
// most.
inline int64_t malformed_reusable(int64_t first, int64_t last) {
  return malformed_free_decided(first, last) + kSlot - 1;
}
constexpr int64_t kMalformedReuseSlack = 4 * kSlot;

// a complete cell held in the egress buffer this many cycles after its last beat came off the crossbar must be presented
// in the cycle after a last beat on a ready port
constexpr int64_t kBackToBackLead = 3;

struct Departure {
  int output;
  int64_t cycle;
  int64_t end;
  int64_t present;
  // left with CE set by the core
  bool marked = false;
  bool judged = false;
  // cells of the copy's tier or above held by the egress buffer in the cycle before the first beat, copy included
  int egress_low = 0;
  int egress_high = 0;
  // last beat on the crossbar stream into the egress buffer
  int64_t crossed = -1;
};

// the header a copy left with against the one it arrived with: null when unchanged or marked by the rules, and
// otherwise what is wrong
const char* header_change(const Header& arrived, const uint8_t* bytes, bool& marked);
std::string header_bytes(const uint8_t* bytes);

// destination expectation of one cell for one group bitmap it may have read
struct Expectation {
  uint64_t must = 0;
  uint64_t may = 0;
  uint64_t queued = 0;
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
  bool must_drop = false;
  bool possibly_head = false;
  bool counted = false;
  bool sure = false;
  uint64_t sure_copies = 0;
  bool lost = false;
  bool settled = false;
  // a reset ends the record, and its expectations are kept as they stood before the reset
  bool closed = false;
  std::vector<Expectation> closed_expectations;
  uint64_t departed = 0;
  std::vector<Departure> departures;
};

struct ActiveConfig {
  uint64_t out_enable = kPortMask;
  std::array<int, kClasses> reserved_min{};
  std::array<int, kClasses> headroom{};
  std::array<int, kClasses> alpha{};
  uint32_t lossless = 0;
  int xon_hyst = 8;
  std::array<int, kClasses> tier{};
  std::array<int, kClasses> quantum{};
  uint32_t rate_cfg = 0x0040008C;
  int age_limit = 512;
  uint32_t mark_enable = 0;
  int egress_mark = 0;
  std::array<int, kClasses> mark_min{};
  std::array<int, kClasses> mark_span{};
  std::array<int, kClasses> mark_pexp{};

  ActiveConfig();
  bool is_lossless(int cls) const { return (lossless >> cls) & 1; }
  bool marks(int cls) const { return (mark_enable >> cls) & 1; }
  bool marking_at_reset() const;
};

// the ramp of one class as the datapath takes it
struct MarkRamp {
  int min = 0;
  int span = 0;
  int bits = 0;
  int top() const { return min + (1 << span); }
};
MarkRamp mark_ramp(const ActiveConfig& config, int cls);

// the random number of an output in a slot counted from reset (Congestion marking)
uint16_t mark_random(int64_t slot, int output);
bool mark_random_self_test();

// every copy that left with ECT set and CE clear, judged against the rules
struct MarkTally {
  uint64_t copies = 0;
  uint64_t marked = 0;
  uint64_t unmarkable = 0;
  uint64_t required = 0;
  uint64_t forbidden = 0;
  uint64_t allowed = 0;
  uint64_t required_queue = 0;
  uint64_t required_pause = 0;
  uint64_t required_egress = 0;
  uint64_t missed = 0;
  uint64_t unwanted = 0;
  uint64_t exact_windows = 0;
  int64_t widest_window = 0;
  // the fastest copies: first beat on the crossbar and first beat presented, from the enqueue slot start
  int64_t fastest_crossing = INT64_MAX;
  int64_t fastest_present = INT64_MAX;
  // copies presented sooner than the two timing rules of the dequeue allow, which are not judged
  uint64_t too_early = 0;
  // copies whose queue length is known to within two cells and which no other rule can mark
  uint64_t ramp_copies = 0;
  uint64_t ramp_marked = 0;
  double ramp_low = 0;
  double ramp_high = 0;
  double ramp_variance = 0;
  std::vector<uint64_t> input_copies = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> input_marked = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> output_copies = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> output_marked = std::vector<uint64_t>(kPorts, 0);
  // copies of a one-slot window and a known queue length in the ramp, and how many of their marks the random
  // number of that slot, of the slot before and of the slot after would give
  std::vector<uint64_t> exact_copies = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> exact_agree = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> exact_before = std::vector<uint64_t>(kPorts, 0);
  std::vector<uint64_t> exact_after = std::vector<uint64_t>(kPorts, 0);
  double tolerance(double sigmas) const;
};

// one period in which an output is out of service
struct OutPeriod {
  int64_t from = 0;
  int64_t done_early = kNever;
  int64_t done_late = kNever;
  bool reenabled = false;
  int64_t reenable = kNever;
  int64_t back_early() const;
  int64_t back_late() const;
  bool done_known() const { return done_late < kNever; }
};

// checks of the xoff port made since the start of the case
struct XoffTally {
  uint64_t cycles = 0;
  uint64_t lossy_low = 0;
  uint64_t limit_high = 0;
  uint64_t xon_low = 0;
  uint64_t rises = 0;
  uint64_t falls = 0;
  uint64_t fenced = 0;
  uint64_t limit_possible = 0;
  uint64_t lossless_rises = 0;
};

struct CounterRange {
  uint64_t low = 0;
  uint64_t high = 0;
};

// an ERR_INJECT write that names a memory and an input of the build
struct Injection {
  int input = 0;
  int memory = 0;
  bool double_bit = false;
  int64_t cycle = 0;
  // a later write to the same memory and input came before any word could take this flip
  bool replaced = false;
};

// whether the word that took a flip was read, and the cycles in which that read may fall
struct FlipOutcome {
  Injection injection;
  bool found_certain = false;
  bool found_possible = false;
  int64_t read_early = kNever;
  int64_t read_late = kNever;
};

struct CounterExpectation {
  std::vector<std::array<CounterRange, kClasses>> accepted;
  std::vector<std::array<CounterRange, kClasses>> dropped;
  std::vector<std::array<CounterRange, kClasses>> flushed;
  std::vector<CounterRange> malformed;
  std::vector<std::array<CounterRange, kClasses>> served;
  std::vector<std::array<CounterRange, kClasses>> discarded;
  std::vector<std::array<CounterRange, kClasses>> marked;
  std::array<CounterRange, kClasses> removed_total{};
  // flushed over every input and class, and discarded over every class of each output
  CounterRange flushed_total;
  std::vector<CounterRange> discarded_output;
  std::vector<std::array<CounterRange, 3>> corrected;
  std::vector<std::array<CounterRange, 3>> uncorrectable;
  std::vector<std::array<CounterRange, kClasses>> offered;
  uint64_t known_lossless_drops = 0;
  uint64_t lossless_offered = 0;
};

class Model {
 public:
  Model();

  // configuration seen at the APB port
  void reset_begin(int64_t cycle);
  void reset_end(int64_t first_cycle);
  void group_write(int index, uint64_t bitmap, int64_t cycle);
  int cells_waiting_on_group(int index, int64_t cycle) const;
  // applies that take an output out of service, by the slot phase of the CTRL write, and enables during a flush
  std::array<uint32_t, kSlot> disable_applies{};
  uint32_t enables_during_flush = 0;
  void apply(const ActiveConfig& shadow, int64_t write_cycle);
  void flush_seen_done(int output, int64_t early, int64_t late);
  bool flush_running(int output) const;
  int64_t slot_origin() const { return slot_origin_; }
  int64_t reset_cycle() const { return slot_origin_; }
  int64_t next_slot_start(int64_t cycle) const;
  const std::vector<OutPeriod>& out_periods(int output) const { return out_[output]; }
  uint64_t requested_enable() const { return requested_enable_; }
  bool definitely_out(int output, int64_t cycle) const;
  bool possibly_out(int output, int64_t cycle) const;

  // memory errors and counters
  void error_injected(int input, int memory, bool double_bit, int64_t cycle);
  void fence_seen(int input, int64_t cycle);
  bool possibly_fenced(int input) const { return fence_from_[input] < kNever; }
  // a STAT_CLEAR write completing in the cycle, and a CTRL read with penable in the cycle that shows the clear done
  void stat_clear_written(int64_t cycle);
  void stat_clear_seen_done(int64_t penable);
  CounterExpectation counters() const;
  std::vector<FlipOutcome> flip_outcomes() const;
  void print_flips(const std::string& name) const;
  uint64_t served_since(int output, int cls, int64_t cycle) const;

  // first cycle in which INT_STATUS[2] shows a malformed cell
  int64_t malformed_flag_cycle(uint64_t tag) const;
  // cycles from a STAT_CLEAR write to the end of its clear, at most
  static constexpr int64_t kStatClearCycles = 72;

  // egress buffers as seen on the crossbar cell stream, and the back-to-back rule on a ready port
  void egress_beat(int output, int64_t cycle, bool last_beat);
  void egress_sent(int output);
  size_t egress_cells(int output) const { return egress_cells_[output].size(); }
  int64_t egress_latest(int output) const { return egress_latest_[output]; }
  void quantum_written(int cls, int bytes);
  // cells reaching each egress buffer from the crossbar, and the strict priority and deficit round robin of each cell
  // presented on tx_tvalid against them
  void egress_first(int output, uint64_t tag, const Header& header);
  void print_egress_tally(const std::string& name) const;
  void back_to_back_check(int output, int64_t cycle, bool valid);
  uint64_t back_to_back_checks() const { return back_to_back_checks_; }

  // cells
  uint64_t new_cell(int input, CellKind kind, const Header& header);
  CellRecord& record(uint64_t tag) { return records_[tag]; }
  size_t record_count() const { return records_.size(); }
  void first_beat(uint64_t tag, int64_t cycle);
  void last_beat(uint64_t tag, int64_t cycle);
  void departure(int output, const uint8_t* bytes, int64_t start_cycle, int64_t present_cycle, int64_t end_cycle);
  void tick(int64_t cycle);
  void xoff_check(int64_t cycle, const std::vector<uint8_t>& xoff);
  const XoffTally& xoff_tally() const { return xoff_tally_; }
  void print_xoff_tally(const std::string& name) const;
  // a case in which a lossless class reached its limit must have checked xoff high against it
  void require_xoff_checks();

  std::vector<Expectation> expectations(const CellRecord& cell) const;
  bool satisfied(const CellRecord& cell) const;
  bool complete(const CellRecord& cell) const { return satisfied(cell); }
  size_t open_cells() const { return open_.size(); }
  int voq_length(int input, int output) const { return voq_[input][output]; }
  int max_voq_length() const;
  uint64_t departures_from(int input, int output) const { return served_[input][output]; }
  int64_t upper_bound_used(int input) const;
  int lower_bound_used(int input, int cls) const;
  // buffer cells that a fenced input holds at the end of a drained run, which it never frees
  void fenced_buffer_bounds(int input, int64_t& low, int64_t& high) const;
  uint64_t possible_lossless_drops() const { return possible_lossless_drops_; }

  void final_check(bool expect_no_drops);
  void print_open(int limit) const;
  uint64_t dropped_cells() const { return dropped_; }
  uint64_t xoff_checks() const { return xoff_tally_.cycles; }
  uint64_t xoff_must_high() const { return xoff_tally_.limit_high; }

  // congestion marks: every copy not yet judged, and the figures of every copy judged since the start of the case
  void mark_judge();
  // per cell, whether a queue on some output of its set may have held a cell when it was queued, so that it may leave
  // in the slot after it was queued rather than L slots after (Queues and service)
  std::vector<uint8_t> mark_early_cells() const;
  const MarkTally& mark_tally() const { return mark_tally_; }
  void print_mark_tally(const std::string& name) const;
  void check_mark_ramp(const std::string& name);
  // a mark register was written, so the case reads them back and every marked counter
  bool marking_touched = false;

  void error(const char* format, ...) __attribute__((format(printf, 2, 3)));
  int errors() const { return errors_; }
  // counts an error whose message a caller has already summarized
  void silent_error() { ++errors_; }

 private:
  struct Pending {
    int64_t cycle;
    uint64_t tag;
    bool operator>(const Pending& other) const { return cycle > other.cycle; }
  };
  struct ApplyEvent {
    int64_t copy;
    // decisions in the slot of the copy may still use the configuration before it
    int64_t settled;
    ActiveConfig config;
  };
  struct GroupWrite {
    int64_t cycle;
    uint64_t bitmap;
  };
  struct Bounds {
    std::array<int64_t, kClasses> use_up{};
    std::array<int64_t, kClasses> use_low{};
    std::array<int64_t, kClasses> head_up{};
    int64_t total_up = 0;
    int64_t total_low = 0;
  };
  struct XoffFlags {
    bool limit_definite = false;
    bool limit_possible = false;
    bool xon_definite = false;
    bool xon_possible = false;
    bool lossless_all = false;
    bool lossy_all = false;
    // the admission limit of the class may hold, lossy or lossless
    bool admission_possible = false;
  };
  struct XoffState {
    uint8_t level = 0;
    bool seen = false;
    int64_t xon_since = kNever;
    // a cell may be in the headroom, and no other class could free a cell nor was any configuration applied since
    bool head_era = false;
    bool head_steady = false;
  };
  // one write of a protected word, and whether the word is read before it is written again
  struct WordWrite {
    static constexpr int kUnread = 0;
    static constexpr int kMaybe = 1;
    static constexpr int kSurely = 2;
    int64_t early = 0;
    int64_t late = kNever;
    bool sure = false;
    int read = kUnread;
    int64_t read_early = kNever;
    int64_t read_late = kNever;
  };
  struct EgressCell {
    uint64_t tag = 0;
    int cls = 0;
    int length = 0;
    int64_t arrived = kNever;
  };
  struct DrrState {
    static constexpr int kUnknown = -2;
    std::array<int, kClasses> deficit{};
    // per tier, the class that holds the turn or served last, -1 where the turns start at class 0
    std::array<int, 8> turn{-1, -1, -1, -1, -1, -1, -1, -1};
    // per tier, the deficits are not known until the tier has no cell
    std::array<bool, 8> lost{};
    bool operator==(const DrrState& other) const {
      return deficit == other.deficit && turn == other.turn && lost == other.lost;
    }
  };
  struct EgressOrder {
    std::vector<EgressCell> held;
    bool arriving = false;
    EgressCell incoming;
    // every state of the round robin that the cells presented so far allow, none while it is not checked
    std::vector<DrrState> states;
    std::array<int, kClasses> tiers_seen{0, 1, 2, 3, 4, 5, 6, 7};
    bool since_flush = false;
    size_t periods_seen = 0;
    int64_t last_present = -1;
    bool blind = false;
  };
  struct EgressTally {
    uint64_t tier_checks = 0;
    uint64_t drr_checks = 0;
    uint64_t untracked = 0;
    uint64_t drr_dropped = 0;
  };
  void egress_reset();
  void egress_last(int output, int64_t cycle);
  void egress_presented(int output, uint64_t tag, int64_t present);
  std::vector<std::array<int, kClasses>> tiers_at(int64_t cycle) const;
  std::vector<std::array<int, kClasses>> quanta_at(int64_t cycle) const;
  int drr_choose(DrrState& state, const std::array<int, kClasses>& heads, const std::array<int, kClasses>& tiers,
                 const std::array<int, kClasses>& quanta, int& additions) const;
  enum class ClearSide { Before, During, After };
  ClearSide clear_side(int64_t early, int64_t late) const;
  struct RecentCell {
    int64_t until;
    int input;
    int cls;
    bool head;
  };
  // a malformed cell already out of the counts, which a first beat before its decided cycle still counts, and whose
  // buffer cell is held until it can be handed out again
  struct LateRelease {
    int64_t decided;
    int64_t reusable;
    int input;
    int cls;
    bool head;
    bool sure;
  };
  struct MarkHeld {
    uint64_t tag = 0;
    int cls = 0;
    int64_t arrived = 0;
    int64_t end = -1;
  };
  using Spans = std::vector<std::pair<int64_t, int64_t>>;
  static void extend_spans(Spans& spans, int64_t cycle);
  static bool spans_cover(const Spans& spans, int64_t from, int64_t to);
  static bool spans_touch(const Spans& spans, int64_t from, int64_t to);
  const ActiveConfig& config_at(int64_t cycle) const;
  void mark_egress_arrival(int output, int64_t cycle);
  void mark_egress_count(int output, uint64_t tag, int cls, int64_t present, Departure& departure);

  std::vector<const ActiveConfig*> configs_between(int64_t from, int64_t to) const;
  std::vector<uint64_t> group_options(int group, int64_t cycle) const;
  Bounds bounds(int input) const;
  Bounds view_bounds(int input) const;
  int egress_bound(int output) const;
  void egress_slot_update();
  XoffFlags xoff_flags(const Bounds& counts, int input, int cls, int64_t cycle, bool steady) const;
  void fenced_xoff_check(int input, int64_t cycle, uint8_t level);
  bool possibly_in_window(int output, int64_t from, int64_t to) const;
  bool definitely_in_window(int output, int64_t from, int64_t to) const;
  bool flushable(int output, int64_t from) const;
  bool resolved(int output, int64_t from, int64_t to) const;
  // slot start of the first flush of the output that began at or after the cycle
  int64_t flush_start_after(int output, int64_t from) const;
  void enqueue_window(const CellRecord& cell, int64_t& from, int64_t& to) const;
  bool freed(const CellRecord& cell) const;
  void release(CellRecord& cell);
  void drop_sure(CellRecord& cell);
  void revisit(int64_t cycle);
  std::vector<const CellRecord*> allocations(int input) const;
  bool surely_allocated(const CellRecord& cell) const;
  bool copy_leave(const CellRecord& cell, int output, int64_t& early, int64_t& late) const;
  bool exact_set(const CellRecord& cell, uint64_t& set) const;
  void free_list_writes(int input, std::vector<WordWrite>& writes) const;
  void free_list_reads(int input, int64_t injected, std::vector<WordWrite>& writes) const;
  void count_writes(int input, std::vector<WordWrite>& writes) const;
  void link_writes(int input, std::vector<WordWrite>& writes) const;

  std::vector<CellRecord> records_;
  std::vector<uint64_t> input_sequence_;
  std::vector<ApplyEvent> applies_;
  std::vector<std::vector<GroupWrite>> groups_;
  std::priority_queue<Pending, std::vector<Pending>, std::greater<Pending>> releases_;
  std::set<uint64_t> open_;
  std::set<uint64_t> held_;
  std::vector<std::array<int, kClasses>> held_upper_;
  std::vector<std::array<int, kClasses>> head_upper_;
  std::vector<std::array<int, kClasses>> sure_;
  std::vector<std::vector<std::array<int, kClasses>>> sure_copies_;
  std::vector<std::vector<std::array<int64_t, kClasses>>> last_sequence_;
  std::vector<std::vector<int>> voq_;
  std::vector<std::vector<uint64_t>> served_;
  std::vector<int64_t> output_first_start_;
  std::vector<uint64_t> output_cells_;
  std::vector<std::vector<OutPeriod>> out_;
  uint64_t requested_enable_ = kPortMask;
  std::vector<int64_t> fence_from_;
  std::vector<int64_t> fence_seen_;
  std::vector<EgressOrder> egress_;
  EgressTally egress_tally_;
  std::vector<Injection> injections_;
  // the last cycle in which the model may have held a cell of the input
  std::vector<int64_t> last_busy_;
  std::vector<std::array<XoffState, kClasses>> xoff_state_;
  std::deque<RecentCell> recent_admits_;
  std::deque<RecentCell> recent_frees_;
  std::deque<LateRelease> late_releases_;
  std::vector<std::array<int, kClasses>> recent_admitted_;
  std::vector<std::array<int, kClasses>> recent_freed_;
  std::vector<std::array<int, kClasses>> recent_freed_head_;
  std::vector<int> egress_bound_;
  // cycle of the last beat of every complete cell held, oldest first
  std::vector<std::deque<int64_t>> egress_cells_;
  std::vector<int64_t> egress_latest_;
  std::array<int, kClasses> quantum_floor_{};
  int payload_ceiling_ = 0;
  uint64_t back_to_back_checks_ = 0;
  std::vector<int> egress_done_;
  std::vector<int> egress_now_;
  int64_t clock_ = 0;
  XoffTally xoff_tally_;
  std::deque<std::pair<int64_t, std::vector<uint8_t>>> xoff_history_;
  // events before clear_start_ are cleared, events after clear_done_ are counted, and those between may be
  int64_t clear_start_ = 0;
  int64_t clear_done_ = -1;
  bool clear_open_ = false;
  int64_t slot_origin_ = 0;
  std::vector<std::array<Spans, kClasses>> xoff_high_;
  std::vector<std::array<Spans, kClasses>> limit_possible_;
  std::vector<std::vector<MarkHeld>> mark_held_;
  std::vector<MarkHeld> mark_last_sent_;
  MarkTally mark_tally_;
  uint64_t dropped_ = 0;
  uint64_t possible_lossless_drops_ = 0;
  int errors_ = 0;
};

}  // namespace mv
