[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I rtl/include --blackboxed-module dwd_focus_mult \
  rtl/dwd_focus_mult.v rtl/dwd_planner_virtual.v m051_virtual_checker.sv --top dwd_planner_virtual
prep -top dwd_planner_virtual
cutpoint -blackbox

[files]
rtl/include/dwd_defs.vh ../../../rtl/include/dwd_defs.vh
rtl/dwd_focus_mult.v ../../../rtl/dwd_focus_mult.v
rtl/dwd_planner_virtual.v ../../../rtl/dwd_planner_virtual.v
m051_virtual_checker.sv
