`verilator_config

// package constants are shared by every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/gv_pkg.sv"

// an interface member may share its name with the port that carries the
// interface, and it is only ever reached through that port
lint_off -rule VARHIDDEN -file "*rtl/common/gv_*_if.sv"

// the abort field and signal match a C++ library name, which Verilator
// renames in its own model, so the warning has no effect on the design
lint_off -rule SYMRSVDWORD -file "*rtl/common/gv_*.sv" -match "*'abort'*"
