# Timing constraints for emp_top, one clock at 400 MHz
set clk_period 2500
create_clock -name clk -period $clk_period [get_ports clk]

# Port budget
# Both interfaces face blocks on the same clock that launch and capture in
# flops. We give the outside 30% of the cycle on every port (750 ps) for its
# clock-to-output or input logic and setup, and keep 70% for our own logic.
# Unit runs apply the same budget to every unit port. Two units joined by
# logic on both sides of a port can then use 1,750 ps each, so paths between
# units are checked only when the whole top is run.
# The minimum input delay of 30 ps lies below the fastest clock-to-output of
# an ASAP7 flop at the fast corner (about 34 ps). The minimum output delay of
# -50 ps makes our outputs hold 50 ps after the edge, which covers the
# receiving flop's hold time (under 10 ps) with room for skew between blocks.
set io_max 750
set in_min 30
set out_min -50

# Input delays count from the clock arrival at one of our own register clock
# pins, because the outside flops sit on the same clock tree and see its
# insertion delay as well. Counted from the ideal edge instead, every input-fed
# endpoint of a unit needs 300 to 450 ps of hold buffers at WC after CTS.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set clock_reference [lindex [all_registers -clock_pins] 0]
set_input_delay  -clock clk -max $io_max -reference_pin $clock_reference $data_inputs
set_input_delay  -clock clk -min $in_min -reference_pin $clock_reference $data_inputs
set_output_delay -clock clk -max $io_max  [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Reset
# In emp_top, rst_n is asynchronous to clk and reaches only the clear pins of
# emp_rst_sync, which releases the internal reset on the clock, so the port
# is false-pathed. In a unit run rst_n stands for that synchronized reset,
# launched by a flop on clk, so it keeps the input delays above and the
# layout report checks recovery and removal at every clear pin it reaches.
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
    set_false_path -from [get_ports rst_n]
}
