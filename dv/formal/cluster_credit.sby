[options]
mode prove
timeout 600
depth 2

[engines]
smtbmc boolector

[script]
read_slang -D KHB_CLUSTER_PROOF_SIZE --top khb_cluster_credit_harness khb_pkg.sv khb_stream_if.sv khb_tmr_reg.sv khb_cluster_tx.sv khb_cluster_proof_reset.sv khb_cluster_tx_env.sv khb_cluster_credit_harness.sv
hierarchy -check -top khb_cluster_credit_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/interfaces/khb_stream_if.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/cluster/khb_cluster_tx.sv
khb_cluster_proof_reset.sv
khb_cluster_tx_env.sv
khb_cluster_credit_harness.sv
