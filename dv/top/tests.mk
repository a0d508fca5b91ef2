TOP_TB_FILES    := dv/top/tb_top.f
TOP_TB_FILES_16 := dv/top/tb_top16.f

TESTS += top_unicast
top_unicast_FILES := $(TOP_TB_FILES)
top_unicast_TOP   := tb_top
top_unicast_SEED  := 11
top_unicast_ARGS  := +test=unicast

TESTS += top_learning
top_learning_FILES := $(TOP_TB_FILES)
top_learning_TOP   := tb_top
top_learning_SEED  := 12
top_learning_ARGS  := +test=learning

TESTS += top_flooding
top_flooding_FILES := $(TOP_TB_FILES)
top_flooding_TOP   := tb_top
top_flooding_SEED  := 13
top_flooding_ARGS  := +test=flooding

TESTS += top_vlan
top_vlan_FILES := $(TOP_TB_FILES)
top_vlan_TOP   := tb_top
top_vlan_SEED  := 23
top_vlan_ARGS  := +test=vlan

TESTS += top_static_link_local
top_static_link_local_FILES := $(TOP_TB_FILES)
top_static_link_local_TOP   := tb_top
top_static_link_local_SEED  := 24
top_static_link_local_ARGS  := +test=static_link_local

TESTS += top_aging
top_aging_FILES := $(TOP_TB_FILES)
top_aging_TOP   := tb_top
top_aging_SEED  := 28
top_aging_ARGS  := +test=aging

TESTS += top_errors
top_errors_FILES := $(TOP_TB_FILES)
top_errors_TOP   := tb_top
top_errors_SEED  := 14
top_errors_ARGS  := +test=errors

TESTS += top_stress
top_stress_FILES := $(TOP_TB_FILES)
top_stress_TOP   := tb_top
top_stress_SEED  := 30
top_stress_ARGS  := +test=stress

TESTS += top_learn_storm
top_learn_storm_FILES := $(TOP_TB_FILES)
top_learn_storm_TOP   := tb_top
top_learn_storm_SEED  := 21
top_learn_storm_ARGS  := +test=learn_storm

TESTS += top_line_rate
top_line_rate_FILES := $(TOP_TB_FILES)
top_line_rate_TOP   := tb_top
top_line_rate_SEED  := 15
top_line_rate_ARGS  := +test=line_rate

TESTS += top_congestion
top_congestion_FILES := $(TOP_TB_FILES)
top_congestion_TOP   := tb_top
top_congestion_SEED  := 16
top_congestion_ARGS  := +test=congestion

TESTS += top_egress_pause
top_egress_pause_FILES := $(TOP_TB_FILES)
top_egress_pause_TOP   := tb_top
top_egress_pause_SEED  := 22
top_egress_pause_ARGS  := +test=egress_pause

TESTS += top_pfc
top_pfc_FILES := $(TOP_TB_FILES)
top_pfc_TOP   := tb_top
top_pfc_SEED  := 25
top_pfc_ARGS  := +test=pfc

TESTS += top_ptp_timestamps
top_ptp_timestamps_FILES := $(TOP_TB_FILES)
top_ptp_timestamps_TOP   := tb_top
top_ptp_timestamps_SEED  := 26
top_ptp_timestamps_ARGS  := +test=ptp_timestamps

TESTS += top_preempt_toggle
top_preempt_toggle_FILES := $(TOP_TB_FILES)
top_preempt_toggle_TOP   := tb_top
top_preempt_toggle_SEED  := 29
top_preempt_toggle_ARGS  := +test=preempt_toggle

TESTS += top_registers
top_registers_FILES := $(TOP_TB_FILES)
top_registers_TOP   := tb_top
top_registers_SEED  := 33
top_registers_ARGS  := +test=registers

TESTS += top_register_strobes
top_register_strobes_FILES := $(TOP_TB_FILES)
top_register_strobes_TOP   := tb_top
top_register_strobes_SEED  := 201
top_register_strobes_ARGS  := +test=register_strobes +verilator+error+limit+100000

TESTS += top_register_strobes_16
top_register_strobes_16_FILES := $(TOP_TB_FILES_16)
top_register_strobes_16_TOP   := tb_top
top_register_strobes_16_SEED  := 202
top_register_strobes_16_ARGS  := +test=register_strobes

TESTS += top_reset_core
top_reset_core_FILES := $(TOP_TB_FILES)
top_reset_core_TOP   := tb_top
top_reset_core_SEED  := 17
top_reset_core_ARGS  := +test=reset_core

TESTS += top_reset_mac
top_reset_mac_FILES := $(TOP_TB_FILES)
top_reset_mac_TOP   := tb_top
top_reset_mac_SEED  := 18
top_reset_mac_ARGS  := +test=reset_mac

TESTS += top_reset_leak
top_reset_leak_FILES := $(TOP_TB_FILES)
top_reset_leak_TOP   := tb_top
top_reset_leak_SEED  := 32
top_reset_leak_ARGS  := +test=reset_leak

TESTS += top_random_init
top_random_init_FILES := $(TOP_TB_FILES)
top_random_init_TOP   := tb_top
top_random_init_SEED  := 19
top_random_init_ARGS  := +test=unicast
top_random_init_RANDOM_INIT := alk_switch

TESTS += top_unicast16
top_unicast16_FILES := $(TOP_TB_FILES_16)
top_unicast16_TOP   := tb_top
top_unicast16_SEED  := 20
top_unicast16_ARGS  := +test=unicast +frames=6

TESTS += top_line_rate16
top_line_rate16_FILES := $(TOP_TB_FILES_16)
top_line_rate16_TOP   := tb_top
top_line_rate16_SEED  := 31
top_line_rate16_ARGS  := +test=line_rate +frames=160

TESTS += top_hotspot16
top_hotspot16_FILES := $(TOP_TB_FILES_16)
top_hotspot16_TOP   := tb_top
top_hotspot16_SEED  := 34
top_hotspot16_ARGS  := +test=hotspot +frames=30

TESTS_LONG += top_learn_storm16
top_learn_storm16_FILES := $(TOP_TB_FILES_16)
top_learn_storm16_TOP   := tb_top
top_learn_storm16_SEED  := 35
top_learn_storm16_ARGS  := +test=learn_storm +frames=40

TESTS += top_class_lanes
top_class_lanes_FILES := $(TOP_TB_FILES)
top_class_lanes_TOP   := tb_top
top_class_lanes_SEED  := 41
top_class_lanes_ARGS  := +test=class_lanes

TESTS += top_reset_keeps_config
top_reset_keeps_config_FILES := $(TOP_TB_FILES)
top_reset_keeps_config_TOP   := tb_top
top_reset_keeps_config_SEED  := 42
top_reset_keeps_config_ARGS  := +test=reset_keeps_config

TESTS += top_sched_time
top_sched_time_FILES := $(TOP_TB_FILES)
top_sched_time_TOP   := tb_top
top_sched_time_SEED  := 51
top_sched_time_ARGS  := +test=sched_time

TESTS += top_sched_tables
top_sched_tables_FILES := $(TOP_TB_FILES)
top_sched_tables_TOP   := tb_top
top_sched_tables_SEED  := 52
top_sched_tables_ARGS  := +test=sched_tables

TESTS += top_resv_lend
top_resv_lend_FILES := $(TOP_TB_FILES)
top_resv_lend_TOP   := tb_top
top_resv_lend_SEED  := 53
top_resv_lend_ARGS  := +test=resv_lend

TESTS += top_resv_early
top_resv_early_FILES := $(TOP_TB_FILES)
top_resv_early_TOP   := tb_top
top_resv_early_SEED  := 54
top_resv_early_ARGS  := +test=resv_early

TESTS += top_resv_before
top_resv_before_FILES := $(TOP_TB_FILES)
top_resv_before_TOP   := tb_top
top_resv_before_SEED  := 55
top_resv_before_ARGS  := +test=resv_before

TESTS += top_resv_burst16
top_resv_burst16_FILES := $(TOP_TB_FILES_16)
top_resv_burst16_TOP   := tb_top
top_resv_burst16_SEED  := 56
top_resv_burst16_ARGS  := +test=resv_burst

TESTS += top_resv_step
top_resv_step_FILES := $(TOP_TB_FILES)
top_resv_step_TOP   := tb_top
top_resv_step_SEED  := 57
top_resv_step_ARGS  := +test=resv_step

TESTS += top_resv_min
top_resv_min_FILES := $(TOP_TB_FILES)
top_resv_min_TOP   := tb_top
top_resv_min_SEED  := 68
top_resv_min_ARGS  := +test=resv_min

TESTS += top_sched_change
top_sched_change_FILES := $(TOP_TB_FILES)
top_sched_change_TOP   := tb_top
top_sched_change_SEED  := 58
top_sched_change_ARGS  := +test=sched_change

TESTS += top_sched_change_bases
top_sched_change_bases_FILES := $(TOP_TB_FILES)
top_sched_change_bases_TOP   := tb_top
top_sched_change_bases_SEED  := 59
top_sched_change_bases_ARGS  := +test=sched_change_bases

TESTS += top_sched_change_cut
top_sched_change_cut_FILES := $(TOP_TB_FILES)
top_sched_change_cut_TOP   := tb_top
top_sched_change_cut_SEED  := 67
top_sched_change_cut_ARGS  := +test=sched_change_cut

# Verilator stops at the first $error by default, so the use case 1 runs raise its error limit to reach
# the summary of late and lost frames in the 16-port build; the simulator ignores the plusarg.
TESTS += top_uc1_guard16
top_uc1_guard16_FILES := $(TOP_TB_FILES_16)
top_uc1_guard16_TOP   := tb_top
top_uc1_guard16_SEED  := 60
top_uc1_guard16_ARGS  := +test=uc1_guard +timeout_us=6000 +verilator+error+limit+100000
top_uc1_guard16_TIMEOUT := 1800

TESTS += top_uc1_preempt16
top_uc1_preempt16_FILES := $(TOP_TB_FILES_16)
top_uc1_preempt16_TOP   := tb_top
top_uc1_preempt16_SEED  := 61
top_uc1_preempt16_ARGS  := +test=uc1_preempt +timeout_us=6000 +verilator+error+limit+100000
top_uc1_preempt16_TIMEOUT := 1800

TESTS += top_gate_guard
top_gate_guard_FILES := $(TOP_TB_FILES)
top_gate_guard_TOP   := tb_top
top_gate_guard_SEED  := 62
top_gate_guard_ARGS  := +test=gate_guard

TESTS += top_gate_flush
top_gate_flush_FILES := $(TOP_TB_FILES)
top_gate_flush_TOP   := tb_top
top_gate_flush_SEED  := 63
top_gate_flush_ARGS  := +test=gate_flush

TESTS += top_gate_mac_reset
top_gate_mac_reset_FILES := $(TOP_TB_FILES)
top_gate_mac_reset_TOP   := tb_top
top_gate_mac_reset_SEED  := 64
top_gate_mac_reset_ARGS  := +test=gate_mac_reset

TESTS += top_gate_preempt_toggle
top_gate_preempt_toggle_FILES := $(TOP_TB_FILES)
top_gate_preempt_toggle_TOP   := tb_top
top_gate_preempt_toggle_SEED  := 65
top_gate_preempt_toggle_ARGS  := +test=gate_preempt_toggle

TESTS += top_cbs
top_cbs_FILES := $(TOP_TB_FILES)
top_cbs_TOP   := tb_top
top_cbs_SEED  := 66
top_cbs_ARGS  := +test=cbs

TESTS += top_runt_storm
top_runt_storm_FILES := $(TOP_TB_FILES)
top_runt_storm_TOP   := tb_top
top_runt_storm_SEED  := 41
top_runt_storm_ARGS  := +test=runt_storm

TESTS += top_psfp_uc5
top_psfp_uc5_FILES := $(TOP_TB_FILES)
top_psfp_uc5_TOP   := tb_top
top_psfp_uc5_SEED  := 71
top_psfp_uc5_ARGS  := +test=psfp_uc5

TESTS += top_psfp_gate_edges
top_psfp_gate_edges_FILES := $(TOP_TB_FILES)
top_psfp_gate_edges_TOP   := tb_top
top_psfp_gate_edges_SEED  := 72
top_psfp_gate_edges_ARGS  := +test=psfp_gate_edges

TESTS_LONG += top_psfp_gate_edges16
top_psfp_gate_edges16_FILES := $(TOP_TB_FILES_16)
top_psfp_gate_edges16_TOP   := tb_top
top_psfp_gate_edges16_SEED  := 73
top_psfp_gate_edges16_ARGS  := +test=psfp_gate_edges +frames=20

TESTS += top_psfp_line_rate
top_psfp_line_rate_FILES := $(TOP_TB_FILES)
top_psfp_line_rate_TOP   := tb_top
top_psfp_line_rate_SEED  := 74
top_psfp_line_rate_ARGS  := +test=psfp_line_rate

TESTS_LONG += top_psfp_line_rate16
top_psfp_line_rate16_FILES := $(TOP_TB_FILES_16)
top_psfp_line_rate16_TOP   := tb_top
top_psfp_line_rate16_SEED  := 75
top_psfp_line_rate16_ARGS  := +test=psfp_line_rate +frames=100

TESTS += top_psfp_short_gate
top_psfp_short_gate_FILES := $(TOP_TB_FILES)
top_psfp_short_gate_TOP   := tb_top
top_psfp_short_gate_SEED  := 76
top_psfp_short_gate_ARGS  := +test=psfp_short_gate

TESTS += top_psfp_counters
top_psfp_counters_FILES := $(TOP_TB_FILES)
top_psfp_counters_TOP   := tb_top
top_psfp_counters_SEED  := 77
top_psfp_counters_ARGS  := +test=psfp_counters

TESTS += top_psfp_irq
top_psfp_irq_FILES := $(TOP_TB_FILES)
top_psfp_irq_TOP   := tb_top
top_psfp_irq_SEED  := 78
top_psfp_irq_ARGS  := +test=psfp_irq

TESTS += top_psfp_irq_learn
top_psfp_irq_learn_FILES := $(TOP_TB_FILES)
top_psfp_irq_learn_TOP   := tb_top
top_psfp_irq_learn_SEED  := 80
top_psfp_irq_learn_ARGS  := +test=psfp_irq_learn +frames=40

TESTS_LONG += top_psfp_irq_learn16
top_psfp_irq_learn16_FILES := $(TOP_TB_FILES_16)
top_psfp_irq_learn16_TOP   := tb_top
top_psfp_irq_learn16_SEED  := 79
top_psfp_irq_learn16_ARGS  := +test=psfp_irq_learn +frames=40

TESTS += top_gate_pfc
top_gate_pfc_FILES := $(TOP_TB_FILES)
top_gate_pfc_TOP   := tb_top
top_gate_pfc_SEED  := 81
top_gate_pfc_ARGS  := +test=gate_pfc

TESTS += top_counter_latency
top_counter_latency_FILES := $(TOP_TB_FILES)
top_counter_latency_TOP   := tb_top
top_counter_latency_SEED  := 82
top_counter_latency_ARGS  := +test=counter_latency +frames=100

TESTS_LONG += top_counter_latency16
top_counter_latency16_FILES := $(TOP_TB_FILES_16)
top_counter_latency16_TOP   := tb_top
top_counter_latency16_SEED  := 83
top_counter_latency16_ARGS  := +test=counter_latency +frames=100

TESTS += top_sgate_step
top_sgate_step_FILES := $(TOP_TB_FILES)
top_sgate_step_TOP   := tb_top
top_sgate_step_SEED  := 84
top_sgate_step_ARGS  := +test=sgate_step

TESTS += top_commit_step
top_commit_step_FILES := $(TOP_TB_FILES)
top_commit_step_TOP   := tb_top
top_commit_step_SEED  := 86
top_commit_step_ARGS  := +test=commit_step

TESTS += top_reset_first
top_reset_first_FILES := $(TOP_TB_FILES)
top_reset_first_TOP   := tb_top
top_reset_first_SEED  := 85
top_reset_first_ARGS  := +test=reset_first

TESTS += top_control_held
top_control_held_FILES := $(TOP_TB_FILES)
top_control_held_TOP   := tb_top
top_control_held_SEED  := 131
top_control_held_ARGS  := +test=control_held

TESTS += top_burst_open
top_burst_open_FILES := $(TOP_TB_FILES)
top_burst_open_TOP   := tb_top
top_burst_open_SEED  := 100
top_burst_open_ARGS  := +test=burst_open

TESTS += top_burst_open16
top_burst_open16_FILES := $(TOP_TB_FILES_16)
top_burst_open16_TOP   := tb_top
top_burst_open16_SEED  := 101
top_burst_open16_ARGS  := +test=burst_open

TESTS += top_collide_learn_insert
top_collide_learn_insert_FILES := $(TOP_TB_FILES)
top_collide_learn_insert_TOP   := tb_top
top_collide_learn_insert_SEED  := 102
top_collide_learn_insert_ARGS  := +test=collide_learn_insert

TESTS += top_collide_write_lookup
top_collide_write_lookup_FILES := $(TOP_TB_FILES)
top_collide_write_lookup_TOP   := tb_top
top_collide_write_lookup_SEED  := 103
top_collide_write_lookup_ARGS  := +test=collide_write_lookup

TESTS += top_collide_irq_clear
top_collide_irq_clear_FILES := $(TOP_TB_FILES)
top_collide_irq_clear_TOP   := tb_top
top_collide_irq_clear_SEED  := 104
top_collide_irq_clear_ARGS  := +test=collide_irq_clear

TESTS += top_collide_counter_clear
top_collide_counter_clear_FILES := $(TOP_TB_FILES)
top_collide_counter_clear_TOP   := tb_top
top_collide_counter_clear_SEED  := 105
top_collide_counter_clear_ARGS  := +test=collide_counter_clear

TESTS += top_collide_table_busy
top_collide_table_busy_FILES := $(TOP_TB_FILES)
top_collide_table_busy_TOP   := tb_top
top_collide_table_busy_SEED  := 106
top_collide_table_busy_ARGS  := +test=collide_table_busy

TESTS += top_collide_step_set
top_collide_step_set_FILES := $(TOP_TB_FILES)
top_collide_step_set_TOP   := tb_top
top_collide_step_set_SEED  := 107
top_collide_step_set_ARGS  := +test=collide_step_set

TESTS += top_collide_gcl_pending
top_collide_gcl_pending_FILES := $(TOP_TB_FILES)
top_collide_gcl_pending_TOP   := tb_top
top_collide_gcl_pending_SEED  := 108
top_collide_gcl_pending_ARGS  := +test=collide_gcl_pending

TESTS += top_collide_blocked
top_collide_blocked_FILES := $(TOP_TB_FILES)
top_collide_blocked_TOP   := tb_top
top_collide_blocked_SEED  := 109
top_collide_blocked_ARGS  := +test=collide_blocked
TESTS += top_commit_timeset
top_commit_timeset_FILES := $(TOP_TB_FILES)
top_commit_timeset_TOP   := tb_top
top_commit_timeset_SEED  := 121
top_commit_timeset_ARGS  := +test=commit_timeset

TESTS += top_meet_shadow
top_meet_shadow_FILES := $(TOP_TB_FILES)
top_meet_shadow_TOP   := tb_top
top_meet_shadow_SEED  := 141
top_meet_shadow_ARGS  := +test=meet_shadow

TESTS += top_meet_learn_delete
top_meet_learn_delete_FILES := $(TOP_TB_FILES)
top_meet_learn_delete_TOP   := tb_top
top_meet_learn_delete_SEED  := 142
top_meet_learn_delete_ARGS  := +test=meet_learn_delete

TESTS += top_meet_learn_write
top_meet_learn_write_FILES := $(TOP_TB_FILES)
top_meet_learn_write_TOP   := tb_top
top_meet_learn_write_SEED  := 143
top_meet_learn_write_ARGS  := +test=meet_learn_write

TESTS += top_meet_meter
top_meet_meter_FILES := $(TOP_TB_FILES)
top_meet_meter_TOP   := tb_top
top_meet_meter_SEED  := 144
top_meet_meter_ARGS  := +test=meet_meter

TESTS += top_meet_counter_clear
top_meet_counter_clear_FILES := $(TOP_TB_FILES)
top_meet_counter_clear_TOP   := tb_top
top_meet_counter_clear_SEED  := 145
top_meet_counter_clear_ARGS  := +test=meet_counter_clear

TESTS += top_meet_ts_pop
top_meet_ts_pop_FILES := $(TOP_TB_FILES)
top_meet_ts_pop_TOP   := tb_top
top_meet_ts_pop_SEED  := 146
top_meet_ts_pop_ARGS  := +test=meet_ts_pop

TESTS += top_meet_ts_full
top_meet_ts_full_FILES := $(TOP_TB_FILES)
top_meet_ts_full_TOP   := tb_top
top_meet_ts_full_SEED  := 147
top_meet_ts_full_ARGS  := +test=meet_ts_full

TESTS += top_meet_set_step
top_meet_set_step_FILES := $(TOP_TB_FILES)
top_meet_set_step_TOP   := tb_top
top_meet_set_step_SEED  := 148
top_meet_set_step_ARGS  := +test=meet_set_step

TESTS += top_meet_set_set
top_meet_set_set_FILES := $(TOP_TB_FILES)
top_meet_set_set_TOP   := tb_top
top_meet_set_set_SEED  := 149
top_meet_set_set_ARGS  := +test=meet_set_set

TESTS += top_meet_mac_cfg
top_meet_mac_cfg_FILES := $(TOP_TB_FILES)
top_meet_mac_cfg_TOP   := tb_top
top_meet_mac_cfg_SEED  := 150
top_meet_mac_cfg_ARGS  := +test=meet_mac_cfg

TESTS += top_meet_age_learn
top_meet_age_learn_FILES := $(TOP_TB_FILES)
top_meet_age_learn_TOP   := tb_top
top_meet_age_learn_SEED  := 151
top_meet_age_learn_ARGS  := +test=meet_age_learn

TESTS += top_meet_age_hit
top_meet_age_hit_FILES := $(TOP_TB_FILES)
top_meet_age_hit_TOP   := tb_top
top_meet_age_hit_SEED  := 152
top_meet_age_hit_ARGS  := +test=meet_age_hit

TESTS += top_meet2_cnt_sel
top_meet2_cnt_sel_FILES := $(TOP_TB_FILES)
top_meet2_cnt_sel_TOP   := tb_top
top_meet2_cnt_sel_SEED  := 161
top_meet2_cnt_sel_ARGS  := +test=meet2_cnt_sel

TESTS += top_meet2_incr
top_meet2_incr_FILES := $(TOP_TB_FILES)
top_meet2_incr_TOP   := tb_top
top_meet2_incr_SEED  := 162
top_meet2_incr_ARGS  := +test=meet2_incr

TESTS += top_meet2_commit_mask
top_meet2_commit_mask_FILES := $(TOP_TB_FILES)
top_meet2_commit_mask_TOP   := tb_top
top_meet2_commit_mask_SEED  := 163
top_meet2_commit_mask_ARGS  := +test=meet2_commit_mask

TESTS += top_meet2_mac_cfg_reset
top_meet2_mac_cfg_reset_FILES := $(TOP_TB_FILES)
top_meet2_mac_cfg_reset_TOP   := tb_top
top_meet2_mac_cfg_reset_SEED  := 164
top_meet2_mac_cfg_reset_ARGS  := +test=meet2_mac_cfg_reset

TESTS += top_meet2_age_write
top_meet2_age_write_FILES := $(TOP_TB_FILES)
top_meet2_age_write_TOP   := tb_top
top_meet2_age_write_SEED  := 165
top_meet2_age_write_ARGS  := +test=meet2_age_write

TESTS += top_meet2_age_delete
top_meet2_age_delete_FILES := $(TOP_TB_FILES)
top_meet2_age_delete_TOP   := tb_top
top_meet2_age_delete_SEED  := 166
top_meet2_age_delete_ARGS  := +test=meet2_age_delete

TESTS += top_meet2_age_period
top_meet2_age_period_FILES := $(TOP_TB_FILES)
top_meet2_age_period_TOP   := tb_top
top_meet2_age_period_SEED  := 167
top_meet2_age_period_ARGS  := +test=meet2_age_period +verilator+error+limit+100000

TESTS += top_meet2_class_limits
top_meet2_class_limits_FILES := $(TOP_TB_FILES)
top_meet2_class_limits_TOP   := tb_top
top_meet2_class_limits_SEED  := 168
top_meet2_class_limits_ARGS  := +test=meet2_class_limits

TESTS += top_meet2_max_len
top_meet2_max_len_FILES := $(TOP_TB_FILES)
top_meet2_max_len_TOP   := tb_top
top_meet2_max_len_SEED  := 169
top_meet2_max_len_ARGS  := +test=meet2_max_len

TESTS += top_meet2_default_vid
top_meet2_default_vid_FILES := $(TOP_TB_FILES)
top_meet2_default_vid_TOP   := tb_top
top_meet2_default_vid_SEED  := 170
top_meet2_default_vid_ARGS  := +test=meet2_default_vid

TESTS += top_meet3_pcp_map
top_meet3_pcp_map_FILES := $(TOP_TB_FILES)
top_meet3_pcp_map_TOP   := tb_top
top_meet3_pcp_map_SEED  := 171
top_meet3_pcp_map_ARGS  := +test=meet3_pcp_map

TESTS += top_meet3_class_descs
top_meet3_class_descs_FILES := $(TOP_TB_FILES)
top_meet3_class_descs_TOP   := tb_top
top_meet3_class_descs_SEED  := 172
top_meet3_class_descs_ARGS  := +test=meet3_class_descs

TESTS += top_meet3_ibuf_shared
top_meet3_ibuf_shared_FILES := $(TOP_TB_FILES)
top_meet3_ibuf_shared_TOP   := tb_top
top_meet3_ibuf_shared_SEED  := 173
top_meet3_ibuf_shared_ARGS  := +test=meet3_ibuf_shared

TESTS += top_meet3_pfc_levels
top_meet3_pfc_levels_FILES := $(TOP_TB_FILES)
top_meet3_pfc_levels_TOP   := tb_top
top_meet3_pfc_levels_SEED  := 174
top_meet3_pfc_levels_ARGS  := +test=meet3_pfc_levels

TESTS += top_meet3_set_words
top_meet3_set_words_FILES := $(TOP_TB_FILES)
top_meet3_set_words_TOP   := tb_top
top_meet3_set_words_SEED  := 175
top_meet3_set_words_ARGS  := +test=meet3_set_words

TESTS += top_meet3_mgmt_mask
top_meet3_mgmt_mask_FILES := $(TOP_TB_FILES)
top_meet3_mgmt_mask_TOP   := tb_top
top_meet3_mgmt_mask_SEED  := 176
top_meet3_mgmt_mask_ARGS  := +test=meet3_mgmt_mask

TESTS += top_meet3_mac_cfg_tx
top_meet3_mac_cfg_tx_FILES := $(TOP_TB_FILES)
top_meet3_mac_cfg_tx_TOP   := tb_top
top_meet3_mac_cfg_tx_SEED  := 177
top_meet3_mac_cfg_tx_ARGS  := +test=meet3_mac_cfg_tx

TESTS += top_flood15_lossless
top_flood15_lossless_FILES := $(TOP_TB_FILES_16)
top_flood15_lossless_TOP   := tb_top
top_flood15_lossless_SEED  := 91
top_flood15_lossless_ARGS  := +test=flood15_lossless +frames=100
top_flood15_lossless_TIMEOUT := 1800

TESTS += top_uc1_pfc_guard
top_uc1_pfc_guard_FILES := $(TOP_TB_FILES)
top_uc1_pfc_guard_TOP   := tb_top
top_uc1_pfc_guard_SEED  := 92
top_uc1_pfc_guard_ARGS  := +test=uc1_pfc_guard +frames=400 +verilator+error+limit+100000

TESTS += top_uc1_pfc_preempt
top_uc1_pfc_preempt_FILES := $(TOP_TB_FILES)
top_uc1_pfc_preempt_TOP   := tb_top
top_uc1_pfc_preempt_SEED  := 93
top_uc1_pfc_preempt_ARGS  := +test=uc1_pfc_preempt +frames=400

TESTS += top_step_full_resv_forward
top_step_full_resv_forward_FILES := $(TOP_TB_FILES)
top_step_full_resv_forward_TOP   := tb_top
top_step_full_resv_forward_SEED  := 161
top_step_full_resv_forward_ARGS  := +test=step_full_resv_forward

TESTS += top_step_full_resv_back
top_step_full_resv_back_FILES := $(TOP_TB_FILES)
top_step_full_resv_back_TOP   := tb_top
top_step_full_resv_back_SEED  := 162
top_step_full_resv_back_ARGS  := +test=step_full_resv_back

TESTS += top_step_full_gates_forward
top_step_full_gates_forward_FILES := $(TOP_TB_FILES)
top_step_full_gates_forward_TOP   := tb_top
top_step_full_gates_forward_SEED  := 163
top_step_full_gates_forward_ARGS  := +test=step_full_gates_forward

TESTS += top_step_full_gates_back
top_step_full_gates_back_FILES := $(TOP_TB_FILES)
top_step_full_gates_back_TOP   := tb_top
top_step_full_gates_back_SEED  := 164
top_step_full_gates_back_ARGS  := +test=step_full_gates_back

TESTS += top_review_age_flood16
top_review_age_flood16_FILES := $(TOP_TB_FILES_16)
top_review_age_flood16_TOP   := tb_top
top_review_age_flood16_SEED  := 181
top_review_age_flood16_ARGS  := +test=review_age_flood +verilator+error+limit+100000
top_review_age_flood16_TIMEOUT := 1800

TESTS += top_review_mac_reset_xoff
top_review_mac_reset_xoff_FILES := $(TOP_TB_FILES)
top_review_mac_reset_xoff_TOP   := tb_top
top_review_mac_reset_xoff_SEED  := 182
top_review_mac_reset_xoff_ARGS  := +test=review_mac_reset_xoff

TESTS += top_review_meter_writes
top_review_meter_writes_FILES := $(TOP_TB_FILES)
top_review_meter_writes_TOP   := tb_top
top_review_meter_writes_SEED  := 183
top_review_meter_writes_ARGS  := +test=review_meter_writes

TESTS += top_gate_fit
top_gate_fit_FILES := $(TOP_TB_FILES)
top_gate_fit_TOP   := tb_top
top_gate_fit_SEED  := 194
top_gate_fit_ARGS  := +test=gate_fit

TESTS += top_gate_fit_preempt
top_gate_fit_preempt_FILES := $(TOP_TB_FILES)
top_gate_fit_preempt_TOP   := tb_top
top_gate_fit_preempt_SEED  := 192
top_gate_fit_preempt_ARGS  := +test=gate_fit_preempt

TESTS += top_reset_rx_cut
top_reset_rx_cut_FILES := $(TOP_TB_FILES)
top_reset_rx_cut_TOP   := tb_top
top_reset_rx_cut_SEED  := 191
top_reset_rx_cut_ARGS  := +test=reset_rx_cut

TESTS += top_reset_tx_cut
top_reset_tx_cut_FILES := $(TOP_TB_FILES)
top_reset_tx_cut_TOP   := tb_top
top_reset_tx_cut_SEED  := 192
top_reset_tx_cut_ARGS  := +test=reset_tx_cut

TESTS += top_reset_ts_records
top_reset_ts_records_FILES := $(TOP_TB_FILES)
top_reset_ts_records_TOP   := tb_top
top_reset_ts_records_SEED  := 193
top_reset_ts_records_ARGS  := +test=reset_ts_records

TESTS += top_long_octets
top_long_octets_FILES := $(TOP_TB_FILES)
top_long_octets_TOP   := tb_top
top_long_octets_SEED  := 194
top_long_octets_ARGS  := +test=long_octets

TESTS += top_reset_rx_offer
top_reset_rx_offer_FILES := $(TOP_TB_FILES)
top_reset_rx_offer_TOP   := tb_top
top_reset_rx_offer_SEED  := 195
top_reset_rx_offer_ARGS  := +test=reset_rx_offer +verilator+error+limit+100000

TESTS += top_reset_tx_offer
top_reset_tx_offer_FILES := $(TOP_TB_FILES)
top_reset_tx_offer_TOP   := tb_top
top_reset_tx_offer_SEED  := 196
top_reset_tx_offer_ARGS  := +test=reset_tx_offer +verilator+error+limit+100000
