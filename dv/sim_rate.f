checkers/dwd_perf_monitor.sv
