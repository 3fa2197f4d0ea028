# the mutant renumbers a header command, so the command signals carry other
# codes in the two designs and are compared through what they drive instead
[match gv_bsw]
gold-nomatch *hdr_cmd*
gold-nomatch *cmd_q*
gold-nomatch u_hdr.cmd*
gate-nomatch *hdr_cmd*
gate-nomatch *cmd_q*
gate-nomatch u_hdr.cmd*
