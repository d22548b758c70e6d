`verilator_config
// the shared record and parameter includes declare every field for every unit
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'CPT_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'QC_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'QD_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'QA_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'PC_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'LE_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'TE_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'PS_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'PL_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'PD_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'TX_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'FI_*"
lint_off -rule UNUSEDPARAM -file "*/rtl/*" -match "Parameter is not used: 'RS_*"
// the bound checkers sample rst_n in disable iff, while the design uses it only as an asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/cpt_rst_sync.v"
