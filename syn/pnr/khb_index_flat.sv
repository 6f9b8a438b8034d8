module khb_index_flat
  import khb_pkg::*;
#(
    localparam int CLIENTS = 4
) (
    input logic clk,
    input logic rst_n,

    // timebase
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,

    // clients in the order admission, release, reader, scrubber
    input logic [CLIENTS-1:0] read_request,
    input logic [CLIENTS-1:0][CROSSING_W-1:0] read_slot,
    output logic [CLIENTS-1:0] read_grant,
    output logic [CLIENTS-1:0] read_yield,
    output logic [CLIENTS-1:0] read_valid,
    output slot_t [CLIENTS-1:0] read_data,
    output slot_select_t [CLIENTS-1:0] read_uncorrectable,
    output slot_select_t [CLIENTS-1:0] read_corrected,
    input logic [CLIENTS-1:0] write_request,
    input logic [CLIENTS-1:0][CROSSING_W-1:0] write_slot,
    input slot_select_t [CLIENTS-1:0] write_select,
    input slot_t [CLIENTS-1:0] write_data,

    output logic clearing,
    output logic corrected,
    output logic uncorrectable
);

  khb_timebase_if time_bus ();
  khb_index_if client_bus[CLIENTS] ();

  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;

  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    assign client_bus[client].read_request = read_request[client];
    assign client_bus[client].read_slot = read_slot[client];
    assign read_grant[client] = client_bus[client].read_grant;
    assign read_yield[client] = client_bus[client].read_yield;
    assign read_valid[client] = client_bus[client].read_valid;
    assign read_data[client] = client_bus[client].read_data;
    assign read_uncorrectable[client] = client_bus[client].read_uncorrectable;
    assign read_corrected[client] = client_bus[client].read_corrected;
    assign client_bus[client].write_request = write_request[client];
    assign client_bus[client].write_slot = write_slot[client];
    assign client_bus[client].write_select = write_select[client];
    assign client_bus[client].write_data = write_data[client];
  end

  khb_crossing_index u_index (
      .clk(clk),
      .rst_n(rst_n),
      .time_bus(time_bus),
      .admission_bus(client_bus[0]),
      .release_bus(client_bus[1]),
      .reader_bus(client_bus[2]),
      .scrub_bus(client_bus[3]),
      .clearing(clearing),
      .corrected(corrected),
      .uncorrectable(uncorrectable)
  );

endmodule
