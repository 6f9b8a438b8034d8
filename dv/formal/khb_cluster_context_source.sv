module khb_cluster_context_source
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    khb_cluster_context_if.finder context_bus
);

  // contexts offered with any contents
  assign context_bus.handover_valid = handover_valid;
  assign context_bus.handover_context = handover_context;
  assign context_bus.descriptor = descriptor;

  // the finder stores only words taken as headers and summaries
  always_comb begin
    if (handover_valid) begin
      assume (descriptor.header.word_type == WORD_HEADER);
      assume (!descriptor.summary_seen || descriptor.summary.word_type == WORD_SUMMARY);
    end
  end

  // read data one cycle after its request, held until the next read as the finder does
  always_ff @(posedge clk) begin
    if (context_bus.seed_read) begin
      context_bus.seed <= seed;
    end
    if (context_bus.store_read) begin
      context_bus.store_word <= store_word;
    end
  end

endmodule
