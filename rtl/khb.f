rtl/common/khb_pkg.sv
rtl/interfaces/khb_bank_if.sv
rtl/interfaces/khb_gate_if.sv
rtl/interfaces/khb_index_if.sv
rtl/interfaces/khb_stream_if.sv
rtl/interfaces/khb_timebase_if.sv
rtl/interfaces/khb_usage_if.sv
rtl/interfaces/khb_audit_if.sv
rtl/common/khb_coded_reg.sv
rtl/common/khb_fifo.sv
rtl/common/khb_ram_1p.sv
rtl/common/khb_ram_1r1w.sv
rtl/common/khb_rr_arbiter.sv
rtl/common/khb_secded_decode.sv
rtl/common/khb_secded_encode.sv
rtl/common/khb_tmr_reg.sv
rtl/timebase/khb_timebase.sv
rtl/ingress/khb_ingress.sv
rtl/admission/khb_admission.sv
rtl/admission/khb_admission_usage.sv
rtl/index/khb_crossing_index.sv
rtl/bank/khb_bank_scrub.sv
rtl/bank/khb_bank.sv
rtl/release/khb_release.sv
rtl/scrubber/khb_scrub_audit.sv
rtl/scrubber/khb_scrub_walker.sv
rtl/scrubber/khb_scrub_index_walker.sv
rtl/scrubber/khb_scrub_rebuild.sv
rtl/scrubber/khb_scrubber.sv
rtl/matcher/khb_crossing_reader.sv
rtl/matcher/khb_event_builder.sv
rtl/matcher/khb_run_table.sv
rtl/matcher/khb_trigger_matcher.sv
rtl/matcher/khb_trigger_queue.sv
rtl/output/khb_output.sv
rtl/service/khb_service.sv
rtl/regs/khb_regs.sv
rtl/top/khb_top.sv
