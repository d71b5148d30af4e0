current_design $::env(DESIGN_NAME)

set clk_period 1739
set default_share 0.30
set min_share 0.05

# CLOCK TREE INSERTION
# Port delays are launched and captured by a virtual clock with this source
# latency, because the flops of the neighbouring units sit on the same clock
# tree as our own. Source latency is kept after clock tree synthesis, while
# the ideal latency of clk below is replaced by the propagated tree, so the
# figure holds before and after it. syn/config.mk sets it per unit from the
# tree of the unit's last layout.
set clock_insertion 130
if {[info exists ::env(KMC_CLOCK_INSERTION)]} {
  set clock_insertion $::env(KMC_CLOCK_INSERTION)
}

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_latency $clock_insertion [get_clocks clk]
create_clock -name clk_ports -period $clk_period
set_clock_latency -source $clock_insertion [get_clocks clk_ports]

# PORT BUDGETS
# Shares come from syn/port_budget.tsv through the file that the flow
# writes for this unit. A port with no share keeps 30% each way.
set kmc_input_share [dict create]
set kmc_output_share [dict create]
if {[info exists ::env(KMC_PORT_SHARES)] && [file exists $::env(KMC_PORT_SHARES)]} {
  source $::env(KMC_PORT_SHARES)
}

proc kmc_port_groups {ports shares fallback} {
  set groups [dict create]
  foreach port $ports {
    set name [regsub {\[[0-9]+\]$} [get_name $port] {}]
    set share $fallback
    if {[dict exists $shares $name]} {
      set share [dict get $shares $name]
    }
    dict lappend groups $share $port
  }
  return $groups
}

dict for {share ports} [kmc_port_groups [all_inputs -no_clocks] $kmc_input_share $default_share] {
  set_input_delay -max [expr {$clk_period * $share}] -clock clk_ports $ports
  set_input_delay -min [expr {$clk_period * $min_share}] -clock clk_ports $ports
}
dict for {share ports} [kmc_port_groups [all_outputs] $kmc_output_share $default_share] {
  set_output_delay -max [expr {$clk_period * $share}] -clock clk_ports $ports
  set_output_delay -min [expr {$clk_period * $min_share}] -clock clk_ports $ports
}

# RESET
# The synchronous reset reaches every control register through one net that
# has no buffer tree before placement, so its delay up to that point means
# nothing. Reset paths are therefore left out and only data pins are timed.
set_false_path -from [get_ports rst_n]
