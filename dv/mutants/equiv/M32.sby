[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/fdb/alk_fdb_hash.v @ROOT@/rtl/fdb/alk_fdb_access.v @COPY@ @ROOT@/dv/mutants/equiv/alk_fdb_access_equiv.sv --top alk_fdb_access_equiv
prep -top alk_fdb_access_equiv
flatten
techmap t:$shiftx
setundef -undriven -zero
setundef -zero
setundef -init -zero
