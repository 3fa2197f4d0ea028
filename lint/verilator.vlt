`verilator_config

// package constants are shared by every unit, and each build uses only some
lint_off -rule UNUSEDPARAM -file "*rtl/common/gv_pkg.sv"

// an interface member may share its name with the port that carries the
// interface, and it is only ever reached through that port
lint_off -rule VARHIDDEN -file "*rtl/common/gv_*_if.sv"

// the abort field and signal match a C++ library name, which Verilator
// renames in its own model, so the warning has no effect on the design
lint_off -rule SYMRSVDWORD -file "*rtl/common/gv_*.sv" -match "*'abort'*"

// registers are word aligned, and the block makes no secure or privileged
// distinction, so the low address bits and the protection type are ignored
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_apb_if.sv" -match "*'paddr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_apb_if.sv" -match "*'pprot'*"

// every read uses one ARID and the read DMA counts the beats of each burst,
// so RID and RLAST carry nothing it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_axi_rd_if.sv" -match "*'rid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_axi_rd_if.sv" -match "*'rlast'*"

// the register file tracks the jobs the sequencer holds itself, and knows a
// write error from the interface that reports it
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_ctl_if.sv" -match "*'running_job_id'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_err_if.sv" -match "*'err'*"

// unit packages are imported by the units that consume their types, which
// use only some of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/*/gv_*_pkg.sv"
