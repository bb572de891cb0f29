# Dwight-DAS timing constraints (ASAP7 libraries count in ps)

set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk]

# Port delays
# Logic outside the block may use up to 30% of the cycle and always takes at
# least 5%, so every port is checked for setup and hold with room for both.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay [expr {0.05 * $clock_period}]

proc port_delays {inputs outputs max_delay min_delay timing} {
  if {[llength $inputs] > 0} {
    set_input_delay -clock clk {*}$timing -max $max_delay $inputs
    set_input_delay -clock clk {*}$timing -min $min_delay $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk {*}$timing -max $max_delay $outputs
    set_output_delay -clock clk {*}$timing -min $min_delay $outputs
  }
}

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

if {[current_design] eq "dwd_top"} {
  port_delays $data_inputs $data_outputs $port_max_delay $port_min_delay {}
} else {
  # In the block, a unit's port meets a register of another unit on the
  # same clock tree, so a unit laid out alone counts its port delays from
  # the clock at one of its own flops. After the clock tree that arrival
  # holds the insertion delay, as the other register's would. Against the
  # ideal clock, every input paid for the whole insertion delay in hold
  # buffers. Ports wired straight to the block's pins keep the ideal clock,
  # as on the top.
  set block_pins {rst_n tx_fire irq s_apb_* s_axis_* m_axi_*}
  set block_inputs [get_ports -quiet $block_pins -filter "direction == input"]
  set block_outputs [get_ports -quiet $block_pins -filter "direction == output"]
  port_delays $block_inputs $block_outputs $port_max_delay $port_min_delay {}

  # Reference register, the first flop by name (macros are left out)
  set register_clocks {}
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_cells -of_objects $pin] is_memory]} {
      lappend register_clocks [list [get_full_name $pin] $pin]
    }
  }
  if {[llength $register_clocks] == 0} {
    error "dwd_top.sdc: [current_design] has no register to time its ports from"
  }
  set reference_pin [lindex [lsort -index 0 $register_clocks] 0 1]

  set unit_inputs [delete_from_list $data_inputs $block_inputs]
  set unit_outputs [delete_from_list $data_outputs $block_outputs]
  port_delays $unit_inputs $unit_outputs $port_max_delay $port_min_delay [list -reference_pin $reference_pin]
}
