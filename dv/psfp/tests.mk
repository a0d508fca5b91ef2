PSFP_TB_FILES := dv/psfp/tb_psfp.f

TESTS += psfp_gate_change
psfp_gate_change_FILES := $(PSFP_TB_FILES)
psfp_gate_change_TOP   := tb_psfp
psfp_gate_change_SEED  := 31
psfp_gate_change_ARGS  := +test=gate_change

TESTS += psfp_short_cycle
psfp_short_cycle_FILES := $(PSFP_TB_FILES)
psfp_short_cycle_TOP   := tb_psfp
psfp_short_cycle_SEED  := 32
psfp_short_cycle_ARGS  := +test=short_cycle

TESTS += psfp_many_gates
psfp_many_gates_FILES := $(PSFP_TB_FILES)
psfp_many_gates_TOP   := tb_psfp
psfp_many_gates_SEED  := 33
psfp_many_gates_ARGS  := +test=many_gates

TESTS += psfp_octets
psfp_octets_FILES := $(PSFP_TB_FILES)
psfp_octets_TOP   := tb_psfp
psfp_octets_SEED  := 34
psfp_octets_ARGS  := +test=octets

TESTS += psfp_tables
psfp_tables_FILES := $(PSFP_TB_FILES)
psfp_tables_TOP   := tb_psfp
psfp_tables_SEED  := 35
psfp_tables_ARGS  := +test=tables

TESTS += psfp_meters
psfp_meters_FILES := $(PSFP_TB_FILES)
psfp_meters_TOP   := tb_psfp
psfp_meters_SEED  := 36
psfp_meters_ARGS  := +test=meters

TESTS += psfp_line_rate
psfp_line_rate_FILES := $(PSFP_TB_FILES)
psfp_line_rate_TOP   := tb_psfp
psfp_line_rate_SEED  := 37
psfp_line_rate_ARGS  := +test=line_rate +frames=300
psfp_line_rate_RANDOM_INIT := alk_psfp

TESTS += psfp_step
psfp_step_FILES := $(PSFP_TB_FILES)
psfp_step_TOP   := tb_psfp
psfp_step_SEED  := 38
psfp_step_ARGS  := +test=step

TESTS += psfp_step_long
psfp_step_long_FILES := $(PSFP_TB_FILES)
psfp_step_long_TOP   := tb_psfp
psfp_step_long_SEED  := 39
psfp_step_long_ARGS  := +test=step_long +calc_worst

TESTS += psfp_budget_wrap
psfp_budget_wrap_FILES := $(PSFP_TB_FILES)
psfp_budget_wrap_TOP   := tb_psfp
psfp_budget_wrap_SEED  := 40
psfp_budget_wrap_ARGS  := +test=budget_wrap

TESTS += psfp_step_change
psfp_step_change_FILES := $(PSFP_TB_FILES)
psfp_step_change_TOP   := tb_psfp
psfp_step_change_SEED  := 41
psfp_step_change_ARGS  := +test=step_change

TESTS += psfp_step_init
psfp_step_init_FILES := $(PSFP_TB_FILES)
psfp_step_init_TOP   := tb_psfp
psfp_step_init_SEED  := 42
psfp_step_init_ARGS  := +test=step_init

TESTS += psfp_step_deep
psfp_step_deep_FILES := $(PSFP_TB_FILES)
psfp_step_deep_TOP   := tb_psfp
psfp_step_deep_SEED  := 43
psfp_step_deep_ARGS  := +test=step_deep +calc_worst

TESTS += psfp_long
psfp_long_FILES := $(PSFP_TB_FILES)
psfp_long_TOP   := tb_psfp
psfp_long_SEED  := 44
psfp_long_ARGS  := +test=long
