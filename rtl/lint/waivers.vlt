`verilator_config

// The rules below fire only when the bound checkers are read with the design.


