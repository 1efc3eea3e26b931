#pragma once

#include <algorithm>
#include <array>
#include <cstdint>

#include "model.h"

namespace mv {

enum class Charge { Reserved, Shared, Headroom, Drop };

inline const char* charge_name(Charge charge) {
  switch (charge) {
    case Charge::Reserved: return "reserved";
    case Charge::Shared: return "shared";
    case Charge::Headroom: return "headroom";
    default: return "drop";
  }
}

// use[c] and head[c] of one input under the admission and flow-control rules, exact only while its caller knows
// every cell offered and every cell freed at the input in order
class AdmissionLedger {
 public:
  explicit AdmissionLedger(const ActiveConfig& config) : config_(config) {}

  int64_t use(int cls) const { return use_[cls]; }
  int64_t head(int cls) const { return head_[cls]; }
  int64_t total() const {
    int64_t sum = 0;
    for (int64_t count : use_) sum += count;
    return sum;
  }
  int64_t shared(int cls) const { return std::max<int64_t>(0, use_[cls] - head_[cls] - config_.reserved_min[cls]); }

  int64_t pool() const {
    int64_t cells = kBufferCells;
    for (int cls = 0; cls < kClasses; ++cls) {
      cells -= config_.reserved_min[cls];
      if (config_.is_lossless(cls)) cells -= config_.headroom[cls];
    }
    return std::max<int64_t>(0, cells);
  }

  int64_t free_pool() const {
    int64_t taken = 0;
    for (int cls = 0; cls < kClasses; ++cls) taken += shared(cls);
    return std::max<int64_t>(0, pool() - taken);
  }

  bool at_limit(int cls) const {
    return config_.is_lossless(cls) && use_[cls] - head_[cls] >= config_.reserved_min[cls] &&
           64 * shared(cls) >= (free_pool() << config_.alpha[cls]);
  }

  int64_t xon_point(int cls) const {
    return std::max<int64_t>(config_.reserved_min[cls] + ((free_pool() << config_.alpha[cls]) >> 6) - config_.xon_hyst,
                             config_.reserved_min[cls] / 2);
  }

  bool at_xon(int cls) const { return use_[cls] <= xon_point(cls) && head_[cls] == 0; }

  Charge offer(int cls) {
    Charge charge = Charge::Drop;
    if (total() >= kBufferCells) charge = Charge::Drop;
    else if (use_[cls] - head_[cls] < config_.reserved_min[cls]) charge = Charge::Reserved;
    else if (64 * shared(cls) < (free_pool() << config_.alpha[cls])) charge = Charge::Shared;
    else if (config_.is_lossless(cls) && head_[cls] < config_.headroom[cls]) charge = Charge::Headroom;
    if (charge != Charge::Drop) ++use_[cls];
    if (charge == Charge::Headroom) ++head_[cls];
    update_xoff();
    return charge;
  }

  void release(int cls) {
    --use_[cls];
    if (head_[cls] > 0) --head_[cls];
    update_xoff();
  }

  // the limit wins over the XON point when both hold
  bool xoff(int cls) const { return (xoff_ >> cls) & 1; }

 private:
  void update_xoff() {
    for (int cls = 0; cls < kClasses; ++cls) {
      if (!config_.is_lossless(cls)) xoff_ &= static_cast<uint8_t>(~(1u << cls));
      else if (at_limit(cls)) xoff_ |= static_cast<uint8_t>(1u << cls);
      else if (at_xon(cls)) xoff_ &= static_cast<uint8_t>(~(1u << cls));
    }
  }

  ActiveConfig config_;
  std::array<int64_t, kClasses> use_{};
  std::array<int64_t, kClasses> head_{};
  uint8_t xoff_ = 0;
};

}  // namespace mv
