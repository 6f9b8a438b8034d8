[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D KHB_PROOF_SIZE --top khb_secded_upset_harness khb_pkg.sv khb_secded_encode.sv khb_secded_decode.sv khb_secded_upset_harness.sv
hierarchy -check -top khb_secded_upset_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_secded_decode.sv
khb_secded_upset_harness.sv
