rtl/port_tx/alk_port_tx_chan.v
rtl/port_tx/alk_port_tx_parse.v
rtl/port_tx/alk_port_tx.v
