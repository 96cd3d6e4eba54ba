`verilator_config
// Testbench files take no line or branch points, so that the counts are the RTL's. Their cover
// properties and covergroups are still counted.
coverage_off -file "*dv/*"
