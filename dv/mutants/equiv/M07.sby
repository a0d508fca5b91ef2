[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -I @ROOT@/rtl/include @ROOT@/rtl/psfp/alk_psfp_hash.v @ROOT@/rtl/psfp/alk_psfp_tbl.v @COPY@ @ROOT@/dv/mutants/equiv/alk_psfp_tbl_equiv.sv --top alk_psfp_tbl_equiv
prep -top alk_psfp_tbl_equiv
flatten
techmap t:$shiftx
setundef -undriven -zero
setundef -zero
setundef -init -zero
