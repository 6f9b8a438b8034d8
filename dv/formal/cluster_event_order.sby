[options]
mode prove
timeout 600
depth 2

[engines]
smtbmc yices

[script]
read_slang -D KHB_CLUSTER_PROOF_SIZE --top khb_cluster_event_order_harness khb_pkg.sv khb_cluster_pkg.sv khb_stream_if.sv khb_cluster_context_if.sv khb_cluster_overflow_if.sv khb_cluster_field_if.sv khb_tmr_reg.sv khb_cluster_emitter.sv khb_cluster_packer.sv khb_cluster_tx.sv khb_formal_facts.sv khb_cluster_context_source.sv khb_cluster_field_ghost.sv khb_cluster_word_ghost.sv khb_cluster_proof_reset.sv khb_cluster_emitter_env.sv khb_cluster_tx_env.sv khb_cluster_chain_env.sv khb_cluster_event_order_harness.sv
hierarchy -check -top khb_cluster_event_order_harness
proc
flatten
check -assert

[files]
../../rtl/common/khb_pkg.sv
../../rtl/cluster/khb_cluster_pkg.sv
../../rtl/interfaces/khb_stream_if.sv
../../rtl/cluster/khb_cluster_context_if.sv
../../rtl/cluster/khb_cluster_overflow_if.sv
../../rtl/cluster/khb_cluster_field_if.sv
../../rtl/common/khb_tmr_reg.sv
../../rtl/cluster/khb_cluster_emitter.sv
../../rtl/cluster/khb_cluster_packer.sv
../../rtl/cluster/khb_cluster_tx.sv
khb_formal_facts.sv
khb_cluster_context_source.sv
khb_cluster_field_ghost.sv
khb_cluster_word_ghost.sv
khb_cluster_proof_reset.sv
khb_cluster_emitter_env.sv
khb_cluster_tx_env.sv
khb_cluster_chain_env.sv
khb_cluster_event_order_harness.sv
