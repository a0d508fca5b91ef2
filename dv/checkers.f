dv/checkers/alk_csr_chk.sv
dv/checkers/alk_fdb_chk.sv
dv/checkers/alk_ibuf_chk.sv
dv/checkers/alk_lib_chk.sv
dv/checkers/alk_obuf_chk.sv
dv/checkers/alk_port_rx_chk.sv
dv/checkers/alk_port_tx_chk.sv
dv/checkers/alk_psfp_chk.sv
dv/checkers/alk_resv_map_chk.sv
dv/checkers/alk_sched_chk.sv
dv/checkers/alk_sched_walk_chk.sv
dv/checkers/alk_time_chk.sv
dv/checkers/alk_tsel_chk.sv
dv/checkers/alk_xbar_chk.sv
dv/formal/alk_lib_props.sv
dv/formal/alk_sched_props.sv
dv/formal/alk_obuf_props.sv
dv/checkers/alk_tsel_walker_chk.sv
dv/formal/alk_tsel_gate_props.sv
dv/formal/alk_ibuf_voq_props.sv
