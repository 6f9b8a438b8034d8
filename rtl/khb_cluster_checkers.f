rtl/checkers/khb_ram_checker.sv
rtl/checkers/khb_tmr_checker.sv
rtl/checkers/khb_cluster_rx_checker.sv
rtl/checkers/khb_cluster_tx_checker.sv
rtl/checkers/khb_cluster_regs_checker.sv
rtl/checkers/khb_cluster_finder_checker.sv
rtl/checkers/khb_cluster_parser_checker.sv
rtl/checkers/khb_cluster_emitter_checker.sv
rtl/checkers/khb_cluster_packer_checker.sv
rtl/checkers/khb_cluster_plan_cover.sv
rtl/checkers/khb_cluster_record_checker.sv
rtl/checkers/khb_cluster_link_checker.sv
