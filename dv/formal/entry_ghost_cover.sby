[options]
mode cover
depth 36
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D KHB_PROOF_SIZE --top khb_entry_ghost_proof khb_pkg.sv khb_bank_if.sv khb_coded_reg.sv khb_ram_1p.sv khb_secded_decode.sv khb_secded_encode.sv khb_bank_free_list.sv khb_bank_scrub.sv khb_bank.sv khb_formal_facts.sv khb_bank_ghost_harness.sv khb_entry_ghost_proof.sv
hierarchy -check -top khb_entry_ghost_proof
proc
flatten
# free words for record data, which steer no entry
cutpoint w:g_bank*.u_harness.u_bank.data_read_codeword
# a correction on any link read, so that every scrubbed link word is written back
cutpoint w:g_bank*.u_harness.u_bank.link_decode_corrected
# the facts are checked by entry_ghost_bmc and the proofs, so the cover run carries only the covers
chformal -assert -remove
# the covers sit in bank 0, and bank 1 is taken out to keep the run short
delete c:*g_bank?1?.*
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
