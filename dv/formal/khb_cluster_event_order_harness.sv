module khb_cluster_event_order_harness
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
    input logic ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service
);

  logic check;
  logic event_end;

  khb_cluster_proof_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  khb_cluster_chain_env u_env (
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
      .ready(ready),
      .service_valid(service_valid),
      .service_data(service_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .handover_taken(),
      .handover_count(),
      .event_end(event_end)
  );

  always_comb begin
    if (check) begin
      cover (event_end && u_env.u_packer.queue.count == 3'd2);
    end
  end

endmodule
