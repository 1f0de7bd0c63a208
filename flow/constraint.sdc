# usher-demod timing constraints: one 80 MHz clock, every other port constrained.
current_design usher_demod

set clk_period 12.5
create_clock -name clk -period $clk_period [get_ports clk]

# I/O budget: logic outside the block may use 30 % of the period before each input and
# after each output. Every output is driven straight by a register and every input
# reaches a register through a few gates (skid buffer, cfg holding register, handshake
# flags), so the block needs far less than the 70 % it keeps, and the integrator gets
# 3.75 ns for the flop-to-port wiring and glue logic on its side.
set io_delay [expr {0.3 * $clk_period}]
set_input_delay -max $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_delay -clock clk [all_outputs]

# Hold at the ports: the budget above is only the latest arrival. The earliest is a flop
# beside the port on a short wire, so an input may change right at the clock edge (minimum
# input delay 0 ns), and an output must not change before the hold time of the flop that
# captures it outside, taken as up to 0.1 ns (minimum output delay -0.1 ns). Hold repair
# pads the port paths against these.
set_input_delay -min 0.0 -clock clk [all_inputs -no_clocks]
set_output_delay -min -0.1 -clock clk [all_outputs]

# The integrator's side: a medium buffer drives each input, and each output drives a
# flop input and some wire.
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [all_inputs -no_clocks]
set_load 0.01 [all_outputs]

# No timing exceptions. rst is synchronous and is timed like any other input.
