module khb_cluster_field_count_harness
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    input logic field_ready
);

  khb_cluster_field_if field_bus ();

  logic check;

  khb_cluster_proof_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  assign field_bus.ready = field_ready;

  khb_cluster_emitter_env u_env (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .handover_valid(handover_valid),
      .handover_context(handover_context),
      .descriptor(descriptor),
      .seed(seed),
      .store_word(store_word),
      .overflow_valid(overflow_valid),
      .overflow_close(overflow_close),
      .overflow_record(overflow_record),
      .field_bus(field_bus),
      .handover_taken(),
      .handover_count(),
      .fields_begun()
  );

endmodule
