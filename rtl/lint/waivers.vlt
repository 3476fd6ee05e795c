`verilator_config

// The rules below fire only when the bound checkers are read with the design.

// The management checker's disable iff reads the synchronized APB reset as a plain signal.
lint_off -rule SYNCASYNCNET -file "*/kd_rst_sync.v" -match "*u_rst_sync_mg.sync_q*"

