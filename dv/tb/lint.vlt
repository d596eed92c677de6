`verilator_config

// Class members and interface signals are reached through handles and virtual interfaces,
// which the lint does not follow, so it reports them as unused or undriven
lint_off -rule UNUSEDSIGNAL -file "*/dv/*"
lint_off -rule UNDRIVEN -file "*/dv/*"

// Each testbench package holds several classes, named apart from the package
lint_off -rule DECLFILENAME -file "*/dv/*"

// The testbench time unit is set with --timescale when it is built
lint_off -rule TIMESCALEMOD
