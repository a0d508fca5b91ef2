# layout of the 4-port build unit by unit, smallest first; each unit is synthesized as its own top

PNR_PORTS  := 4
PNR_UNITS  ?= $(PNR_ALL_UNITS)
PNR_SDC    := syn/alk_unit.sdc
PNR_CONFIG := syn/layout.mk
PNR_CORES  ?= 3

SYN_UNIT_LIST_alk_port_rx := rtl/port_rx/port_rx.f
SYN_UNIT_LIST_alk_fdb     := rtl/fdb/fdb.f
SYN_UNIT_LIST_alk_ibuf    := rtl/ibuf/ibuf.f
SYN_UNIT_LIST_alk_xbar    := rtl/xbar/xbar.f
SYN_UNIT_LIST_alk_obuf    := rtl/obuf/obuf.f
# the port reset is part of the library list that every unit reads
SYN_UNIT_LIST_alk_port_reset :=

# units built once per port have no NUM_PORTS
PNR_SINGLE := alk_tsel alk_port_tx alk_port_rx alk_port_reset

PNR_RESETS_alk_xbar    := rst
PNR_RESETS_alk_fdb     := rst
PNR_RESETS_alk_sched   := rst
PNR_RESETS_alk_obuf    := rst port_rst
PNR_RESETS_alk_ibuf    := rst port_rst_mac
PNR_RESETS_alk_port_rx := rst_core port_rst_core port_rst_mac
PNR_RESETS_alk_psfp    := rst
PNR_RESETS_alk_tsel    := rst_core port_rst_core port_rst_mac
PNR_RESETS_alk_port_tx := port_rst_core port_rst_mac
PNR_RESETS_alk_time    := rst_core port_rst_core port_rst_mac
PNR_RESETS_alk_csr     := rst_core port_rst_core port_rst_mac
PNR_RESETS_alk_port_reset := rst_core mac_rst

# ports of the MAC domains of a unit, timed against mac_clk or, on a unit with a mac_clk bus, against the
# MAC clock of their slice; the MAC reset belongs to them as well
PNR_MAC_PORTS_alk_port_rx := port_rst_mac mac_reset_busy mac_time* mac_time_valid mac_sched_ns* mac_epoch* s_rx_*
PNR_MAC_PORTS_alk_ibuf    := port_rst_mac pause_req*
PNR_MAC_PORTS_alk_tsel    := $(SYN_UNIT_MAC_PORTS_alk_tsel)
PNR_MAC_PORTS_alk_port_tx := $(SYN_UNIT_MAC_PORTS_alk_port_tx)
PNR_MAC_PORTS_alk_port_reset := mac_rst port_rst_mac
PNR_MAC_PORTS_alk_time    := $(SYN_UNIT_MAC_PORTS_alk_time)
PNR_MAC_PORTS_alk_csr     := $(SYN_UNIT_MAC_PORTS_alk_csr)

# clock inputs of each unit, for the equivalence check and the summary
PNR_CLOCKS_alk_xbar    := clk
PNR_CLOCKS_alk_fdb     := clk
PNR_CLOCKS_alk_sched   := clk
PNR_CLOCKS_alk_obuf    := clk
PNR_CLOCKS_alk_psfp    := clk
PNR_CLOCKS_alk_ibuf    := clk mac_clk
PNR_CLOCKS_alk_port_rx := clk_core mac_clk
PNR_CLOCKS_alk_tsel    := clk_core mac_clk
PNR_CLOCKS_alk_port_tx := clk_core mac_clk
PNR_CLOCKS_alk_time    := clk_core $(foreach p,0 1 2 3,mac_clk[$(p)])
PNR_CLOCKS_alk_csr     := clk_core $(foreach p,0 1 2 3,mac_clk[$(p)])
PNR_CLOCKS_alk_port_reset := clk_core mac_clk

# every unit of the build, which make pnr must lay out, and the clock periods in ps that each layout is
# checked against
PNR_ALL_UNITS   := alk_port_reset alk_xbar alk_port_tx alk_port_rx alk_obuf alk_ibuf alk_tsel alk_fdb \
                   alk_sched alk_csr alk_time alk_psfp
PNR_CORE_PERIOD := 1875
PNR_MAC_PERIOD  := 6400
