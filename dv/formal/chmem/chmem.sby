[tasks]
prove
landed
cover
cover_landed

[options]
prove: mode prove
prove: depth 2
landed: mode prove
landed: depth 3
cover: mode cover
cover: depth 9
cover_landed: mode cover
cover_landed: depth 10

[engines]
prove: smtbmc bitwuzla
landed: smtbmc bitwuzla
cover: smtbmc yices
cover_landed: smtbmc yices

[script]
prove: read_slang --single-unit -I . -D INDUCTION dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
landed: read_slang --single-unit -I . -D LANDED -D INDUCTION dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
cover: read_slang --single-unit -I . -D COVER -D COVER_LANE=5 proof_sizes.sv dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
cover_landed: read_slang --single-unit -I . -D COVER -D LANDED proof_sizes.sv dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
prep -top tracker_formal
# Out-of-range part selects leave undefined bits, which the AIGER writer
# refuses. We lower them here and make them free, which can only add traces.
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
rtl/include/dwd_defs.vh
rtl/include/dwd_build.vh
rtl/dwd_arrival_tracker.v
dv/formal/chmem/proof_sizes.sv
dv/formal/chmem/tracker_formal.sv
