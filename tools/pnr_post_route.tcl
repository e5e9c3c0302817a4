# Hold repair on the extracted layout

# Repair what extraction shows after routing
# The repair after global routing works on estimated wires, and on the first
# layout it left hold short by up to 14 ps at BC once the wires were
# extracted. Two rounds on extracted wires, aiming 5 ps above zero, close such
# misses with few buffers. An error in the repair is logged and the flow goes
# on with the route as it stands.
set extract_args [list -ext_model_file $::env(RCX_RULES)]
if {[catch {
  log_cmd repair_routed_timing -rounds 2 -hold_margin 5 -extract_args $extract_args \
    -route_args [list -droute_time_limit 600]
} message]} {
  puts "Hold repair on extracted wires failed: $message"
}

# Report the violations left in the route that make pnr-check reads
detailed_route -check_only -output_drc $::env(REPORTS_DIR)/5_route_drc.rpt
