+incdir+rtl/csr
rtl/csr/alk_csr_counters.v
rtl/csr/alk_csr_tbl.v
rtl/csr/alk_csr_cfg.v
rtl/csr/alk_csr.v
