[options]
mode prove
depth 4

[engines]
abc pdr

[script]
read_slang -I rtl/include rtl/dwd_ram_1r1w.v rtl/dwd_seq_fetch.v m004_fetch_checker.sv --top dwd_seq_fetch
prep -top dwd_seq_fetch

[files]
rtl/include/dwd_defs.vh ../../../rtl/include/dwd_defs.vh
rtl/include/dwd_build.vh ../../../rtl/include/dwd_build.vh
rtl/dwd_ram_1r1w.v ../../../rtl/dwd_ram_1r1w.v
rtl/dwd_seq_fetch.v ../../../rtl/dwd_seq_fetch.v
m004_fetch_checker.sv
