# Asynchronous FIFO at depth 4 with two free-running clocks
#
# The proof is unbounded. Both clocks are free inputs, the flushes are tied low as
# in the product, and both sides are reset together once at the start. A later reset
# that keeps the FIFO's rule ends in the state that the first one reaches from any
# start, so it needs no run of its own. The synchronizers are plain flops, because a
# Gray pointer sampled while it changes can only resolve to its old or new value,
# and the free clocks already sample both. The harness adds lemmas on the pointers,
# synchronizer stages and storage, so k-induction closes within 4 steps. A broken
# FIFO then ends undecided in the induction step, and a larger depth gives a trace
# from reset. The cover runs to 60 steps.

[tasks]
prove
cover

[options]
multiclock on
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 60

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D FORMAL eld_async_fifo_formal.sv eld_async_fifo_order_checker.sv eld_async_fifo.v eld_sync_vector.v eld_sync_bit.v
prep -top eld_async_fifo_formal
flatten
setundef -anyseq

[files]
eld_async_fifo_formal.sv
../checkers/eld_async_fifo_order_checker.sv
../../rtl/common/eld_async_fifo.v
../../rtl/common/eld_sync_vector.v
../../rtl/common/eld_sync_bit.v
