`verilator_config
// the shared record and parameter includes declare every field for every unit
lint_off -rule UNUSEDPARAM -file "*/cpt_defs.vh"
lint_off -rule UNUSEDPARAM -file "*/cpt_rec.vh"
// the bound checkers sample rst_n in disable iff, while the design uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/cpt_rst_sync.v"
