# the slots are read only after the issue state leaves idle, and that happens
# only at a run start, which clears them. Both designs start from their state
# after one reset cycle, and the slots, the state and the nets between them
# stay unmatched so that PDR sees the whole guard
[gold]
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match gv_issue]
gold-nomatch state
gate-nomatch state
gold-nomatch row_qp_valid
gate-nomatch row_qp_valid
gold-nomatch u_qp.slot_valid
gate-nomatch u_qp.slot_valid
gold-nomatch u_qp.qp_valid
gate-nomatch u_qp.qp_valid
gold-nomatch u_qp.want_*
gate-nomatch u_qp.want_*
gold-nomatch u_qp.restart
gate-nomatch u_qp.restart
gold-nomatch u_qp.active
gate-nomatch u_qp.active

[strategy pdr]
use sby
engine abc pdr
