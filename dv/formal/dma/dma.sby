[tasks]
hold
hold_cover
hold_four

[options]
hold: mode prove
hold: depth 2
hold_cover: mode cover
hold_cover: depth 12
hold_four: mode prove
hold_four: depth 2

[engines]
hold: smtbmc bitwuzla
hold_cover: smtbmc bitwuzla
hold_four: smtbmc bitwuzla

[script]
hold: read_slang --single-unit -I . -D INDUCTION dwd_fifo.v dwd_dma_hazard.v dwd_dma_send.v send_formal.sv --top send_formal
hold_cover: read_slang --single-unit -I . -D COVER dwd_fifo.v dwd_dma_hazard.v dwd_dma_send.v send_formal.sv --top send_formal
hold_four: read_slang --single-unit -I . -D INDUCTION -G SLOTS=4 -G SLOT_W=2 dwd_fifo.v dwd_dma_hazard.v dwd_dma_send.v send_formal.sv --top send_formal
prep -top send_formal

[files]
rtl/include/dwd_dma_age.vh
rtl/dwd_fifo.v
rtl/dwd_dma_hazard.v
rtl/dwd_dma_send.v
dv/formal/dma/send_formal.sv
