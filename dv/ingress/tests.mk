INGRESS_TB_FILES := dv/ingress/tb_ingress.f

TESTS += ingress_parse
ingress_parse_FILES := $(INGRESS_TB_FILES)
ingress_parse_TOP   := tb_ingress
ingress_parse_SEED  := 1
ingress_parse_ARGS  := +test=parse +frames=250

TESTS += ingress_parse_seed2
ingress_parse_seed2_FILES := $(INGRESS_TB_FILES)
ingress_parse_seed2_TOP   := tb_ingress
ingress_parse_seed2_SEED  := 2
ingress_parse_seed2_ARGS  := +test=parse +frames=250

TESTS += ingress_line_rate
ingress_line_rate_FILES := $(INGRESS_TB_FILES)
ingress_line_rate_TOP   := tb_ingress
ingress_line_rate_SEED  := 3
ingress_line_rate_ARGS  := +test=line +frames=400

TESTS += ingress_learn_drop
ingress_learn_drop_FILES := $(INGRESS_TB_FILES)
ingress_learn_drop_TOP   := tb_ingress
ingress_learn_drop_SEED  := 4
ingress_learn_drop_ARGS  := +test=learn +frames=200

TESTS += ingress_stream
ingress_stream_FILES := $(INGRESS_TB_FILES)
ingress_stream_TOP   := tb_ingress
ingress_stream_SEED  := 5
ingress_stream_ARGS  := +test=stream +frames=200

TESTS += ingress_reset_mac
ingress_reset_mac_FILES := $(INGRESS_TB_FILES)
ingress_reset_mac_TOP   := tb_ingress
ingress_reset_mac_SEED  := 6
ingress_reset_mac_ARGS  := +test=reset +frames=300

TESTS += ingress_reset_core
ingress_reset_core_FILES := $(INGRESS_TB_FILES)
ingress_reset_core_TOP   := tb_ingress
ingress_reset_core_SEED  := 7
ingress_reset_core_ARGS  := +test=core_reset +frames=200

TESTS += ingress_random_init
ingress_random_init_FILES := $(INGRESS_TB_FILES)
ingress_random_init_TOP   := tb_ingress
ingress_random_init_SEED  := 8
ingress_random_init_ARGS  := +test=parse +frames=150
ingress_random_init_RANDOM_INIT := alk_port_rx alk_psfp

TESTS += ingress_runts
ingress_runts_FILES := $(INGRESS_TB_FILES)
ingress_runts_TOP   := tb_ingress
ingress_runts_SEED  := 9
ingress_runts_ARGS  := +test=runts +frames=600

TESTS += ingress_long
ingress_long_FILES := $(INGRESS_TB_FILES)
ingress_long_TOP   := tb_ingress
ingress_long_SEED  := 10
ingress_long_ARGS  := +test=long +frames=60

TESTS += port_rx_reset_cut
port_rx_reset_cut_FILES := dv/ingress/tb_port_rx_reset.f
port_rx_reset_cut_TOP   := tb_port_rx_reset
port_rx_reset_cut_SEED  := 1
port_rx_reset_cut_ARGS  :=

TESTS += port_rx_reset_offer
port_rx_reset_offer_FILES := dv/ingress/tb_port_rx_reset.f
port_rx_reset_offer_TOP   := tb_port_rx_reset
port_rx_reset_offer_SEED  := 2
port_rx_reset_offer_ARGS  := +test=offer
