rtl/obuf/alk_obuf_space.v
rtl/obuf/alk_obuf_reasm.v
rtl/obuf/alk_obuf_queue.v
rtl/obuf/alk_obuf_egress.v
rtl/obuf/alk_obuf.v
