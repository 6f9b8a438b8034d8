`verilator_config

// the scrubber unit is not placed yet, so the option selects nothing and the scrub results of the banks are unread
lint_off -rule UNUSEDPARAM -file "*rtl/top/khb_top.sv" -match "*'SCRUBBER'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/interfaces/khb_bank_if.sv" -match "*'scrub_*"

// only the latency of the shadow configuration is used before the boundary, the rest is read from active_config
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/khb_top.sv" -match "*'next_config'*"

// only the scrubber writes back corrected index codewords, and the lite build places no scrubber
lint_off -rule UNUSEDSIGNAL -file "*rtl/interfaces/khb_index_if.sv" -match "*'read_corrected'*"

// the free count is read by the scrubber's accounting audit only
lint_off -rule UNUSEDSIGNAL -file "*rtl/interfaces/khb_bank_if.sv" -match "*'free_count'*"
