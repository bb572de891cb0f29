checkers/dwd_perf_monitor.sv
checkers/dwd_planner_perf_monitor.sv
checkers/dwd_stepper_perf_monitor.sv
