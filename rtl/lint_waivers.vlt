`verilator_config

// Each module includes the whole set of shared KN_ localparams and uses only a part of them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'KN_*"
