module khb_cluster_top
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // input link, receiver side
    input logic in_ready,
    input logic in_valid,
    input logic in_channel,
    input logic [WORD_W-1:0] in_data,
    output logic in_credit_event,
    output logic in_credit_service,

    // output link, sender side
    output logic ready,
    output logic out_valid,
    output logic out_channel,
    output logic [WORD_W-1:0] out_data,
    input logic out_credit_event,
    input logic out_credit_service,

    // apb
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr
);

  khb_cluster_word_if event_words ();
  khb_stream_if #(.WIDTH(WORD_W)) service_words ();
  khb_cluster_fill_if fill_bus ();
  khb_cluster_context_if context_bus ();
  khb_cluster_overflow_if overflow_bus ();
  khb_cluster_field_if field_bus ();
  khb_cluster_field_if bypass_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) packed_words ();

  cluster_counts_t counts;
  logic compress_request;
  logic compress_active;
  logic mode_pending;
  logic started;
  logic contexts_empty;
  logic emitter_idle;
  logic packer_empty;
  logic pipeline_idle;
  logic rx_overflow_error;
  logic rx_format_error;
  logic rx_parity_error;
  logic parser_record_in;
  logic parser_overflow_record;
  logic parser_format_error;
  logic parser_parity_error;
  logic emitter_cluster_field;
  logic emitter_raw_field;
  logic emitter_empty_field;
  logic emitter_parity_error;
  logic emitter_seed_parity_error;
  logic tx_header_sent;
  logic tx_payload_sent;
  logic [1:0] tx_credit_error;
  logic rx_disagree;
  logic parser_disagree;
  logic finder_disagree;
  logic emitter_disagree;
  logic packer_disagree;
  logic tx_disagree;

  assign pipeline_idle = contexts_empty && emitter_idle && packer_empty;

  khb_cluster_rx #(
      .TRIPLICATE(TRIPLICATE)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .in_ready(in_ready),
      .in_valid(in_valid),
      .in_channel(in_channel),
      .in_data(in_data),
      .in_credit_event(in_credit_event),
      .in_credit_service(in_credit_service),
      .event_bus(event_words),
      .service_bus(service_words),
      .started(started),
      .overflow_error(rx_overflow_error),
      .format_error(rx_format_error),
      .parity_error(rx_parity_error),
      .vote_disagree(rx_disagree)
  );

  khb_cluster_parser #(
      .TRIPLICATE(TRIPLICATE)
  ) u_parser (
      .clk(clk),
      .rst_n(rst_n),
      .event_bus(event_words),
      .fill_bus(fill_bus),
      .overflow_bus(overflow_bus),
      .bypass_bus(bypass_bus),
      .compress_request(compress_request),
      .pipeline_idle(pipeline_idle),
      .compress_active(compress_active),
      .mode_pending(mode_pending),
      .record_in(parser_record_in),
      .overflow_record(parser_overflow_record),
      .format_error(parser_format_error),
      .parity_error(parser_parity_error),
      .vote_disagree(parser_disagree)
  );

  khb_cluster_finder #(
      .TRIPLICATE(TRIPLICATE)
  ) u_finder (
      .clk(clk),
      .rst_n(rst_n),
      .fill_bus(fill_bus),
      .context_bus(context_bus),
      .contexts_empty(contexts_empty),
      .vote_disagree(finder_disagree)
  );

  khb_cluster_emitter #(
      .TRIPLICATE(TRIPLICATE)
  ) u_emitter (
      .clk(clk),
      .rst_n(rst_n),
      .context_bus(context_bus),
      .overflow_bus(overflow_bus),
      .field_bus(field_bus),
      .idle(emitter_idle),
      .cluster_field(emitter_cluster_field),
      .raw_field(emitter_raw_field),
      .empty_field(emitter_empty_field),
      .parity_error(emitter_parity_error),
      .seed_parity_error(emitter_seed_parity_error),
      .vote_disagree(emitter_disagree)
  );

  khb_cluster_packer #(
      .TRIPLICATE(TRIPLICATE)
  ) u_packer (
      .clk(clk),
      .rst_n(rst_n),
      .field_bus(field_bus),
      .bypass_bus(bypass_bus),
      .word_bus(packed_words),
      .empty(packer_empty),
      .vote_disagree(packer_disagree)
  );

  khb_cluster_tx #(
      .TRIPLICATE(TRIPLICATE)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(packed_words),
      .service_bus(service_words),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(tx_credit_error),
      .header_sent(tx_header_sent),
      .payload_sent(tx_payload_sent),
      .vote_disagree(tx_disagree)
  );

  // counter pulses
  assign counts.event_sent = tx_header_sent;
  assign counts.record_in = parser_record_in;
  assign counts.cluster_field = emitter_cluster_field;
  assign counts.raw_field = emitter_raw_field;
  assign counts.overflow_record = parser_overflow_record;
  assign counts.empty_field = emitter_empty_field;
  assign counts.payload_word = tx_payload_sent;
  assign counts.format_error = {rx_format_error, parser_format_error};
  assign counts.overflow_error = rx_overflow_error;
  assign counts.parity_error = {
    emitter_seed_parity_error, emitter_parity_error, rx_parity_error, parser_parity_error
  };
  assign counts.credit_error = tx_credit_error;
  assign counts.vote_disagree = rx_disagree || parser_disagree || finder_disagree ||
      emitter_disagree || packer_disagree || tx_disagree;

  khb_cluster_regs #(
      .TRIPLICATE(TRIPLICATE)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .started(started),
      .compress_active(compress_active),
      .mode_pending(mode_pending),
      .counts(counts),
      .compress_request(compress_request),
      .ready(ready)
  );

endmodule
