[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D KHB_PROOF_SIZE --top khb_entry_ghost_proof -G SHAPE_ROLE=2 -G HELD_WORD_ROLE=0 -G GHOST_ROLE=0 khb_pkg.sv khb_bank_if.sv khb_coded_reg.sv khb_ram_1p.sv khb_secded_decode.sv khb_secded_encode.sv khb_bank_free_list.sv khb_bank_scrub.sv khb_bank.sv khb_formal_facts.sv khb_bank_ghost_harness.sv khb_entry_ghost_proof.sv
hierarchy -check -top khb_entry_ghost_proof
proc
flatten
# free words for record data, which steer no entry
cutpoint w:g_bank*.u_harness.u_bank.data_read_codeword
# a correction on any link read, so that every scrubbed link word is written back
cutpoint w:g_bank*.u_harness.u_bank.link_decode_corrected
chformal -cover -remove
memory_map
opt_clean
setundef -zero
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_bank_if.sv
../../rtl/common/khb_coded_reg.sv
../../rtl/common/khb_ram_1p.sv
../../rtl/common/khb_secded_decode.sv
../../rtl/common/khb_secded_encode.sv
../../rtl/bank/khb_bank_free_list.sv
../../rtl/bank/khb_bank_scrub.sv
../../rtl/bank/khb_bank.sv
khb_formal_facts.sv
khb_bank_ghost_harness.sv
khb_entry_ghost_proof.sv
