[options]
mode prove
depth 3

[engines]
smtbmc boolector

[script]
read_slang -D KHB_PROOF_SIZE --top khb_bank_port_harness -f files.f
hierarchy -check -top khb_bank_port_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_bank_if.sv
../../rtl/common/khb_ram_1p.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/common/khb_coded_reg.sv
../../rtl/bank/khb_bank_free_list.sv
../../rtl/bank/khb_bank_scrub.sv
../../rtl/bank/khb_bank.sv
khb_bank_port_harness.sv

[file files.f]
khb_pkg.sv
khb_bank_if.sv
khb_ram_1p.sv
khb_secded_decode.sv
khb_secded_encode.sv
khb_coded_reg.sv
khb_bank_free_list.sv
khb_bank_scrub.sv
khb_bank.sv
khb_bank_port_harness.sv
