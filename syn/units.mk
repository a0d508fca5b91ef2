# synthesis of single units as their own top, 16 ports and macro RAMs as in make synth

SYN_UNITS      := alk_sched alk_csr alk_time alk_psfp alk_tsel alk_port_tx
SYN_UNIT_PORTS := 16
SYN_UNIT_SDC   := syn/alk_unit.sdc

SYN_UNIT_LIST_alk_sched := rtl/sched/sched.f
SYN_UNIT_LIST_alk_csr   := rtl/csr/csr.f
SYN_UNIT_LIST_alk_time  := rtl/time/time.f
SYN_UNIT_LIST_alk_psfp  := rtl/psfp/psfp.f
SYN_UNIT_LIST_alk_tsel  := rtl/tsel/tsel.f
SYN_UNIT_LIST_alk_port_tx := rtl/port_tx/port_tx.f

# transmission selection and the transmit port are built once per port: no NUM_PORTS, one mac_clk,
# resets of their own, and ports in the MAC domain, the MAC reset among them, that the constraints time
# against mac_clk
SYN_UNIT_SINGLE := alk_tsel alk_port_tx

SYN_UNIT_RESETS_alk_psfp    := rst
SYN_UNIT_RESETS_alk_tsel    := rst_core port_rst_core port_rst_mac
SYN_UNIT_RESETS_alk_port_tx := port_rst_core port_rst_mac

SYN_UNIT_MAC_PORTS_alk_tsel    := port_rst_mac mac_sched_ns* mac_epoch* mac_step_pending mac_step_at* \
                                  mac_time_valid mac_pause_req* pfc_req* mac_cfg* launch* launch_len* flush* \
                                  flush_frames* chan_head_ready* chan_frame_done* chan_busy* chan_first_waiting* \
                                  tx_hold
SYN_UNIT_MAC_PORTS_alk_port_tx := port_rst_mac mac_reset_busy mac_time* launch* launch_len* flush flush[*] flush_frames* \
                                  chan_head_ready* chan_frame_done* chan_busy* chan_first_waiting* m_txe_* \
                                  m_txp_* m_txts_*

# the time base and the registers have one MAC domain per port, and each bus named here is sliced
# among them port-major
SYN_UNIT_MAC_PORTS_alk_time := port_rst_mac[*] mac_time[*] mac_time_valid[*] mac_sched_ns[*] mac_epoch[*] \
                               mac_step_pending[*] mac_step_at[*] s_txts_valid[*] s_txts_data[*]
SYN_UNIT_MAC_PORTS_alk_csr  := port_rst_mac[*] mac_cfg[*]

SYN_UNIT_CHECKS := $(foreach u,$(SYN_UNITS),synth-unit/$(u))

.PHONY: synth-units

synth-unit/%: SYN_TOP = $*
synth-unit/%: SYN_SDC = $(SYN_UNIT_SDC)
synth-unit/%: SYN_FILELISTS = rtl/lib/asap7_boxes.f rtl/lib/lib.f $(SYN_UNIT_LIST_$*)
synth-unit/%: SYN_NO_PORTS = $(filter $*,$(SYN_UNIT_SINGLE))
synth-unit/%: SYN_RESETS = $(or $(SYN_UNIT_RESETS_$*),rst_core mac_rst)
synth-unit/%: SYN_MAC_PORTS = $(SYN_UNIT_MAC_PORTS_$*)

# the run keeps its own report files, so it runs in a subshell of its own inside the check
synth-unit/%:
	@mkdir -p $(BUILD)/synth/$*
	@rm -f $(BUILD)/synth/$*/summary.txt $(BUILD)/synth/$*/paths.txt $(BUILD)/synth/$*/netlist.v
	$(call run_check,$@,($(call SYN_RUN,$(BUILD)/synth/$*,$(SYN_UNIT_PORTS))))

# the unit checks only record a failure, so every unit runs before the summary
synth-units: $(SYN_UNIT_CHECKS)
	@python3 syn/report.py $(foreach u,$(SYN_UNITS),$(BUILD)/synth/$(u)) || echo synth/report >> $(BUILD)/checks/failed
	$(end_checks)
