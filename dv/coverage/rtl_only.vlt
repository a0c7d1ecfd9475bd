`verilator_config
// Line and branch points are placed in the RTL alone, which keeps the testbench builds
// small. Cover points and covergroups of the testbenches are kept.
coverage_off -file "dv/*"
coverage_off -file "formal/*"
