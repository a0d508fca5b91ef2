+incdir+rtl/include
rtl/psfp/alk_psfp_hash.v
rtl/psfp/alk_psfp_tbl.v
rtl/psfp/alk_psfp.v
