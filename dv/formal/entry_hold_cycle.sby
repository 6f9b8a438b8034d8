[options]
mode cover
timeout 600
depth 64

[engines]
smtbmc yices

[script]
read_slang -D KHB_PROOF_SIZE --top khb_entry_proof -G DIRECTED=1 -G HOLD=1 -f files.f
hierarchy -check -top khb_entry_proof
proc
flatten
memory_map
setundef -zero
check -assert
# start from the state at the rise of ready, simulated with every input unknown
chformal -lower
dffunmap
sim -clock clk -n 34 -w
select -assert-count 1 w:u_harness.ready a:init=1'1 %i
select -assert-count 1 w:ready_previous a:init=1'0 %i
# free ram words for record data, column counts and drop masks, which steer no entry
cutpoint w:u_harness.u_index.count_word w:u_harness.u_index.drop_word w:u_harness.g_bank*.u_bank.data_read_codeword

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_bank_if.sv
../../rtl/interfaces/khb_gate_if.sv
../../rtl/interfaces/khb_index_if.sv
../../rtl/interfaces/khb_stream_if.sv
../../rtl/interfaces/khb_timebase_if.sv
../../rtl/interfaces/khb_usage_if.sv
../../rtl/interfaces/khb_audit_if.sv
../../rtl/common/khb_coded_reg.sv
../../rtl/common/khb_fifo.sv
../../rtl/common/khb_ram_1p.sv
../../rtl/common/khb_ram_1r1w.sv
../../rtl/common/khb_rr_arbiter.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/timebase/khb_timebase.sv
../../rtl/admission/khb_admission.sv
../../rtl/admission/khb_admission_usage.sv
../../rtl/index/khb_crossing_index.sv
../../rtl/bank/khb_bank_free_list.sv
../../rtl/bank/khb_bank_scrub.sv
../../rtl/bank/khb_bank.sv
../../rtl/scrubber/khb_scrub_walker.sv
../../rtl/release/khb_release.sv
../../rtl/matcher/khb_crossing_reader.sv
khb_proof_harness.sv
khb_entry_proof.sv

[file files.f]
khb_pkg.sv
khb_bank_if.sv
khb_gate_if.sv
khb_index_if.sv
khb_stream_if.sv
khb_timebase_if.sv
khb_usage_if.sv
khb_audit_if.sv
khb_coded_reg.sv
khb_fifo.sv
khb_ram_1p.sv
khb_ram_1r1w.sv
khb_rr_arbiter.sv
khb_secded_decode.sv
khb_secded_encode.sv
khb_tmr_reg.sv
khb_timebase.sv
khb_admission.sv
khb_admission_usage.sv
khb_crossing_index.sv
khb_bank_free_list.sv
khb_bank_scrub.sv
khb_bank.sv
khb_scrub_walker.sv
khb_release.sv
khb_crossing_reader.sv
khb_proof_harness.sv
khb_entry_proof.sv
