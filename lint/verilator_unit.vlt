`verilator_config

// a unit built alone has interfaces as top ports, so the far side of each
// interface lies outside the build; the whole design is linted without this
lint_off -rule UNDRIVEN -file "*rtl/*/gv_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/*/gv_*_if.sv"
