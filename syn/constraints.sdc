# ============================================================================
# constraints.sdc : clocks, port delays and exceptions of dbk_top
# ============================================================================

# ----------------------------------------------------------------------------
# Budgets in ps
# ----------------------------------------------------------------------------
set core_period    2778
set apb_period     2778
set in_delay_max   556
set in_delay_min   50
set out_delay_max  556
set out_delay_min  20

# ----------------------------------------------------------------------------
# Clocks
# ----------------------------------------------------------------------------
create_clock -name clk_i -period $core_period [get_ports clk_i]

# The APB clock may run at any rate up to the core clock, so it is timed at
# the core period.
set has_apb [expr {[llength [get_ports -quiet pclk_i]] > 0}]
if {$has_apb} {
  create_clock -name pclk_i -period $apb_period [get_ports pclk_i]

  # Every signal between the domains passes a two-flop synchronizer or is a
  # request or response field held stable from its toggle until the toggle
  # has been synchronized on the other side.
  set_clock_groups -asynchronous -group [get_clocks clk_i] -group [get_clocks pclk_i]
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set clock_names  {clk_i pclk_i}
set reset_names  {rst_ni presetn_i}
set apb_names    {psel_i penable_i pwrite_i paddr_i pwdata_i pstrb_i pprot_i
                  prdata_o pready_o pslverr_o}

set reset_ports  {}
set apb_inputs   {}
set apb_outputs  {}
set core_inputs  {}
set core_outputs {}

foreach port [all_inputs] {
  regsub {\[.*} [get_full_name $port] {} name
  if {[lsearch -exact $clock_names $name] >= 0} {
    continue
  } elseif {[lsearch -exact $reset_names $name] >= 0} {
    lappend reset_ports $port
  } elseif {$has_apb && [lsearch -exact $apb_names $name] >= 0} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}

foreach port [all_outputs] {
  regsub {\[.*} [get_full_name $port] {} name
  if {$has_apb && [lsearch -exact $apb_names $name] >= 0} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# ----------------------------------------------------------------------------
# Port delays
# ----------------------------------------------------------------------------
if {[llength $core_inputs] > 0} {
  set_input_delay  -max $in_delay_max  -clock clk_i $core_inputs
  set_input_delay  -min $in_delay_min  -clock clk_i $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -max $out_delay_max -clock clk_i $core_outputs
  set_output_delay -min $out_delay_min -clock clk_i $core_outputs
}

if {[llength $apb_inputs] > 0} {
  set_input_delay  -max $in_delay_max  -clock pclk_i $apb_inputs
  set_input_delay  -min $in_delay_min  -clock pclk_i $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -max $out_delay_max -clock pclk_i $apb_outputs
  set_output_delay -min $out_delay_min -clock pclk_i $apb_outputs
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# Both resets assert asynchronously and are released only through the reset
# synchronizers inside the block, so the ports themselves carry no timed path.
if {[llength $reset_ports] > 0} {
  set_input_delay -max $in_delay_max -clock clk_i $reset_ports
  set_input_delay -min $in_delay_min -clock clk_i $reset_ports
  set_false_path  -from $reset_ports
}
