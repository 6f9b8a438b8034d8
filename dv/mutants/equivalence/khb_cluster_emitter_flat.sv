module khb_cluster_emitter_flat
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic handover_valid,
    output logic handover_ready,
    input logic handover_context,
    input context_t descriptor,
    output logic seed_read,
    output logic [RECORD_INDEX_W-1:0] seed_index,
    input seed_t seed,
    output logic store_read,
    output logic [STORE_ADDRESS_W-1:0] store_address,
    input store_word_t store_word,
    output logic done,
    input logic overflow_valid,
    output logic overflow_ready,
    input logic overflow_close,
    input cluster_record_t overflow_record,
    output logic field_valid,
    input logic field_ready,
    output logic field_whole,
    output logic [WORD_W-1:0] field_data,
    output logic [FIELD_LENGTH_W-1:0] field_length,
    output logic field_last,
    output logic idle,
    output logic cluster_field,
    output logic raw_field,
    output logic empty_field,
    output logic parity_error,
    output logic seed_parity_error,
    output logic vote_disagree
);

  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();

  assign context_bus.handover_valid = handover_valid;
  assign context_bus.handover_context = handover_context;
  assign context_bus.descriptor = descriptor;
  assign context_bus.seed = seed;
  assign context_bus.store_word = store_word;
  assign handover_ready = context_bus.handover_ready;
  assign seed_read = context_bus.seed_read;
  assign seed_index = context_bus.seed_index;
  assign store_read = context_bus.store_read;
  assign store_address = context_bus.store_address;
  assign done = context_bus.done;

  assign overflow_bus.valid = overflow_valid;
  assign overflow_bus.close = overflow_close;
  assign overflow_bus.record = overflow_record;
  assign overflow_ready = overflow_bus.ready;

  assign field_bus.ready = field_ready;
  assign field_valid = field_bus.valid;
  assign field_whole = field_bus.whole;
  assign field_data = field_bus.data;
  assign field_length = field_bus.length;
  assign field_last = field_bus.last;

  khb_cluster_emitter #(
      .TRIPLICATE(TRIPLICATE)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(idle),
      .cluster_field(cluster_field),
      .raw_field(raw_field),
      .empty_field(empty_field),
      .parity_error(parity_error),
      .seed_parity_error(seed_parity_error),
      .vote_disagree(vote_disagree)
  );

endmodule
