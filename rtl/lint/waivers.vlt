`verilator_config

// The rules below fire only when the bound checkers are read with the design.

// The management checker's disable iff reads the synchronized APB reset as a plain signal.
lint_off -rule SYNCASYNCNET -file "*/kd_rst_sync.v" -match "*u_rst_sync_mg.sync_q*"

// The flop form of the RAM wrapper has no banks, so its checker leaves the bank fill unread.
lint_off -rule UNUSEDSIGNAL -file "*/kd_ram_1r1w_sva.sv" -lines 19

// The RAM checker compares addresses and bank bits with 32-bit loop indices and depths.
lint_off -rule WIDTHEXPAND -file "*/kd_ram_1r1w_sva.sv" -lines 63-72
