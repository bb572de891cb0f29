// Proof sizes of the tile accumulator, read ahead of it
`include "dwd_defs.vh"

// Sums of four bits. Forwarding, buffer states and the drain order do not
// depend on the sum width, and the narrow entries keep the memory small.
`undef DWD_SUM_W
`define DWD_SUM_W 4
