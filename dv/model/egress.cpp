#include <algorithm>
#include <cstdio>

#include "model.h"

namespace mv {

namespace {

constexpr int kTiers = 8;
// a turn that starts for a cell presented this many cycles after a copy of DRR_QUANTUM may still add the old quantum
constexpr int64_t kTurnLead = kSlot + 16;
// a copy of CLASS_TIER may leave the old tiers in force for cells presented in its first three cycles
constexpr int64_t kTierLead = 3;
constexpr size_t kStateLimit = 256;
constexpr int kSpinLimit = 4096;

}  // namespace

void Model::egress_reset() {
  egress_.assign(kPorts, EgressOrder());
  for (EgressOrder& order : egress_) order.states.assign(1, DrrState());
}

void Model::egress_first(int output, uint64_t tag, const Header& header) {
  EgressOrder& order = egress_[output];
  order.arriving = true;
  order.incoming = {tag, header.cls, header.length, kNever};
}

void Model::egress_last(int output, int64_t cycle) {
  EgressOrder& order = egress_[output];
  if (!order.arriving) return;
  order.arriving = false;
  order.incoming.arrived = cycle;
  order.held.push_back(order.incoming);
  mark_egress_arrival(output, cycle);
}

// the tier maps that may order a cell presented in the cycle
std::vector<std::array<int, kClasses>> Model::tiers_at(int64_t cycle) const {
  const ApplyEvent* now = &applies_.front();
  const ApplyEvent* before = nullptr;
  for (const ApplyEvent& event : applies_)
    if (event.copy <= cycle) {
      before = now;
      now = &event;
    }
  std::vector<std::array<int, kClasses>> maps{now->config.tier};
  if (before && cycle < now->copy + kTierLead && before->config.tier != now->config.tier)
    maps.push_back(before->config.tier);
  return maps;
}

std::vector<std::array<int, kClasses>> Model::quanta_at(int64_t cycle) const {
  std::vector<std::array<int, kClasses>> maps;
  const ActiveConfig* settled = &applies_.front().config;
  for (const ApplyEvent& event : applies_)
    if (event.copy <= cycle - kTurnLead) settled = &event.config;
  maps.push_back(settled->quantum);
  for (const ApplyEvent& event : applies_)
    if (event.copy > cycle - kTurnLead && event.copy <= cycle &&
        std::find(maps.begin(), maps.end(), event.config.quantum) == maps.end())
      maps.push_back(event.config.quantum);
  return maps;
}

// One choice of the deficit round robin from a state. The class of the highest tier holding the turn sends its head
// while it fits the deficit, and otherwise the turn passes in increasing class number to the next class with a cell,
// which adds its quantum. A class whose queue empties loses its deficit.
int Model::drr_choose(DrrState& state, const std::array<int, kClasses>& heads, const std::array<int, kClasses>& tiers,
                      const std::array<int, kClasses>& quanta, int& additions) const {
  int top = -1;
  for (int cls = 0; cls < kClasses; ++cls)
    if (heads[cls] > 0) top = std::max(top, tiers[cls]);
  if (top < 0) return -1;
  int& turn = state.turn[top];
  for (int spin = 0; spin < kSpinLimit; ++spin) {
    if (turn >= 0 && heads[turn] > 0 && tiers[turn] == top && heads[turn] <= state.deficit[turn]) {
      state.deficit[turn] -= heads[turn];
      return turn;
    }
    if (turn >= 0 && heads[turn] == 0) state.deficit[turn] = 0;
    int next = -1;
    for (int step = 1; step <= kClasses && next < 0; ++step) {
      int cls = turn < 0 ? step - 1 : (turn + step) % kClasses;
      if (heads[cls] > 0 && tiers[cls] == top) next = cls;
    }
    turn = next;
    state.deficit[turn] += quanta[turn];
    ++additions;
  }
  return -1;
}

void Model::egress_presented(int output, uint64_t tag, int64_t present) {
  EgressOrder& order = egress_[output];
  auto by_tag = [&](const EgressCell& cell) { return cell.tag == tag; };
  auto found = std::find_if(order.held.begin(), order.held.end(), by_tag);

  // A flush discards the buffer unseen, so cells that came before the end of the last flush are dropped. The turns
  // start at class 0 again and every deficit is lost with its queue.
  int64_t back = -1;
  bool out = false;
  for (const OutPeriod& period : out_[output]) {
    if (period.from <= present && present < period.back_late()) out = true;
    if (period.back_late() <= present) back = std::max(back, period.back_late());
  }
  if (out) {
    if (found != order.held.end()) order.held.erase(found);
    order.states.clear();
    order.since_flush = true;
    return;
  }
  size_t ended = 0;
  for (const OutPeriod& period : out_[output]) ended += period.back_late() <= present;
  if (ended > order.periods_seen) {
    order.periods_seen = ended;
    order.since_flush = true;
  }
  if (order.since_flush) {
    int64_t back_early = back;
    for (const OutPeriod& period : out_[output])
      if (period.back_late() == back) back_early = period.back_early();
    bool unsure = false;
    for (const EgressCell& cell : order.held) unsure |= cell.arrived >= back_early && cell.arrived < back;
    order.held.erase(std::remove_if(order.held.begin(), order.held.end(),
                                    [&](const EgressCell& cell) { return cell.arrived < back; }),
                     order.held.end());
    order.states.assign(1, DrrState());
    order.last_present = -1;
    order.since_flush = false;
    // a cell that came just after the return may have been kept, and the model does not know it
    order.blind = unsure;
    found = std::find_if(order.held.begin(), order.held.end(), by_tag);
  }
  if (found == order.held.end()) {
    ++egress_tally_.untracked;
    return;
  }
  EgressCell presented = *found;

  // strict priority: no cell of a higher tier had waited for the lead
  std::vector<std::array<int, kClasses>> tier_maps = tiers_at(present);
  bool tier_ok = false;
  for (const auto& tiers : tier_maps) {
    bool ok = true;
    for (const EgressCell& cell : order.held)
      if (cell.arrived + kBackToBackLead <= present && tiers[cell.cls] > tiers[presented.cls]) ok = false;
    tier_ok |= ok;
  }
  ++egress_tally_.tier_checks;
  if (!tier_ok)
    error("output %d: class %d cell %llu presented at cycle %lld while a cell of a higher tier had waited for %lld cycles "
          "in the egress buffer",
          output, presented.cls, static_cast<unsigned long long>(tag), static_cast<long long>(present),
          static_cast<long long>(kBackToBackLead));

  // a copy of changed tiers leaves the turns undefined, so the round robin is checked again from an empty buffer
  if (order.tiers_seen != tier_maps.front()) {
    order.tiers_seen = tier_maps.front();
    order.states.clear();
  }
  // The specification fixes the lead only for the tier. The round robin chooses from the cells held when the cell is
  // needed, which is after the cell ahead of it was presented and once the cell itself is held, so a cell counts for
  // certain only if it had waited for the lead by both.
  int64_t decided = std::max(order.last_present, presented.arrived);
  order.last_present = present;
  if (!order.states.empty() && !order.blind) {
    // the states are cleared while a copy of changed tiers may be in force, so one map orders the round robin
    const std::array<int, kClasses>& tiers = tier_maps.front();
    int top = tiers[presented.cls];

    // every class's head, with the classes whose cells may have come too late taken as holding a cell or not
    std::array<int, kClasses> sure_heads{};
    std::array<int, kClasses> maybe_heads{};
    std::array<int64_t, kClasses> oldest{};
    oldest.fill(kNever);
    for (const EgressCell& cell : order.held) {
      if (cell.arrived > present || cell.arrived >= oldest[cell.cls]) continue;
      oldest[cell.cls] = cell.arrived;
      maybe_heads[cell.cls] = cell.length;
    }
    for (int cls = 0; cls < kClasses; ++cls)
      if (oldest[cls] + kBackToBackLead <= decided) sure_heads[cls] = maybe_heads[cls];
    if (!sure_heads[presented.cls]) sure_heads[presented.cls] = maybe_heads[presented.cls];
    std::vector<int> unsure;
    bool unsure_in_tier = false;
    for (int cls = 0; cls < kClasses; ++cls)
      if (maybe_heads[cls] && !sure_heads[cls]) {
        unsure.push_back(cls);
        unsure_in_tier |= tiers[cls] == top;
      }
    constexpr size_t kUnsureLimit = 6;
    if (unsure.size() > kUnsureLimit) order.states.clear();

    // a class with only this cell, or with cells that may have come too late behind it, may or may not empty now
    int remaining_sure = 0;
    int remaining_maybe = 0;
    for (const EgressCell& cell : order.held) {
      if (cell.tag == tag || cell.cls != presented.cls || cell.arrived > present) continue;
      ++remaining_maybe;
      if (cell.arrived + kBackToBackLead <= decided) ++remaining_sure;
    }

    std::vector<DrrState> next;
    auto keep = [&](const DrrState& state) {
      if (std::find(next.begin(), next.end(), state) == next.end()) next.push_back(state);
    };
    std::vector<std::array<int, kClasses>> quanta_maps = quanta_at(present);
    bool head_ok = oldest[presented.cls] == presented.arrived;
    bool checked = false;
    bool spun_unsure = false;
    for (const DrrState& start : order.states) {
      if (start.lost[top]) {
        keep(start);
        continue;
      }
      checked = true;
      for (const auto& quanta : quanta_maps)
        for (uint32_t subset = 0; subset < (1u << unsure.size()); ++subset) {
          std::array<int, kClasses> heads = sure_heads;
          int highest = top;
          for (size_t index = 0; index < unsure.size(); ++index)
            if ((subset >> index) & 1) {
              heads[unsure[index]] = maybe_heads[unsure[index]];
              highest = std::max(highest, tiers[unsure[index]]);
            }
          if (highest != top) continue;
          std::vector<DrrState> starts{start};
          if (start.turn[top] == DrrState::kUnknown) {
            starts.clear();
            for (int last = -1; last < kClasses; ++last) {
              DrrState guess = start;
              guess.turn[top] = last;
              starts.push_back(guess);
            }
          }
          for (DrrState state : starts) {
            int additions = 0;
            int chosen = drr_choose(state, heads, tiers, quanta, additions);
            spun_unsure |= additions >= 2 && unsure_in_tier;
            if (chosen != presented.cls) continue;
            if (remaining_sure == 0) {
              DrrState emptied = state;
              emptied.deficit[presented.cls] = 0;
              keep(emptied);
            }
            if (remaining_maybe != 0) keep(state);
          }
        }
    }

    // A turn that passes several classes takes some cycles, and a cell that comes meanwhile may join it part way, so
    // the tier is not checked again until it empties.
    if (spun_unsure) {
      next.clear();
      for (DrrState state : order.states) {
        state.lost[top] = true;
        keep(state);
      }
      checked = false;
    }
    if (checked) ++egress_tally_.drr_checks;
    else ++egress_tally_.drr_dropped;
    if (checked && (!head_ok || next.empty())) {
      std::string waiting;
      for (const EgressCell& cell : order.held)
        if (cell.arrived <= present) waiting += static_cast<char>('0' + cell.cls);
      error("output %d: class %d cell %llu (payload %d) presented at cycle %lld against the deficit round robin, with "
            "classes %s waiting in arrival order",
            output, presented.cls, static_cast<unsigned long long>(tag), presented.length,
            static_cast<long long>(present), waiting.c_str());
      next.clear();
    }

    // A lower tier whose turn may have to pass on can start doing so before the higher tier's cell is chosen, so it
    // is not checked again until it empties. A tier with no cell left has lost every deficit.
    std::array<bool, kTiers> waiting_tier{};
    for (const EgressCell& cell : order.held)
      if (cell.tag != tag && cell.arrived <= present) waiting_tier[tiers[cell.cls]] = true;
    std::vector<DrrState> settled;
    for (DrrState state : next) {
      for (int tier = 0; tier < top; ++tier) {
        if (!waiting_tier[tier]) continue;
        int holder = state.turn[tier];
        bool sends = holder >= 0 && tiers[holder] == tier && sure_heads[holder] > 0 &&
                     sure_heads[holder] <= state.deficit[holder];
        if (!sends) state.lost[tier] = true;
      }
      for (int tier = 0; tier < kTiers; ++tier) {
        if (!state.lost[tier] || waiting_tier[tier]) continue;
        for (int cls = 0; cls < kClasses; ++cls)
          if (tiers[cls] == tier) state.deficit[cls] = 0;
        state.turn[tier] = tier == top ? presented.cls : DrrState::kUnknown;
        state.lost[tier] = false;
      }
      if (std::find(settled.begin(), settled.end(), state) == settled.end()) settled.push_back(state);
    }
    if (settled.size() > kStateLimit) settled.clear();
    order.states = settled;
  }
  order.held.erase(found);

  // With the buffer empty every deficit is zero, and the round robin is known again but for the turns, which a
  // copy of changed tiers leaves undefined.
  if (order.states.empty() && order.held.empty()) {
    DrrState fresh;
    fresh.turn.fill(DrrState::kUnknown);
    order.states.assign(1, fresh);
    order.blind = false;
  }
}

void Model::print_egress_tally(const std::string& name) const {
  std::printf("RESULT %s egress order checks: tier %llu, round robin %llu, cells not tracked %llu, round robin "
              "not checked %llu\n",
              name.c_str(), static_cast<unsigned long long>(egress_tally_.tier_checks),
              static_cast<unsigned long long>(egress_tally_.drr_checks),
              static_cast<unsigned long long>(egress_tally_.untracked),
              static_cast<unsigned long long>(egress_tally_.drr_dropped));
}

}  // namespace mv
