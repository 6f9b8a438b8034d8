[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc boolector

[script]
read_slang -D KHB_PROOF_SIZE --top khb_reader_copy_harness khb_pkg.sv khb_secded_encode.sv khb_secded_decode.sv khb_ram_1r1w.sv khb_rr_arbiter.sv khb_crossing_reader.sv khb_reader_copy_harness.sv
hierarchy -check -top khb_reader_copy_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_ram_1r1w.sv
../../rtl/common/khb_rr_arbiter.sv
../../rtl/matcher/khb_crossing_reader.sv
khb_reader_copy_harness.sv
