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

}  // namespace mv
