# =============================================================================
# thc_top.sdc : 480 MHz fabric, link and PHY clock
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

# times in ps, as the ASAP7 cell libraries
set clock_period      2083
set setup_uncertainty 50
set hold_uncertainty  20

create_clock -name clk -period $clock_period [get_ports clk_i]

# The port delays are given against clk_io, a virtual copy of clk. Logic on
# the other side of each port is clocked from the same tree, so layout gives
# clk_io the tree's insertion delay. Against clk itself, an input would be
# launched at the ideal edge and captured one insertion delay later, which
# fails hold at every input register.
create_clock -name clk_io -period $clock_period

set_clock_uncertainty -setup $setup_uncertainty [get_clocks {clk clk_io}]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks {clk clk_io}]

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------

# The die, the PHY and the APB master run on clk. Logic outside the bridge
# takes a fifth of the period at every port.
set input_delay_max   417
set input_delay_min   25
set output_delay_max  417
set output_delay_min  -10

set data_inputs [all_inputs -no_clocks]

set_input_delay  -max $input_delay_max  -clock clk_io $data_inputs
set_input_delay  -min $input_delay_min  -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

# -----------------------------------------------------------------------------
# Drive and load
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# The cell libraries' transition limit, given on the design so that synthesis
# and layout repair buffer against it.
set max_transition 320
set_max_transition $max_transition [current_design]

# -----------------------------------------------------------------------------
# Exceptions
# -----------------------------------------------------------------------------

# The reset input is asserted asynchronously and released through the reset
# synchronizer, so it is not timed against clk at the port.
set_false_path -from [get_ports rst_ni]
