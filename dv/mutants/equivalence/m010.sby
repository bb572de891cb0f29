[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I rtl/include --blackboxed-module dwd_ingest_trim --blackboxed-module dwd_ingest_pack \
  rtl/dwd_ram_1r1w.v rtl/dwd_ingest_trim.v rtl/dwd_ingest_pack.v rtl/dwd_ingest.v m010_ingest_checker.sv --top dwd_ingest
prep -top dwd_ingest
cutpoint -blackbox

[files]
rtl/include/dwd_defs.vh ../../../rtl/include/dwd_defs.vh
rtl/include/dwd_build.vh ../../../rtl/include/dwd_build.vh
rtl/dwd_ram_1r1w.v ../../../rtl/dwd_ram_1r1w.v
rtl/dwd_ingest_trim.v ../../../rtl/dwd_ingest_trim.v
rtl/dwd_ingest_pack.v ../../../rtl/dwd_ingest_pack.v
rtl/dwd_ingest.v ../../../rtl/dwd_ingest.v
m010_ingest_checker.sv
