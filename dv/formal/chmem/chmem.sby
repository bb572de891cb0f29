[tasks]
bmc
rest
prove
landed

[options]
bmc: mode bmc
bmc: depth 11
rest: mode bmc
rest: depth 9
prove: mode prove
prove: timeout 110
landed: mode bmc
landed: depth 9

[engines]
bmc: abc bmc3
rest: abc bmc3
prove: abc pdr
landed: abc bmc3

[script]
bmc: read_slang -I . dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
rest: read_slang -I . -D NO_BEGIN_COLLISION dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
prove: read_slang -I . dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
landed: read_slang -I . -D LANDED dwd_arrival_tracker.v tracker_formal.sv --top tracker_formal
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
dv/formal/chmem/tracker_formal.sv
