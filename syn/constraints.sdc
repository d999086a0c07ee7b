# Rottnest-NVMe timing constraints

# Units follow the first library read: picoseconds and femtofarads
set clk_period 3000.0

# Port budgets
# Every port other than clk meets a register of the same clock domain on the
# PCIe bridge, firmware or media side. The far side may use 20% of the period
# for its clock-to-output and wire, and needs 20% for its own wire and setup.
# The -min figures are the earliest input change (the neighbour's fastest
# clock-to-output) and the hold that the neighbour asks beyond its clock edge.
set input_max  [expr {0.20 * $clk_period}]
set input_min  50.0
set output_max [expr {0.20 * $clk_period}]
set output_min -20.0

# Clock tree latency at the neighbour
# The neighbour's registers sit on the same clock tree as the block's, so port
# delays count from the tree's latency, not from the ideal clk edge. Each delay
# takes the latency that is worst for its own check: the shortest at the fast
# corner for input hold and output setup, the longest at the fast corner for
# output hold, and the longest at the slow corner for input setup. The figures
# are those of the current layout (make -C syn port-timing), rounded outwards.
set latency_fast_short 110.0
set latency_fast_long  155.0
set latency_slow_long  250.0

# Clock
create_clock -name clk -period $clk_period -waveform [list 0 [expr {$clk_period / 2.0}]] [get_ports clk]

# Port drive and load
set inputs_except_clock [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs_except_clock
set_load 2.0 [all_outputs]

# Input delays, reset included
# The synchronous reset comes from a register outside the block and is timed
# like any other input, with no exception. It fans out to every control flop.
# Synthesis buffers the port's own net and times the reset through that tree,
# but a wide net that logic derives from the reset can stay on a small driver
# with a slew over the limit, and it is timed at that slew. The RTL keeps the
# reset off wide enables and write masks for that reason. The flow's design
# repair after global placement buffers and resizes such nets.
set_input_delay -clock clk -max [expr {$latency_slow_long + $input_max}] $inputs_except_clock
set_input_delay -clock clk -min [expr {$latency_fast_short + $input_min}] $inputs_except_clock

# Output delays
set_output_delay -clock clk -max [expr {$output_max - $latency_fast_short}] [all_outputs]
set_output_delay -clock clk -min [expr {$output_min - $latency_fast_long}] [all_outputs]
