module khb_output_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic event_valid,
    input logic [WORD_W-1:0] event_data,
    output logic event_ready,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    output logic service_ready,
    output logic out_valid,
    output logic out_channel,
    output logic [WORD_W-1:0] out_data,
    input logic out_credit_event,
    input logic out_credit_service,
    output logic [1:0] credit_error
);

  khb_stream_if #(.WIDTH(WORD_W)) event_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();

  assign event_bus.valid = event_valid;
  assign event_bus.data = event_data;
  assign event_ready = event_bus.ready;
  assign service_bus.valid = service_valid;
  assign service_bus.data = service_data;
  assign service_ready = service_bus.ready;

  khb_output u_output (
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
      .credit_error(credit_error)
  );

endmodule
