rtl/common/khb_pkg.sv
rtl/cluster/khb_cluster_pkg.sv
rtl/interfaces/khb_stream_if.sv
rtl/cluster/khb_cluster_word_if.sv
rtl/cluster/khb_cluster_fill_if.sv
rtl/cluster/khb_cluster_context_if.sv
rtl/cluster/khb_cluster_overflow_if.sv
rtl/cluster/khb_cluster_field_if.sv
rtl/common/khb_ram_1r1w.sv
rtl/common/khb_tmr_reg.sv
rtl/cluster/khb_cluster_rx.sv
rtl/cluster/khb_cluster_parser.sv
rtl/cluster/khb_cluster_finder.sv
rtl/cluster/khb_cluster_emitter.sv
rtl/cluster/khb_cluster_packer.sv
rtl/cluster/khb_cluster_tx.sv
rtl/cluster/khb_cluster_regs.sv
rtl/top/khb_cluster_top.sv
