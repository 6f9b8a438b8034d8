`verilator_config

// only the latency of the shadow configuration is used before the boundary, the rest is read from active_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/khb_top.sv" -match "*'next_config'*"
