`verilator_config

// the common package also sizes the hit buffer, whose parameters the compressor does not use
lint_off -rule UNUSEDPARAM -file "*rtl/common/khb_pkg.sv"

// the plan cover points watch only the error and field pulses of the counter struct
lint_off -rule UNUSEDSIGNAL -file "*rtl/checkers/khb_cluster_plan_cover.sv" -match "*'counts'*"
