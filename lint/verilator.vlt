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

// every reader takes its response a fixed number of cycles after the request,
// as the unit documents state, so the response valid is there for checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_src_rd_if.sv" -match "*'rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_srcbuf_rd_if.sv" -match "*'rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_win_rd_if.sv" -match "*'rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/refwin/gv_win_crd_if.sv" -match "*'rsp_valid'*"

// the sequencer waits on the write DMA's own idle output, so no client needs
// its per-client idle
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_wr_if.sv" -match "*'idle'*"

// rate control needs only the bits, row ends and picture ends of the
// accounting events, and answers a row QP request from its row alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_acct_if.sv" -match "*'mb_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_acct_if.sv" -match "*'mb_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_acct_if.sv" -match "*'mb_y'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_acct_if.sv" -match "*'bytes'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_rowqp_if.sv" -match "*'req_valid'*"

// the sequencer knows the job it runs, and the writer counts the bits it
// stages itself, so these copies are for checkers
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_picdone_if.sv" -match "*'job_id'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_picdone_if.sv" -match "*'stream'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_picdone_if.sv" -match "*'pic_type'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/gv_bits_if.sv" -match "*'mb_bits'*"
