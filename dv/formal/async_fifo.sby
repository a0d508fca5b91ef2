[tasks]
rx_prove rx
tx_prove tx
rx_cover rx

[options]
multiclock on
timeout 1800
rx_prove: mode prove
tx_prove: mode prove
rx_cover: mode cover
rx_cover: depth 80

[engines]
rx_prove: abc pdr
tx_prove: abc pdr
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
