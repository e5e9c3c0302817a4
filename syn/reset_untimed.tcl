# Reset pins before the clock tree

# Leave recovery and removal untimed while the reset net is unbuffered
set async_pins [all_registers -async_pins]
if {[llength $async_pins] > 0} {
  set_false_path -to $async_pins
}
