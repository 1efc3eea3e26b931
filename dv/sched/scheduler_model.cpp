#include "scheduler_model.h"

#include <sstream>

namespace {

constexpr int kIterations = 3;
constexpr int kIterationCycles = 5;
constexpr int kGrantOffset = 1;
constexpr int kAcceptOffset = 3;
constexpr int kUpdateOffset = 5;
// a claim is known with the grant result two cycles after the issue and holds through the next cycle
constexpr int kClaimLatency = 2;
constexpr int kClaimResults = 2;
constexpr int kHoldCommits = 2;

bool bit(uint32_t mask, int index) { return (mask >> index) & 1u; }

// stage offset k in {1, 3, 5} plus 5r, returns r or -1
int iteration_at(uint64_t cycle, uint64_t t0, int offset) {
  if (cycle < t0 + offset) return -1;
  uint64_t delta = cycle - t0 - offset;
  if (delta % kIterationCycles != 0) return -1;
  uint64_t iteration = delta / kIterationCycles;
  return iteration < kIterations ? static_cast<int>(iteration) : -1;
}

}  // namespace

bool MatchView::operator==(const MatchView& other) const {
  if (valid != other.valid) return false;
  for (size_t i = 0; i < out.size(); ++i)
    if (bit(valid, static_cast<int>(i)) && out[i] != other.out[i]) return false;
  return true;
}

std::string MatchView::text() const {
  std::ostringstream os;
  int count = 0;
  for (size_t i = 0; i < out.size(); ++i) {
    if (!bit(valid, static_cast<int>(i))) continue;
    os << (count++ ? " " : "") << i << "->" << out[i];
  }
  if (!count) os << "none";
  return os.str();
}

bool CommitView::operator==(const CommitView& other) const {
  if (valid != other.valid || src_valid != other.src_valid) return false;
  for (size_t i = 0; i < bitmap.size(); ++i)
    if (bit(valid, static_cast<int>(i)) && bitmap[i] != other.bitmap[i]) return false;
  for (size_t j = 0; j < src.size(); ++j)
    if (bit(src_valid, static_cast<int>(j)) && src[j] != other.src[j]) return false;
  return true;
}

std::string CommitView::text() const {
  std::ostringstream os;
  int count = 0;
  for (size_t i = 0; i < bitmap.size(); ++i) {
    if (!bit(valid, static_cast<int>(i))) continue;
    os << (count++ ? " " : "") << i << ":{";
    int listed = 0;
    for (size_t j = 0; j < bitmap.size(); ++j)
      if (bit(bitmap[i], static_cast<int>(j))) os << (listed++ ? "," : "") << j;
    os << "}";
  }
  if (!count) os << "none";
  os << " src";
  count = 0;
  for (size_t j = 0; j < src.size(); ++j)
    if (bit(src_valid, static_cast<int>(j))) os << " " << j << "<-" << src[j], ++count;
  if (!count) os << " none";
  return os.str();
}

SchedulerModel::SchedulerModel(const SchedulerParams& params) : p_(params), n_(params.ports) {
  reset();
}

void SchedulerModel::reset() {
  engines_.clear();
  credit_.assign(n_, p_.egress_cells);
  grant_ptr_.assign(n_, 0);
  accept_ptr_.assign(n_, 0);
  committed_.assign(n_, 0);
  hold_.assign(n_, 0);
  claim_history_.assign(kClaimLatency + kClaimResults - 1, std::vector<uint32_t>(n_, 0));
  commit_history_.assign(kHoldCommits, std::vector<uint32_t>(n_, 0));
  match_due = commit_due = false;
}

int SchedulerModel::pend(int input, int output) const {
  int count = 0;
  for (const Engine& engine : engines_) count += engine.reserve[input * n_ + output];
  return count;
}

bool SchedulerModel::matched_elsewhere(const Engine* engine, int input, int output) const {
  for (const Engine& other : engines_)
    if (&other != engine && other.input_match[input] == output) return true;
  return false;
}

int SchedulerModel::pend_out(int output) const {
  int count = 0;
  for (const Engine& engine : engines_) count += bit(engine.reserve_out, output);
  return count;
}

SchedulerModel::Engine SchedulerModel::snapshot(uint64_t cycle, uint64_t slot,
                                                const CycleInputs& in) const {
  Engine engine;
  engine.t0 = cycle;
  engine.start_slot = slot;
  engine.request.assign(n_ * n_, 0);
  engine.input_match.assign(n_, -1);
  engine.output_match.assign(n_, -1);
  engine.grant.assign(n_, -1);
  engine.claimed.assign(n_, 0);
  engine.accept.assign(n_, -1);
  engine.ext_cand.assign(n_, 0);

  for (int j = 0; j < n_; ++j) {
    bool available = bit(in.out_enable, j) && credit_[j] > pend_out(j);
    if (!available) continue;
    for (int i = 0; i < n_; ++i) {
      if (bit(in.fenced, i)) continue;
      int64_t free_cells = static_cast<int64_t>(in.voq_len[i * n_ + j]) - bit(committed_[i], j);
      if (free_cells > pend(i, j)) {
        engine.request[i * n_ + j] = 1;
        engine.reserve_out |= 1u << j;
      }
    }
  }
  engine.reserve = engine.request;
  return engine;
}

// the grant arbiters ignore the age bit of a held pair, and a grant that
// still carries it claims the pair it grants, never the losing requests
void SchedulerModel::grant_stage(Engine& engine, const CycleInputs& in, std::vector<uint32_t>& claim) const {
  const uint32_t age_bit = 1u << (p_.key_width - 1);
  for (int j = 0; j < n_; ++j) {
    engine.grant[j] = -1;
    engine.claimed[j] = 0;
    if (engine.output_match[j] >= 0) continue;
    uint64_t best = 0;
    uint32_t best_key = 0;
    for (int i = 0; i < n_; ++i) {
      if (engine.input_match[i] >= 0 || !engine.request[i * n_ + j]) continue;
      uint32_t key = in.voq_key[i * n_ + j];
      if (bit(hold_[i], j)) key &= ~age_bit;
      uint64_t value = (static_cast<uint64_t>(key) << 1) | (i >= grant_ptr_[j] ? 1u : 0u);
      if (engine.grant[j] < 0 || value > best) {
        engine.grant[j] = i;
        best = value;
        best_key = key;
      }
    }
    if (engine.grant[j] >= 0 && (best_key & age_bit)) {
      engine.claimed[j] = 1;
      claim[engine.grant[j]] |= 1u << j;
    }
  }
}

// an accept ranks a granted pair by its age bit only where its own grant claimed it and no claim of another
// engine has reached the hold yet
void SchedulerModel::accept_stage(Engine& engine, const CycleInputs& in) const {
  const uint32_t age_bit = 1u << (p_.key_width - 1);
  for (int i = 0; i < n_; ++i) {
    engine.accept[i] = -1;
    if (engine.input_match[i] >= 0) continue;
    uint64_t best = 0;
    for (int j = 0; j < n_; ++j) {
      if (engine.grant[j] != i) continue;
      uint32_t key = in.voq_key[i * n_ + j];
      if (!engine.claimed[j] || bit(hold_[i], j)) key &= ~age_bit;
      uint64_t value = (static_cast<uint64_t>(key) << 1) | (j >= accept_ptr_[i] ? 1u : 0u);
      if (engine.accept[i] < 0 || value > best) {
        engine.accept[i] = j;
        best = value;
      }
    }
  }
}

void SchedulerModel::update_stage(Engine& engine, int iteration) {
  for (int i = 0; i < n_; ++i) {
    int j = engine.accept[i];
    if (j < 0) continue;
    engine.input_match[i] = j;
    engine.output_match[j] = i;
    for (int other = 0; other < n_; ++other)
      if (other != i) engine.reserve[other * n_ + j] = 0;
    if (iteration == 0) {
      grant_ptr_[j] = (i + 1) % n_;
      accept_ptr_[i] = (j + 1) % n_;
    }
  }
}

MatchView SchedulerModel::present(const Engine* engine, const CycleInputs& in) const {
  MatchView view;
  view.out.assign(n_, 0);
  if (!engine) return view;
  for (int i = 0; i < n_; ++i) {
    int j = engine->input_match[i];
    if (j < 0 || bit(in.fenced, i) || !bit(in.out_enable, j)) continue;
    view.valid |= 1u << i;
    view.out[i] = j;
  }
  return view;
}

CommitView SchedulerModel::extend(const Engine* engine, const CycleInputs& in) const {
  CommitView view;
  view.bitmap.assign(n_, 0);
  view.src.assign(n_, 0);
  if (!engine) return view;

  // primary pairs
  const MatchView& match = engine->presented;
  view.valid = match.valid;
  for (int i = 0; i < n_; ++i) {
    if (!bit(match.valid, i)) continue;
    int j = match.out[i];
    view.bitmap[i] |= 1u << j;
    view.src_valid |= 1u << j;
    view.src[j] = i;
  }

  // extension pass over outputs left unmatched
  uint32_t primary_outputs = view.src_valid;
  int first = static_cast<int>(in.slot_count % static_cast<uint32_t>(n_));
  for (int j = 0; j < n_; ++j) {
    if (!bit(engine->ext_enable, j) || bit(primary_outputs, j)) continue;
    if (credit_[j] <= pend_out(j) - static_cast<int>(bit(engine->reserve_out, j))) continue;
    for (int k = 0; k < n_; ++k) {
      int i = (first + k) % n_;
      if (!bit(match.valid, i) || !bit(engine->ext_cand[i], j)) continue;
      if (matched_elsewhere(engine, i, j)) continue;
      int others = pend(i, j) - engine->reserve[i * n_ + j];
      if (static_cast<int64_t>(in.voq_len[i * n_ + j]) <= others) continue;
      view.bitmap[i] |= 1u << j;
      view.src_valid |= 1u << j;
      view.src[j] = i;
      break;
    }
  }
  return view;
}

void SchedulerModel::step(uint64_t cycle, const CycleInputs& in) {
  int phase = static_cast<int>(cycle % p_.slot_cycles);
  uint64_t slot = cycle / p_.slot_cycles;
  match_due = phase == p_.phase_match;
  commit_due = phase == p_.phase_commit;

  Engine* committing = nullptr;
  if (!engines_.empty() && engines_.front().start_slot + p_.latency == slot)
    committing = &engines_.front();

  // reads, every one against the state at the start of the cycle
  if (match_due) {
    committed_.assign(n_, 0);
    match = present(committing, in);
    if (committing) committing->presented = match;
  }
  if (phase == p_.phase_bind && committing) {
    committing->ext_cand = in.ext_cand;
    committing->ext_enable = in.out_enable;
  }
  if (commit_due) commit = extend(committing, in);

  bool starting = phase == p_.phase_snapshot;
  Engine fresh;
  if (starting) fresh = snapshot(cycle, slot, in);

  std::vector<std::pair<Engine*, int>> updates;
  std::vector<uint32_t> claim(n_, 0);
  for (Engine& engine : engines_) {
    if (&engine == committing) continue;
    int iteration = iteration_at(cycle, engine.t0, kGrantOffset);
    if (iteration >= 0) grant_stage(engine, in, claim);
    iteration = iteration_at(cycle, engine.t0, kAcceptOffset);
    if (iteration >= 0) accept_stage(engine, in);
    iteration = iteration_at(cycle, engine.t0, kUpdateOffset);
    if (iteration >= 0) updates.emplace_back(&engine, iteration);
  }

  // writes
  for (auto& [engine, iteration] : updates) update_stage(*engine, iteration);
  update_hold(claim, committing);

  if (commit_due && committing) {
    for (int j = 0; j < n_; ++j)
      if (bit(commit.src_valid, j)) --credit_[j];
    for (int i = 0; i < n_; ++i) committed_[i] = bit(commit.valid, i) ? commit.bitmap[i] : 0;
    engines_.pop_front();
  }

  for (int j = 0; j < n_; ++j)
    if (bit(in.credit_return, j)) ++credit_[j];

  if (starting) engines_.push_back(std::move(fresh));
}

// a pair stays held for two cycles from the result of its claim, while an
// engine holds it matched, and for two commits after it was served
void SchedulerModel::update_hold(const std::vector<uint32_t>& claim, const Engine* committing) {
  std::vector<uint32_t> next(n_, 0);
  for (size_t age = kClaimLatency - 1; age < claim_history_.size(); ++age)
    for (int i = 0; i < n_; ++i) next[i] |= claim_history_[age][i];
  for (const auto& history : commit_history_)
    for (int i = 0; i < n_; ++i) next[i] |= history[i];
  for (const Engine& engine : engines_)
    for (int i = 0; i < n_; ++i)
      if (engine.input_match[i] >= 0) next[i] |= 1u << engine.input_match[i];

  claim_history_.push_front(claim);
  claim_history_.pop_back();
  if (commit_due) {
    std::vector<uint32_t> served(n_, 0);
    if (committing)
      for (int i = 0; i < n_; ++i) served[i] = bit(commit.valid, i) ? commit.bitmap[i] : 0;
    commit_history_.push_front(served);
    commit_history_.pop_back();
  }
  hold_ = next;
}
