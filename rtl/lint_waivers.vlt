`verilator_config

// Each module includes the whole set of shared KN_ localparams and uses only a part of them
lint_off -rule UNUSEDPARAM -file "*" -match "*Parameter is not used: 'KN_*"

// The last synchronizer stage drives the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*/common/kn_rst_sync.v" -match "*sync_q*"

// The poison write kind is named for kn_fsc and kn_flk before either unit issues or decodes it
lint_off -rule UNUSEDPARAM -file "*/fsc/kn_fsc_defs.vh" -match "*FS_WR_POISON*"
