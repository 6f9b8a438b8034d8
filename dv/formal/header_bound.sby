[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D KHB_PROOF_SIZE --top khb_header_bound_harness khb_pkg.sv khb_stream_if.sv khb_secded_decode.sv khb_fifo.sv khb_event_builder.sv khb_output.sv khb_header_bound_harness.sv
hierarchy -check -top khb_header_bound_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_stream_if.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_fifo.sv
../../rtl/matcher/khb_event_builder.sv
../../rtl/output/khb_output.sv
khb_header_bound_harness.sv
