[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/lib/alk_ram_1r1w.v @ROOT@/rtl/lib/alk_rr_arb.v @ROOT@/rtl/obuf/alk_obuf_space.v @ROOT@/rtl/obuf/alk_obuf_queue.v @COPY@ @ROOT@/dv/mutants/equiv/alk_obuf_queue_equiv.sv --top alk_obuf_queue_equiv
prep -top alk_obuf_queue_equiv
flatten
memory_map
techmap t:$shiftx
setundef -undriven -zero
setundef -zero
setundef -init -zero
