module khb_ingress_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [NUM_COLUMNS-1:0] column_valid,
    input logic [NUM_COLUMNS-1:0][RECORD_W-1:0] column_record,
    output logic [NUM_COLUMNS-1:0] column_credit,
    output logic record_valid,
    output column_record_t record_data,
    input logic record_ready,
    output logic [COLUMN_W:0] protocol_errors
);

  khb_stream_if #(.WIDTH($bits(column_record_t))) record_bus ();

  assign record_valid = record_bus.valid;
  assign record_data = record_bus.data;
  assign record_bus.ready = record_ready;

  khb_ingress u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .ready(ready),
      .column_valid(column_valid),
      .column_record(column_record),
      .column_credit(column_credit),
      .record_bus(record_bus),
      .protocol_errors(protocol_errors)
  );

endmodule
