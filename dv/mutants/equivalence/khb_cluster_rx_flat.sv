module khb_cluster_rx_flat
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic in_ready,
    input logic in_valid,
    input logic in_channel,
    input logic [WORD_W-1:0] in_data,
    output logic in_credit_event,
    output logic in_credit_service,
    output logic event_valid,
    input logic event_ready,
    output logic [WORD_W-1:0] event_data,
    output logic event_error,
    output logic event_flush,
    output logic service_valid,
    input logic service_ready,
    output logic [WORD_W-1:0] service_data,
    output logic started,
    output logic overflow_error,
    output logic format_error,
    output logic parity_error,
    output logic vote_disagree
);

  khb_cluster_word_if event_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();

  assign event_bus.ready = event_ready;
  assign event_valid = event_bus.valid;
  assign event_data = event_bus.data;
  assign event_error = event_bus.error;
  assign event_flush = event_bus.flush;

  assign service_bus.ready = service_ready;
  assign service_valid = service_bus.valid;
  assign service_data = service_bus.data;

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
      .event_bus(event_bus),
      .service_bus(service_bus),
      .started(started),
      .overflow_error(overflow_error),
      .format_error(format_error),
      .parity_error(parity_error),
      .vote_disagree(vote_disagree)
  );

endmodule
