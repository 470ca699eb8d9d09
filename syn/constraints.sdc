# ============================================================================
# constraints.sdc : clocks, port delays and exceptions of dbk_top
# ============================================================================

# ----------------------------------------------------------------------------
# Budgets in ps
# ----------------------------------------------------------------------------
# The output minimum is the negative of the input minimum, so a block must
# change its outputs no earlier than 50 ps after the clock, which is what
# every receiving block assumes of its inputs.
set core_period    2778
set apb_period     2778
set in_delay_max   556
set in_delay_min   50
set out_delay_max  556
set out_delay_min  [expr {-$in_delay_min}]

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
  # has been synchronized on the other side. The bridge takes a field at least
  # three destination cycles after its toggle, so one core period, clock
  # latency excluded, bounds every crossing path with room to spare. Hold
  # between the unrelated clocks is not timed.
  foreach {from to} {pclk_i clk_i clk_i pclk_i} {
    set_max_delay -ignore_clock_latency -from [get_clocks $from] \
        -to [get_clocks $to] $core_period
    set_false_path -hold -from [get_clocks $from] -to [get_clocks $to]
  }
}

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
set clock_names  {clk_i pclk_i}
set reset_names  {presetn_i core_rst_async_ni}

# Only dbk_top takes the chip reset on rst_ni and holds the core reset
# synchronizer. Every unit takes rst_ni from that synchronizer, so there it is
# a synchronous input and is timed like the data inputs.
if {[current_design] eq "dbk_top"} {
  lappend reset_names rst_ni
}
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
# The registers beyond each port are clocked through a tree like the one
# inside the block, so port delays are taken from the clock at one of the
# block's own registers. With ideal clocks that is the clock edge at the port.
# With propagated clocks the insertion delay then appears at both ends of a
# port path, as it does in the chip, and inputs do not fail hold by it.
proc port_delays {direction ports clock max min} {
  if {[llength $ports] == 0} {
    return
  }
  set reference [lindex [all_registers -edge_triggered -clock $clock -clock_pins] 0]
  set options [list -clock $clock]
  if {$reference ne ""} {
    lappend options -reference_pin $reference
  }
  set_${direction}_delay -max $max {*}$options $ports
  set_${direction}_delay -min $min {*}$options $ports
}

port_delays input  $core_inputs  clk_i $in_delay_max  $in_delay_min
port_delays output $core_outputs clk_i $out_delay_max $out_delay_min

if {$has_apb} {
  port_delays input  $apb_inputs  pclk_i $in_delay_max  $in_delay_min
  port_delays output $apb_outputs pclk_i $out_delay_max $out_delay_min
}

# ----------------------------------------------------------------------------
# Exceptions
# ----------------------------------------------------------------------------
# The asynchronous resets are released only through the reset synchronizers
# inside the block, so the ports themselves carry no timed path.
if {[llength $reset_ports] > 0} {
  set_input_delay -max $in_delay_max -clock clk_i $reset_ports
  set_input_delay -min $in_delay_min -clock clk_i $reset_ports
  set_false_path  -from $reset_ports
}
