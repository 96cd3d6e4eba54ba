`verilator_config
// Waivers, each with its reason

// The package file is named after the package plus its prefix convention, not the first module
lint_off -rule DECLFILENAME -file "*/af_pkg.sv"
