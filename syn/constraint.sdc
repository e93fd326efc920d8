# Lethem-IFU timing constraints, in picoseconds like the ASAP7 cell libraries

set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port budget
# Every port, at the top and between units, is assumed to be driven from a flop
# or to feed one through a short path on the other side. We give the other side
# 30% of the cycle for setup, which leaves 70% to our own logic. For hold, the
# other side is assumed to keep its data stable for at least 5% of the cycle
# after the edge, and we promise the same on our outputs.
set io_max [expr {0.30 * $clk_period}]
set io_min [expr {0.05 * $clk_period}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock clk $inputs
set_input_delay -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# Port electrical environment
# rst_n gets no driving cell. It reaches every flop and stays unbuffered until
# placement, so a driving cell would charge the whole reset load to one buffer
# before the resizer has built the tree.
set driven_inputs [list]
foreach port $inputs {
  if {[get_name $port] ne "rst_n"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_load 4.0 [all_outputs]

# Reset
# At the top, rst_n is asynchronous and only reaches the clear pins of the
# reset synchronizer, so it has no timing relationship with clk. Inside a unit
# rst_n is the synchronizer output and stays timed.
if {[info exists ::env(DESIGN_NAME)] && $::env(DESIGN_NAME) eq "lth_ifu"} {
  set_false_path -from [get_ports rst_n]
}
