// Proof sizes of the channel memory, read ahead of the tracker
`include "dwd_defs.vh"

// A ring of four words per group, so an overwrite is reached within the
// proof depth. The tracker compares against the ring size only, so every
// decision keeps its logic.
`undef DWD_RING_WORDS
`define DWD_RING_WORDS 4
