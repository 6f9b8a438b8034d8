[options]
mode prove
timeout 600
depth 1

[engines]
smtbmc boolector

[script]
read_slang -D KHB_PROOF_SIZE --top khb_queue_upset_miter khb_pkg.sv khb_secded_encode.sv khb_secded_decode.sv khb_coded_reg.sv khb_tmr_reg.sv khb_trigger_queue.sv khb_queue_upset_miter.sv
hierarchy -check -top khb_queue_upset_miter
proc
tcl khb_queue_upset_connect.tcl
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_coded_reg.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/matcher/khb_trigger_queue.sv
khb_queue_upset_miter.sv
khb_queue_upset_connect.tcl
