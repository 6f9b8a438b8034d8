module khb_service_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic reply_valid,
    input logic [APB_ADDR_W+APB_DATA_W-1:0] reply_data,
    output logic reply_ready,
    input logic report_request,
    output logic [APB_ADDR_W-1:0] report_address,
    input logic [APB_DATA_W-1:0] report_data,
    output logic service_valid,
    output logic [WORD_W-1:0] service_data,
    input logic service_ready
);

  khb_stream_if #(.WIDTH(APB_ADDR_W + APB_DATA_W)) reply_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();

  assign reply_bus.valid = reply_valid;
  assign reply_bus.data = reply_data;
  assign reply_ready = reply_bus.ready;
  assign service_valid = service_bus.valid;
  assign service_data = service_bus.data;
  assign service_bus.ready = service_ready;

  khb_service u_service (
      .clk(clk),
      .rst_n(rst_n),
      .reply_bus(reply_bus),
      .report_request(report_request),
      .report_address(report_address),
      .report_data(report_data),
      .service_bus(service_bus)
  );

endmodule
