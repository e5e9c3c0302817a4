# Reset pins from the clock tree on

# Take back the exception of reset_untimed.tcl
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  unset_path_exceptions -to $async_pins
}
