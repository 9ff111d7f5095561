# Error record clearing with two event channels
#
# Every cover of the twelve records is reached by step 6. The cover traces are
# written by the simulator from each witness, which is cheaper than reading every
# wire back from the solver.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 8
cover: vcd_sim on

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
