# The reset tree exists once the design is placed, so from the clock tree on
# the reset is timed like every other input.
set reset [get_ports -quiet i_rst_n]
if {[llength $reset]} {
  unset_path_exceptions -from $reset
}
