[tasks]
rx_bmc rx
tx_bmc tx
rx_cover rx

[options]
multiclock on
timeout 900
rx_bmc: mode bmc
tx_bmc: mode bmc
rx_bmc: depth 70
tx_bmc: depth 70
rx_cover: mode cover
rx_cover: depth 80

[engines]
rx_bmc: abc bmc3
tx_bmc: abc bmc3
rx_cover: smtbmc boolector

[script]
rx: read_slang alk_sync_bit.v alk_sync_reset.v alk_port_reset.v alk_async_fifo.v alk_async_fifo_formal.sv --top alk_async_fifo_formal
tx: read_slang -G WR_IS_MAC=0 alk_sync_bit.v alk_sync_reset.v alk_port_reset.v alk_async_fifo.v alk_async_fifo_formal.sv --top alk_async_fifo_formal
prep -top alk_async_fifo_formal

[files]
rtl/lib/alk_sync_bit.v
rtl/lib/alk_sync_reset.v
rtl/lib/alk_port_reset.v
rtl/lib/alk_async_fifo.v
dv/formal/alk_async_fifo_formal.sv
