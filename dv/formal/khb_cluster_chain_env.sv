module khb_cluster_chain_env
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    // 2 asserts the facts of the field bus and the output link, 1 assumes them
    parameter int ROLE = 2
) (
    input logic clk,
    input logic rst_n,
    input logic check,

    // free inputs in place of the finder and the parser
    input logic handover_valid,
    input logic handover_context,
    input context_t descriptor,
    input seed_t seed,
    input store_word_t store_word,
    input logic overflow_valid,
    input logic overflow_close,
    input cluster_record_t overflow_record,

    // free service words and link
    input logic ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service,

    output logic handover_taken,
    output logic [FIELD_COUNT_W-1:0] handover_count,
    output logic event_end
);

  localparam int WORD_QUEUE_DEPTH = 4;

  khb_cluster_field_if field_bus ();
  khb_cluster_field_if bypass_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) packed_words ();

  logic fields_begun;
  logic packer_empty;
  logic packer_disagree;
  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;

  khb_cluster_emitter_env #(
      .ROLE(ROLE)
  ) u_emitter_env (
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
      .handover_taken(handover_taken),
      .handover_count(handover_count),
      .fields_begun(fields_begun)
  );

  // compressed mode only, so nothing comes from the bypass path
  assign bypass_bus.valid  = 1'b0;
  assign bypass_bus.whole  = 1'b1;
  assign bypass_bus.data   = '0;
  assign bypass_bus.length = '0;
  assign bypass_bus.last   = 1'b0;

  khb_cluster_packer #(
      .TRIPLICATE(1'b1)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .field_bus(field_bus),
      .bypass_bus(bypass_bus),
      .word_bus(packed_words),
      .empty(packer_empty),
      .vote_disagree(packer_disagree)
  );

  khb_cluster_tx_env u_tx_env (
      .clk(clk),
      .rst_n(rst_n),
      .event_bus(packed_words),
      .ready(ready),
      .service_valid(service_valid),
      .service_data(service_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data)
  );

  // words on the output link
  logic [WORD_QUEUE_DEPTH-1:0][WORD_W-1:0] word_data;

  for (genvar index = 0; index < WORD_QUEUE_DEPTH; index++) begin : g_words
    assign word_data[index] = framed_word(
        u_packer.types[index].word_type, u_packer.types[index].record_count, u_packer.storage[index]
    );
  end

  khb_cluster_word_ghost #(
      .ROLE(ROLE)
  ) u_word_ghost (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .item_taken(field_bus.valid && field_bus.ready),
      .item_whole(field_bus.whole),
      .item_last(field_bus.last),
      .item_length(field_bus.length),
      .item_data(field_bus.data),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .packer_open(u_packer.control.open),
      .packer_fill(u_packer.control.fill),
      .queue_write(u_packer.queue.write_index),
      .queue_read(u_packer.queue.read_index),
      .queue_count(u_packer.queue.count),
      .storage_data(word_data),
      .fields_begun(fields_begun),
      .event_end(event_end)
  );

endmodule
