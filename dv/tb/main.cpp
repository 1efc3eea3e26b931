#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <map>
#include <string>

#include "../model/cell.h"
#include "harness.h"
#include "options.h"
#include "scenarios.h"

using namespace mv;

int main(int argc, char** argv) {
  std::string name;
  std::string scenario;
  uint64_t seed = 1;
  Options options;
  for (int index = 1; index < argc; ++index) {
    std::string argument = argv[index];
    if (argument == "--name" && index + 1 < argc) name = argv[++index];
    else if (argument == "--scenario" && index + 1 < argc) scenario = argv[++index];
    else if (argument == "--seed" && index + 1 < argc) seed = std::strtoull(argv[++index], nullptr, 0);
    else if (argument.rfind("+", 0) == 0) continue;
    else if (argument.find('=') != std::string::npos)
      options.set(argument.substr(0, argument.find('=')), argument.substr(argument.find('=') + 1));
    else {
      std::printf("ERROR unknown argument %s\nFAIL %s\n", argument.c_str(), name.c_str());
      return 2;
    }
  }
  if (name.empty()) name = scenario;

  if (!cell_format_self_test()) {
    std::printf("ERROR header check self test against the specification example failed\nFAIL %s\n", name.c_str());
    return 1;
  }

  if (!mark_random_self_test()) {
    std::printf("ERROR random generator self test against its defining sequence failed\nFAIL %s\n", name.c_str());
    return 1;
  }

  using Scenario = int (*)(Env&, Options&);
  const std::map<std::string, Scenario> scenarios = {
      {"traffic", scenario_traffic},
      {"share", scenario_share},
      {"malformed", scenario_malformed},
      {"registers", scenario_registers},
      {"reset", scenario_reset},
      {"group_rewrite", scenario_group_rewrite},
      {"disable_mid_rx", scenario_disable_mid_rx},
      {"multicast_same_slot", scenario_multicast_same_slot},
      {"buffer_full", scenario_buffer_full},
      {"flush_unicast", scenario_flush_unicast},
      {"flush_multicast_partial", scenario_flush_multicast_partial},
      {"flush_same_slot", scenario_flush_same_slot},
      {"flush_group_rewrite", scenario_flush_group_rewrite},
      {"flush_reenable", scenario_flush_reenable},
      {"flush_fenced", scenario_flush_fenced},
      {"flush_tx_stalled", scenario_flush_tx_stalled},
      {"flush_mask_enqueue", scenario_flush_mask_enqueue},
      {"flush_enqueue_edge", scenario_flush_enqueue_edge},
      {"flush_random", scenario_flush_random},
      {"flow_flood", scenario_flow_flood},
      {"flow_drain_xon", scenario_flow_drain_xon},
      {"flow_fanout8", scenario_flow_fanout8},
      {"flow_alpha", scenario_flow_alpha},
      {"flow_fenced", scenario_flow_fenced},
      {"flow_xoff_exact", scenario_flow_xoff_exact},
      {"counters_mixed", scenario_counters_mixed},
      {"counters_full_load", scenario_counters_full_load},
      {"stat_read", scenario_stat_read},
      {"ecc_double", scenario_ecc_double},
      {"ecc_single", scenario_ecc_single},
      {"registers_shadow", scenario_registers_shadow},
      {"egress_tier_stall", scenario_egress_tier_stall},
      {"tier_apply_ready", scenario_tier_apply_ready},
      {"tier_arrival_ready", scenario_tier_arrival_ready},
      {"reset_flush_xoff", scenario_reset_flush_xoff},
      {"ecc_same_cycle", scenario_ecc_same_cycle},
      {"ecc_inject_twice", scenario_ecc_inject_twice},
      {"ecc_first_two", scenario_ecc_first_two},
      {"malformed_release", scenario_malformed_release},
      {"share_weighted", scenario_share_weighted},
      {"starvation", scenario_starvation},
      {"latency", scenario_latency},
      {"age_claim", scenario_age_claim},
      {"age_accept", scenario_age_accept},
      {"shadow_twice", scenario_shadow_twice},
      {"apply_pending", scenario_apply_pending},
      {"int_clear_race", scenario_int_clear_race},
      {"int_cycle", scenario_int_cycle},
      {"drr_apply", scenario_drr_apply},
      {"apply_slot_start", scenario_apply_slot_start},
      {"clip_cells", scenario_clip_cells},
      {"stat_clear_traffic", scenario_stat_clear_traffic},
      {"load_paths", scenario_load_paths},
      {"mark_ramp", scenario_mark_ramp},
      {"mark_fan_in", scenario_mark_fan_in},
      {"mark_egress_stall", scenario_mark_egress_stall},
      {"mark_multicast", scenario_mark_multicast},
      {"mark_apply", scenario_mark_apply},
      {"mark_flush_fence", scenario_mark_flush_fence},
      {"mark_registers", scenario_mark_registers},
      {"mark_closed_loop", scenario_mark_closed_loop},
      {"mark_timing", scenario_mark_timing},
      {"mark_random", scenario_mark_random},
  };
  auto found = scenarios.find(scenario);
  if (found == scenarios.end()) {
    std::printf("ERROR unknown scenario '%s'\nFAIL %s\n", scenario.c_str(), name.c_str());
    return 2;
  }

  std::printf("RUN %s scenario=%s build=%s seed=%llu\n", name.c_str(), scenario.c_str(), kBuildName,
              static_cast<unsigned long long>(seed));
  Env env(name, seed, argc, argv);
  int result = found->second(env, options);
  std::fflush(stdout);
  return result;
}
