module khb_cluster_finder_unit
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // fill requests
    input logic fill_valid,
    output logic fill_ready,
    input logic [1:0] fill_op,
    input logic [WORD_W-1:0] fill_word,
    input logic [$bits(cluster_record_t)-1:0] fill_record,
    input logic fill_last,
    input logic fill_error,
    input logic fill_overflow,
    output logic header_ready,

    // hand-over and context reads
    output logic handover_valid,
    input logic handover_ready,
    output logic handover_context,
    output logic [$bits(context_t)-1:0] descriptor,
    input logic seed_read,
    input logic [RECORD_INDEX_W-1:0] seed_index,
    output logic [$bits(seed_t)-1:0] seed,
    input logic store_read,
    input logic [STORE_ADDRESS_W-1:0] store_address,
    output logic [STORE_WORD_W-1:0] store_word,
    input logic done,

    output logic contexts_empty,
    output logic vote_disagree
);

  khb_cluster_fill_if fill_bus ();
  khb_cluster_context_if context_bus ();

  // fill port
  assign fill_bus.valid = fill_valid;
  assign fill_bus.op = fill_op_e'(fill_op);
  assign fill_bus.word = fill_word;
  assign fill_bus.record = fill_record;
  assign fill_bus.last = fill_last;
  assign fill_bus.error = fill_error;
  assign fill_bus.overflow = fill_overflow;
  assign fill_ready = fill_bus.ready;
  assign header_ready = fill_bus.header_ready;

  // emitter side
  assign handover_valid = context_bus.handover_valid;
  assign context_bus.handover_ready = handover_ready;
  assign handover_context = context_bus.handover_context;
  assign descriptor = context_bus.descriptor;
  assign context_bus.seed_read = seed_read;
  assign context_bus.seed_index = seed_index;
  assign seed = context_bus.seed;
  assign context_bus.store_read = store_read;
  assign context_bus.store_address = store_address;
  assign store_word = context_bus.store_word;
  assign context_bus.done = done;

  khb_cluster_finder #(
      .TRIPLICATE(TRIPLICATE)
  ) u_finder (
      .clk(clk),
      .rst_n(rst_n),
      .fill_bus(fill_bus),
      .context_bus(context_bus),
      .contexts_empty(contexts_empty),
      .vote_disagree(vote_disagree)
  );

endmodule
