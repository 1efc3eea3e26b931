rtl/pkg/mv_pkg.sv
rtl/common/mv_secded_pkg.sv
rtl/if/mv_slot_if.sv
rtl/if/mv_cfg_if.sv
rtl/if/mv_voq_enq_if.sv
rtl/if/mv_refcnt_if.sv
rtl/if/mv_weight_if.sv
rtl/if/mv_sched_if.sv
rtl/if/mv_read_if.sv
rtl/if/mv_ecc_link_if.sv
rtl/if/mv_flush_if.sv
rtl/if/mv_stats_if.sv
rtl/if/mv_limit_if.sv
rtl/if/mv_mark_rand_if.sv
rtl/common/mv_ram_sp.sv
rtl/common/mv_popcount.sv
rtl/common/mv_secded_enc.sv
rtl/common/mv_secded_dec.sv
rtl/top/mv_slot_timer.sv
rtl/voq/mv_voq_mgr.sv
rtl/voq/mv_mark_rng.sv
rtl/voq/mv_voq_checker.sv
dv/units/voq/mv_voq_tb.sv
