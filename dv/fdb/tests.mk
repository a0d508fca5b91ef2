FDB_TB_FILES := dv/fdb/tb_fdb.f

TESTS += fdb_forward
fdb_forward_FILES := $(FDB_TB_FILES)
fdb_forward_TOP   := tb_fdb
fdb_forward_SEED  := 21
fdb_forward_ARGS  := +test=forward
fdb_forward_RANDOM_INIT := alk_fdb

TESTS += fdb_learn
fdb_learn_FILES := $(FDB_TB_FILES)
fdb_learn_TOP   := tb_fdb
fdb_learn_SEED  := 22
fdb_learn_ARGS  := +test=learn

TESTS += fdb_age
fdb_age_FILES := $(FDB_TB_FILES)
fdb_age_TOP   := tb_fdb
fdb_age_SEED  := 23
fdb_age_ARGS  := +test=age

TESTS += fdb_csr
fdb_csr_FILES := $(FDB_TB_FILES)
fdb_csr_TOP   := tb_fdb
fdb_csr_SEED  := 24
fdb_csr_ARGS  := +test=csr
fdb_csr_RANDOM_INIT := alk_fdb

TESTS += fdb_race
fdb_race_FILES := $(FDB_TB_FILES)
fdb_race_TOP   := tb_fdb
fdb_race_SEED  := 25
fdb_race_ARGS  := +test=race

TESTS += fdb_storm
fdb_storm_FILES := $(FDB_TB_FILES)
fdb_storm_TOP   := tb_fdb
fdb_storm_SEED  := 26
fdb_storm_ARGS  := +test=storm
fdb_storm_RANDOM_INIT := alk_fdb

TESTS += fdb_balanced
fdb_balanced_FILES := $(FDB_TB_FILES)
fdb_balanced_TOP   := tb_fdb
fdb_balanced_SEED  := 27
fdb_balanced_ARGS  := +test=balanced

TESTS += fdb_rate
fdb_rate_FILES := $(FDB_TB_FILES)
fdb_rate_TOP   := tb_fdb
fdb_rate_SEED  := 28
fdb_rate_ARGS  := +test=rate

TESTS += fdb_reset
fdb_reset_FILES := $(FDB_TB_FILES)
fdb_reset_TOP   := tb_fdb
fdb_reset_SEED  := 29
fdb_reset_ARGS  := +test=reset

TESTS += fdb_learn_known
fdb_learn_known_FILES := $(FDB_TB_FILES)
fdb_learn_known_TOP   := tb_fdb
fdb_learn_known_SEED  := 30
fdb_learn_known_ARGS  := +test=learn_known

TESTS += fdb_age_held
fdb_age_held_FILES := $(FDB_TB_FILES)
fdb_age_held_TOP   := tb_fdb
fdb_age_held_SEED  := 31
fdb_age_held_ARGS  := +test=age_held
