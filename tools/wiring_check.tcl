# Wiring check of the routed layout, by the router's own command

# opens, dead ends, rings and joints by metal alone
proc layout_wiring_faults {} {
  return [check_wiring]
}
