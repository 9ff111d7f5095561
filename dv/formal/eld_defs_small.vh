// Shared definitions at small frame limits

`include "eld_defs_product.vh"

`undef ELD_MAX_ALLOCS_FRAME
`undef ELD_MAX_BURSTS_FRAME
`define ELD_MAX_ALLOCS_FRAME    8
`define ELD_MAX_BURSTS_FRAME    4
