#pragma once

#include <cstdint>
#include <utility>
#include <vector>

#include "Vmv_switch.h"
#include "harness.h"
#include "regs.h"

namespace mv {

inline uint64_t bit(int index) { return 1ull << index; }

inline int64_t drain_limit() { return static_cast<int64_t>(kPorts) * kBufferCells * kSlot + 200000; }

inline int64_t flush_limit() { return static_cast<int64_t>(kBufferCells + 400) * kSlot; }

inline void wait_sweep(Env& env) {
  env.run_until([&] { return env.cycle() >= env.slot_origin() + kGroups + 8; }, kGroups + 100, "group-table sweep");
}

inline void wait_received(Env& env, int64_t limit) { env.run_until([&] { return env.sources_idle(); }, limit, "line cards idle"); }

inline Header unicast(int output, int cls) {
  Header header;
  header.cls = cls;
  header.dest = output;
  header.length = 240;
  return header;
}

inline Header multicast(int group, int cls) {
  Header header = unicast(group, cls);
  header.multicast = true;
  return header;
}

// a full egress buffer holds back the second copy of the next fanout-2 cell, so its count is read after the first
inline void fill_egress(Env& env, int filler, int running, int held, int group, int cls) {
  env.write_group(group, bit(running) | bit(held));
  env.tx(held).ready_probability = 0;
  std::vector<uint64_t> tags;
  for (int index = 0; index < kEgressCells + 2; ++index) tags.push_back(env.send(filler, unicast(held, cls)));
  env.run_until([&] { return env.model().record(tags.back()).last_cycle >= 0; },
                static_cast<int64_t>(kEgressCells) * 8 * kSlot + 4000, "egress buffer to fill");
  env.run(10 * kSlot);
}

inline uint64_t send_split(Env& env, int input, int running, int held, int group, int cls) {
  uint64_t tag = env.send(input, multicast(group, cls));
  env.run_until([&] { return (env.model().record(tag).departed & bit(running)) != 0; }, 400 * kSlot,
                "first copy of the fanout-2 cell");
  env.run(4 * kSlot);
  env.tx(held).ready_probability = 1;
  return tag;
}

inline void change_outputs(Env& env, uint64_t clear, uint64_t set) {
  env.set_out_enable((env.shadow().out_enable & ~clear) | set);
  env.apply_config();
}

inline uint32_t buf_used(Env& env, int input) { return env.read(reg::kBufUsed + 4 * input) & 0xFFFF; }

// an access started so that pready is high in the given cycle
inline ApbResult access_done_at(Env& env, bool write, uint32_t address, uint32_t data, int64_t done) {
  while (env.access_busy()) env.step();
  if (env.cycle() > done - 2)
    env.model().error("an access to 0x%03x can no longer complete in cycle %lld", address, static_cast<long long>(done));
  while (env.cycle() < done - 2) env.step();
  env.start_access(write, address, data);
  while (env.access_busy()) env.step();
  if (env.last_access().done_cycle != done)
    env.model().error("the access to 0x%03x completed in cycle %lld instead of %lld", address,
                      static_cast<long long>(env.last_access().done_cycle), static_cast<long long>(done));
  return env.last_access();
}

// irq in the cycle in which penable is high and in the pready cycle of one access
struct IrqAround {
  bool access = false;
  bool ready = false;
  ApbResult result;
};

inline IrqAround access_irq(Env& env, bool write, uint32_t address, uint32_t data) {
  while (env.access_busy()) env.step();
  env.start_access(write, address, data);
  std::vector<std::pair<int64_t, bool>> levels;
  while (env.access_busy()) {
    levels.emplace_back(env.cycle(), env.top().irq != 0);
    env.step();
  }
  IrqAround around;
  around.result = env.last_access();
  for (const auto& level : levels) {
    if (level.first == around.result.done_cycle - 1) around.access = level.second;
    if (level.first == around.result.done_cycle) around.ready = level.second;
  }
  return around;
}

}  // namespace mv
