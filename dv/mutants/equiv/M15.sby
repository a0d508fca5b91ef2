[options]
mode prove
timeout 600
depth 8

[engines]
smtbmc yices

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/time/alk_time_scale.v @COPY@ @ROOT@/dv/mutants/equiv/alk_time_scale_equiv.sv --top alk_time_scale_equiv
prep -top alk_time_scale_equiv
flatten
techmap t:$shiftx
setundef -undriven -zero
setundef -zero
setundef -init -zero
