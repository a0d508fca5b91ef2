rtl/ibuf/alk_ibuf_rx.v
rtl/ibuf/alk_ibuf_free.v
rtl/ibuf/alk_ibuf_desc_pool.v
rtl/ibuf/alk_ibuf_voq.v
rtl/ibuf/alk_ibuf_tx.v
rtl/ibuf/alk_ibuf_admit.v
rtl/ibuf/alk_ibuf.v
