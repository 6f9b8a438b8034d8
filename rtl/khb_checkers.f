rtl/checkers/khb_admission_checker.sv
rtl/checkers/khb_bank_checker.sv
rtl/checkers/khb_fifo_checker.sv
rtl/checkers/khb_index_checker.sv
rtl/checkers/khb_ingress_checker.sv
rtl/checkers/khb_matcher_checker.sv
rtl/checkers/khb_output_checker.sv
rtl/checkers/khb_regs_checker.sv
rtl/checkers/khb_release_checker.sv
rtl/checkers/khb_service_checker.sv
rtl/checkers/khb_timebase_checker.sv
rtl/checkers/khb_scrubber_checker.sv
rtl/checkers/khb_audit_checker.sv
rtl/checkers/khb_ram_checker.sv
rtl/checkers/khb_plan_cover.sv
rtl/checkers/khb_entry_checker.sv
rtl/checkers/khb_entry_checkers.sv
rtl/checkers/khb_entry_ghost_checker.sv
rtl/checkers/khb_entry_ghost_checkers.sv
rtl/checkers/khb_tmr_checker.sv
rtl/checkers/khb_queue_order_checker.sv
rtl/checkers/khb_reader_copy_checker.sv
rtl/checkers/khb_header_bound_checker.sv
rtl/checkers/khb_builder_send_checker.sv
