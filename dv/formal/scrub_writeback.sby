[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D KHB_PROOF_SIZE --top khb_scrub_writeback_harness khb_pkg.sv khb_bank_scrub.sv khb_scrub_writeback_harness.sv
hierarchy -check -top khb_scrub_writeback_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/bank/khb_bank_scrub.sv
khb_scrub_writeback_harness.sv
