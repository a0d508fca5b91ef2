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

TESTS += top_learn_storm16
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
