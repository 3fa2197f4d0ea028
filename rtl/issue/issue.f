rtl/ime/gv_ime_pkg.sv
rtl/fme/gv_fme_pkg.sv
rtl/issue/gv_issue_fill.sv
rtl/issue/gv_issue_qp.sv
rtl/issue/gv_issue_s2.sv
rtl/issue/gv_issue.sv
rtl/issue/gv_nbr.sv
