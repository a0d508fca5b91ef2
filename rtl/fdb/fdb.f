+incdir+rtl/include
rtl/fdb/alk_fdb_hash.v
rtl/fdb/alk_fdb_activity.v
rtl/fdb/alk_fdb_keep.v
rtl/fdb/alk_fdb_decide.v
rtl/fdb/alk_fdb_bank.v
rtl/fdb/alk_fdb_access.v
rtl/fdb/alk_fdb_lookup.v
rtl/fdb/alk_fdb.v
