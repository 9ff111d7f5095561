# Error record clearing with two event channels

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D FORMAL eld_err_formal.sv eld_err_clear_checker.sv eld_err_records.v eld_err_merge.v eld_err_record.v
prep -top eld_err_formal
flatten
setundef -anyseq

[files]
../../rtl/include/eld_defs.vh
eld_err_formal.sv
../checkers/eld_err_clear_checker.sv
../../rtl/err/eld_err_records.v
../../rtl/err/eld_err_merge.v
../../rtl/err/eld_err_record.v
