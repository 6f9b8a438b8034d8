module khb_cluster_tx_env
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // event words from the user, service words and the link free
    khb_stream_if event_bus,
    input logic ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service,

    output logic out_valid,
    output logic out_channel,
    output logic [WORD_W-1:0] out_data
);

  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();

  logic [1:0] credit_error;
  logic header_sent;
  logic payload_sent;
  logic vote_disagree;

  assign service_bus.valid = service_valid;
  assign service_bus.data  = service_data;

  khb_cluster_tx #(
      .TRIPLICATE(1'b1)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .event_bus(event_bus),
      .service_bus(service_bus),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .credit_error(credit_error),
      .header_sent(header_sent),
      .payload_sent(payload_sent),
      .vote_disagree(vote_disagree)
  );

endmodule
