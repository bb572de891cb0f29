[tasks]
bmc
drain
prove

[options]
bmc: mode bmc
bmc: depth 10
drain: mode bmc
drain: depth 10
prove: mode prove
prove: timeout 110

[engines]
bmc: abc bmc3
drain: abc bmc3
prove: abc pdr

[script]
bmc: read_slang -I . dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
drain: read_slang -I . -D ALWAYS_READY -D COUNT_MAX=1 dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
prove: read_slang -I . dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
prep -top tile_acc_formal
# The small per-buffer arrays go to flops, because the SMT back end takes
# state_reg[alloc_buffer] and state_reg[0] as one cell and reports a loop.
memory_map tile_acc_formal/c:*state_reg tile_acc_formal/c:*tag_reg tile_acc_formal/c:*tile_reg tile_acc_formal/c:*pass_reg tile_acc_formal/c:*count_reg

[files]
rtl/include/dwd_defs.vh
rtl/dwd_tile_acc.v
dv/formal/tile_acc/tile_acc_formal.sv
