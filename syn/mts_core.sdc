# Clocks and port timing of the mts switch, times in ps as in the ASAP7 cell libraries

set core_period 1876
set gmii_period 8000
set xgmii_period 6400
set max_ports 8

# Variant
# The tops name their line pins after the MAC (xgmii_* or gmii_*). The port
# side has 64-bit phy_* pins in both variants, so there we look for the XGMII
# MACs that its XGMII parameter generates (gen_xgmii_rx, gen_xgmii_tx).
set payload [expr {[llength [get_ports -quiet xgmii_*]] > 0 ||
  [llength [get_cells -quiet -hierarchical *gen_xgmii_*]] > 0}]

# A renamed MAC block would give the payload port side the GMII period, so we
# stop when the phy_* pins lead to neither MAC.
if {[llength [get_ports -quiet phy_*]] > 0 && !$payload &&
    [llength [get_cells -quiet -hierarchical *gen_gmii_*]] == 0} {
  error "no GMII or XGMII MAC found behind the phy_* pins"
}
set port_period [expr {$payload ? $xgmii_period : $gmii_period}]

# Core clock
create_clock -name clk -period $core_period [get_ports clk]
set clock_periods [dict create clk $core_period]

# Port clocks
# Each port clock is its own domain. A unit synthesized alone may have one
# scalar rx_clk or tx_clk instead of the port arrays.
foreach direction {rx tx} {
  for {set port 0} {$port < $max_ports} {incr port} {
    set pin [get_ports -quiet "${direction}_clk\[$port\]"]
    if {[llength $pin] > 0} {
      create_clock -name ${direction}_clk_$port -period $port_period $pin
      dict set clock_periods ${direction}_clk_$port $port_period
    }
  }
  set pin [get_ports -quiet ${direction}_clk]
  if {[llength $pin] > 0 && [llength [get_clocks -quiet ${direction}_clk_*]] == 0} {
    create_clock -name ${direction}_clk -period $port_period $pin
    dict set clock_periods ${direction}_clk $port_period
  }
}

# Crossings
# The clocks are asynchronous, and every path from one clock to another starts
# at a FIFO storage word, a gray pointer, a link flag, an event toggle or a
# held payload register and ends at its first flop in the other domain. We
# bound each such path by the shorter of the two periods, without clock
# latency. The bits of a gray pointer then differ by less than one cycle of
# either side, so the other side reads the old or the new pointer. A pointer
# cleared by a reset also arrives at least one destination cycle after its
# link flag, as the CDC FIFO requires. Hold and removal between the clocks are
# not timed, because a synchronizer takes an arrival at any time.
dict for {launch launch_period} $clock_periods {
  dict for {capture capture_period} $clock_periods {
    if {$launch eq $capture} {
      continue
    }
    set bound [expr {min($launch_period, $capture_period)}]
    set_max_delay -ignore_clock_latency $bound -from [get_clocks $launch] -to [get_clocks $capture]
    set_false_path -hold -from [get_clocks $launch] -to [get_clocks $capture]
  }
}

# A CDC FIFO word is read only after the pointer that announces it has passed
# its synchronizer, so the word needs to reach a port clock's flops within one
# destination period. Into clk the shorter period is already the destination
# period. Only the CDC FIFO has registers named storage.
set fifo_storage [get_cells -quiet -hierarchical *.storage*]
if {[llength $fifo_storage] > 0} {
  dict for {capture capture_period} $clock_periods {
    if {$capture ne "clk"} {
      set_max_delay -ignore_clock_latency $capture_period -from $fifo_storage \
        -to [get_clocks $capture]
    }
  }
}

# Port data
# GMII receive data is valid 2 ns before and 0 ns after the rx_clk edge, and
# the PHY needs 2 ns setup and 0 ns hold on transmit (IEEE 802.3, clause 35).
# The XGMII ports connect on chip, so they take 40% of the period each side.
if {$payload} {
  set receive_max [expr {0.4 * $xgmii_period}]
  set receive_min [expr {0.05 * $xgmii_period}]
  set transmit_max [expr {0.4 * $xgmii_period}]
  set transmit_min 0
  set receive_ports {xgmii_rxd xgmii_rxc phy_rxd phy_rxc rx_rst_n}
  set transmit_ports {xgmii_txd xgmii_txc phy_txd phy_txc tx_rst_n}
} else {
  set receive_max [expr {$gmii_period - 2000}]
  set receive_min 0
  set transmit_max 2000
  set transmit_min 0
  set receive_ports {gmii_rxd gmii_rx_dv gmii_rx_er phy_rxd phy_rxc rx_rst_n}
  set transmit_ports {gmii_txd gmii_tx_en gmii_tx_er phy_txd phy_txc tx_rst_n}
}

# Bits of one port
# The tops declare per-port buses as packed arrays, so a netlist holds them
# flattened with port 0 in the low bits. An unpacked array would put port 0
# in the high bits and bind its pins to the wrong port clock.
proc port_pins {base port ports} {
  set selected {}
  set flat {}
  foreach pin [get_ports -quiet "${base}*"] {
    set name [get_property $pin name]
    if {$name eq $base} {
      lappend selected $pin
    } elseif {[regexp {^(\w+)\[([0-9]+)\]\[[0-9]+\]$} $name -> stem index]} {
      if {$stem eq $base && $index == $port} {
        lappend selected $pin
      }
    } elseif {[regexp {^(\w+)\[([0-9]+)\]$} $name -> stem index] && $stem eq $base} {
      lappend flat [list $pin $index]
    }
  }
  if {[llength $flat] > 0} {
    set width [expr {[llength $flat] / $ports}]
    foreach entry $flat {
      if {[lindex $entry 1] / $width == $port} {
        lappend selected [lindex $entry 0]
      }
    }
  }
  return $selected
}

set port_domain_pins {}
foreach direction {rx tx} {
  set clocks [get_clocks -quiet "${direction}_clk ${direction}_clk_*"]
  set ports [llength $clocks]
  foreach clock $clocks {
    set name [get_property $clock name]
    set port [string trimleft [string range $name [string length ${direction}_clk] end] _]
    if {$port eq ""} {
      set port 0
    }
    if {$direction eq "rx"} {
      set data_ports $receive_ports
    } else {
      set data_ports $transmit_ports
    }
    foreach base $data_ports {
      set pins [port_pins $base $port $ports]
      if {[llength $pins] == 0} {
        continue
      }
      foreach pin $pins {
        lappend port_domain_pins [get_property $pin name]
      }
      if {[string match "*rst_n" $base]} {
        set_input_delay -clock $name -max [expr {0.3 * $port_period}] $pins
        set_input_delay -clock $name -min 0 $pins
      } elseif {$direction eq "rx"} {
        set_input_delay -clock $name -max $receive_max $pins
        set_input_delay -clock $name -min $receive_min $pins
      } else {
        set_output_delay -clock $name -max $transmit_max $pins
        set_output_delay -clock $name -min $transmit_min $pins
      }
    }
  }
}

# Core ports
# APB, irq and gate_state leave a third of the period to the logic outside.
set core_inputs {}
foreach pin [all_inputs -no_clocks] {
  if {[lsearch -exact $port_domain_pins [get_property $pin name]] < 0} {
    lappend core_inputs $pin
  }
}
set core_outputs {}
foreach pin [all_outputs] {
  if {[lsearch -exact $port_domain_pins [get_property $pin name]] < 0} {
    lappend core_outputs $pin
  }
}
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk -max [expr {0.3 * $core_period}] $core_inputs
  set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk -max [expr {0.3 * $core_period}] $core_outputs
  set_output_delay -clock clk -min 0 $core_outputs
}

# Resets
# A reset input that feeds a reset synchronizer is asserted asynchronously and
# released on the synchronizer's clock, so only its path into the synchronizer
# is not timed. In a unit laid out alone, rst_n is the core reset that the
# top's synchronizer has already released on clk, and recovery and removal are
# timed wherever it meets a register's reset pin.
set reset_pins [get_ports -quiet {rst_n rx_rst_n* tx_rst_n*}]
set reset_synchronizers [get_cells -quiet -hierarchical *_reset_sync*]
if {[llength $reset_pins] > 0 && [llength $reset_synchronizers] > 0} {
  set_false_path -from $reset_pins -to $reset_synchronizers
}
