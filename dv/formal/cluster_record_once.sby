[options]
mode prove
timeout 600
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D KHB_CLUSTER_PROOF_SIZE --top khb_cluster_record_once_harness khb_pkg.sv khb_cluster_pkg.sv khb_cluster_fill_if.sv khb_cluster_context_if.sv khb_cluster_overflow_if.sv khb_cluster_field_if.sv khb_tmr_reg.sv khb_ram_1r1w.sv khb_cluster_finder.sv khb_cluster_emitter.sv khb_cluster_proof_reset.sv khb_cluster_record_once_harness.sv
hierarchy -check -top khb_cluster_record_once_harness
proc
flatten
# a read of the word being written returns any value
setundef -undriven -anyseq
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/cluster/khb_cluster_pkg.sv
../../rtl/cluster/khb_cluster_fill_if.sv
../../rtl/cluster/khb_cluster_context_if.sv
../../rtl/cluster/khb_cluster_overflow_if.sv
../../rtl/cluster/khb_cluster_field_if.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/common/khb_ram_1r1w.sv
../../rtl/cluster/khb_cluster_finder.sv
../../rtl/cluster/khb_cluster_emitter.sv
khb_cluster_proof_reset.sv
khb_cluster_record_once_harness.sv
