# The reset tree exists once the design is placed, so from the clock tree on
# the reset is timed like every other input.
unset_path_exceptions -from [get_ports i_rst_n]
