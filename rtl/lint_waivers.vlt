`verilator_config

// Each module includes the whole set of shared localparams and uses only a part of them
lint_off -rule UNUSEDPARAM -file "*/rtl/include/*"
