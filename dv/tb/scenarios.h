#pragma once

#include "harness.h"
#include "options.h"

namespace mv {

int scenario_traffic(Env& env, Options& options);
int scenario_share(Env& env, Options& options);
int scenario_malformed(Env& env, Options& options);
int scenario_registers(Env& env, Options& options);
int scenario_reset(Env& env, Options& options);
int scenario_group_rewrite(Env& env, Options& options);
int scenario_disable_mid_rx(Env& env, Options& options);
int scenario_multicast_same_slot(Env& env, Options& options);
int scenario_buffer_full(Env& env, Options& options);
int scenario_share_weighted(Env& env, Options& options);
int scenario_starvation(Env& env, Options& options);
int scenario_latency(Env& env, Options& options);

int scenario_flush_unicast(Env& env, Options& options);
int scenario_flush_multicast_partial(Env& env, Options& options);
int scenario_flush_same_slot(Env& env, Options& options);
int scenario_flush_group_rewrite(Env& env, Options& options);
int scenario_flush_reenable(Env& env, Options& options);
int scenario_flush_fenced(Env& env, Options& options);
int scenario_flush_tx_stalled(Env& env, Options& options);
int scenario_flush_mask_enqueue(Env& env, Options& options);
int scenario_flush_enqueue_edge(Env& env, Options& options);
int scenario_flush_random(Env& env, Options& options);
int scenario_flow_flood(Env& env, Options& options);
int scenario_flow_drain_xon(Env& env, Options& options);
int scenario_flow_fanout8(Env& env, Options& options);
int scenario_flow_alpha(Env& env, Options& options);
int scenario_flow_fenced(Env& env, Options& options);
int scenario_flow_xoff_exact(Env& env, Options& options);
int scenario_counters_mixed(Env& env, Options& options);
int scenario_counters_full_load(Env& env, Options& options);
int scenario_stat_read(Env& env, Options& options);
int scenario_ecc_double(Env& env, Options& options);
int scenario_ecc_single(Env& env, Options& options);
int scenario_registers_shadow(Env& env, Options& options);
int scenario_egress_tier_stall(Env& env, Options& options);
int scenario_tier_apply_ready(Env& env, Options& options);
int scenario_tier_arrival_ready(Env& env, Options& options);
int scenario_reset_flush_xoff(Env& env, Options& options);
int scenario_ecc_same_cycle(Env& env, Options& options);
int scenario_ecc_inject_twice(Env& env, Options& options);
int scenario_ecc_first_two(Env& env, Options& options);
int scenario_malformed_release(Env& env, Options& options);

int scenario_shadow_twice(Env& env, Options& options);
int scenario_apply_pending(Env& env, Options& options);
int scenario_int_clear_race(Env& env, Options& options);
int scenario_int_cycle(Env& env, Options& options);
int scenario_drr_apply(Env& env, Options& options);
int scenario_apply_slot_start(Env& env, Options& options);
int scenario_clip_cells(Env& env, Options& options);
int scenario_stat_clear_traffic(Env& env, Options& options);

int scenario_mark_ramp(Env& env, Options& options);
int scenario_mark_fan_in(Env& env, Options& options);
int scenario_mark_egress_stall(Env& env, Options& options);
int scenario_mark_multicast(Env& env, Options& options);
int scenario_mark_apply(Env& env, Options& options);
int scenario_mark_flush_fence(Env& env, Options& options);
int scenario_mark_registers(Env& env, Options& options);
int scenario_mark_closed_loop(Env& env, Options& options);
int scenario_mark_timing(Env& env, Options& options);
int scenario_mark_random(Env& env, Options& options);

int scenario_age_claim(Env& env, Options& options);
int scenario_age_accept(Env& env, Options& options);

int scenario_load_paths(Env& env, Options& options);

}  // namespace mv
