# Map builder layout at two ports
#
# The proof uses the product limits. The cover runs at 8 allocations and 4 bursts
# per frame, so that full frames and trimmed grants are reached in a few cycles.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 40

[engines]
smtbmc yices

[script]
read_slang --std 1800-2017 -D FORMAL eld_map_formal.sv eld_map_layout_checker.sv eld_map_builder.v
prep -top eld_map_formal
flatten
techmap t:$shiftx
setundef -anyseq

[files]
prove: ../../rtl/include/eld_defs.vh
cover: eld_defs.vh eld_defs_small.vh
cover: eld_defs_product.vh ../../rtl/include/eld_defs.vh
eld_map_formal.sv
../checkers/eld_map_layout_checker.sv
../../rtl/map/eld_map_builder.v
