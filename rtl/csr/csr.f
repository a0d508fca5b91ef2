+incdir+rtl/csr
rtl/csr/alk_csr_cnt_ram.v
rtl/csr/alk_csr_cnt_walk.v
rtl/csr/alk_csr_counters.v
rtl/csr/alk_csr_tbl.v
rtl/csr/alk_csr_cfg.v
rtl/csr/alk_csr_sched.v
rtl/csr/alk_csr_axil.v
rtl/csr/alk_csr_regs.v
rtl/csr/alk_csr_time.v
rtl/csr/alk_csr.v
