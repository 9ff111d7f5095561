# Hint admission interlock at two ports and 8 allocations
#
# The DBA and the hint table are free inputs held to what they do: a pass
# starts the cycle after a tick, keeps its slot parity, reads only once no
# write of that parity is owed, and a clear opens only after a read of its
# parity and may stay open past the pass's end. The proof also takes every
# assertion of the bound checker, whose source rule becomes an assumption. It is
# unbounded: the harness adds lemmas on the write queue's count, pointers and
# entries and on the write register, so k-induction closes at depth 4. The cover runs to 24 steps.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D FORMAL eld_hint_formal.sv eld_hint_checker.sv eld_hint_admit.v eld_fifo_flops.v eld_reg_slice.v
prep -top eld_hint_formal
flatten
setundef -anyseq

[files]
../../rtl/include/eld_defs.vh
eld_hint_formal.sv
../checkers/eld_hint_checker.sv
../checkers/eld_hint_binds.svh
../../rtl/hint/eld_hint_admit.v
../../rtl/common/eld_fifo_flops.v
../../rtl/common/eld_reg_slice.v
