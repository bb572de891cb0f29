-I../../../rtl/include
../../../rtl/dwd_ram_sp.v
../../../rtl/dwd_ram_1r1w.v
../../../rtl/dwd_ingest.v
../../../rtl/dwd_arrival_tracker.v
../../../rtl/dwd_chmem_bank.v
../../../rtl/dwd_chmem.v
../../checkers/dwd_ingest_checker.sv
../../checkers/dwd_chmem_checker.sv
tb_chmem.sv
