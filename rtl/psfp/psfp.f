+incdir+rtl/include
+incdir+rtl/psfp
rtl/psfp/alk_psfp_hash.v
rtl/psfp/alk_psfp_tbl.v
rtl/psfp/alk_psfp_meter.v
rtl/psfp/alk_psfp_head.v
rtl/psfp/alk_psfp_join.v
rtl/psfp/alk_psfp_tail.v
rtl/psfp/alk_psfp_gate_walk.v
rtl/psfp/alk_psfp_gate_look.v
rtl/psfp/alk_psfp_gate_commit.v
rtl/psfp/alk_psfp_gate_tbl.v
rtl/psfp/alk_psfp_gate_sum.v
rtl/psfp/alk_psfp_gate_step.v
rtl/psfp/alk_psfp_gate.v
rtl/psfp/alk_psfp.v
