`verilator_config

// Netlists carry no parameters. kn_top passes kn_tx and kn_err their default values, with which
// the netlists were synthesized, so the overrides are dropped.
lint_off -rule PINNOTFOUND -file "*/kn_top.v" -match "Parameter not found: 'PBUF_RD_LATENCY'"
lint_off -rule PINNOTFOUND -file "*/kn_top.v" -match "Parameter not found: 'SOURCES'"
