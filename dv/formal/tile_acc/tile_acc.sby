[tasks]
prove
drain
cover
forward
forward_cover

[options]
prove: mode prove
prove: depth 2
drain: mode prove
drain: depth 3
cover: mode cover
cover: depth 10
forward: mode prove
forward: depth 2
forward_cover: mode cover
forward_cover: depth 6

[engines]
prove: smtbmc yices
drain: smtbmc yices
cover: smtbmc yices
forward: smtbmc yices
forward_cover: smtbmc yices

[script]
prove: read_slang --single-unit -I . dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
drain: read_slang --single-unit -I . -D ALWAYS_READY -D COUNT_MAX=1 dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
cover: read_slang --single-unit -I . -D COVER proof_sizes.sv dwd_tile_acc.v tile_acc_formal.sv --top tile_acc_formal
forward: read_slang --single-unit -I . dwd_tile_acc.v forward_formal.sv --top forward_formal
forward_cover: read_slang --single-unit -I . -D COVER dwd_tile_acc.v forward_formal.sv --top forward_formal
prove: prep -top tile_acc_formal
drain: prep -top tile_acc_formal
cover: prep -top tile_acc_formal
forward: prep -top forward_formal
forward_cover: prep -top forward_formal
# The small per-buffer arrays go to flops, because the SMT back end takes
# state_reg[alloc_buffer] and state_reg[0] as one cell and reports a loop.
prove: memory_map tile_acc_formal/c:*state_reg tile_acc_formal/c:*tag_reg tile_acc_formal/c:*tile_reg tile_acc_formal/c:*pass_reg tile_acc_formal/c:*count_reg
drain: memory_map tile_acc_formal/c:*state_reg tile_acc_formal/c:*tag_reg tile_acc_formal/c:*tile_reg tile_acc_formal/c:*pass_reg tile_acc_formal/c:*count_reg
cover: memory_map tile_acc_formal/c:*state_reg tile_acc_formal/c:*tag_reg tile_acc_formal/c:*tile_reg tile_acc_formal/c:*pass_reg tile_acc_formal/c:*count_reg
forward: memory_map forward_formal/c:*state_reg forward_formal/c:*tag_reg forward_formal/c:*tile_reg forward_formal/c:*pass_reg forward_formal/c:*count_reg
forward_cover: memory_map forward_formal/c:*state_reg forward_formal/c:*tag_reg forward_formal/c:*tile_reg forward_formal/c:*pass_reg forward_formal/c:*count_reg

[files]
rtl/include/dwd_defs.vh
rtl/dwd_tile_acc.v
dv/formal/tile_acc/proof_sizes.sv
dv/formal/tile_acc/tile_acc_formal.sv
dv/formal/tile_acc/forward_formal.sv
