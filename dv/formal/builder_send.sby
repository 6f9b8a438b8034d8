[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D KHB_PROOF_SIZE --top khb_builder_send_harness khb_pkg.sv khb_secded_encode.sv khb_secded_decode.sv khb_fifo.sv khb_event_builder.sv khb_builder_send_harness.sv
hierarchy -check -top khb_builder_send_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_fifo.sv
../../rtl/matcher/khb_event_builder.sv
khb_builder_send_harness.sv
