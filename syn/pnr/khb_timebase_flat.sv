module khb_timebase_flat
  import khb_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [CROSSING_W-1:0] latency_next,
    output logic [PHASE_W-1:0] phase,
    output logic boundary,
    output logic settle,
    output logic [CROSSING_W-1:0] write_ptr,
    output logic [CROSSING_W-1:0] trigger_ptr,
    output logic [CROSSING_W-1:0] expiry_ptr,
    input logic expiry_advance,
    output logic pointer_disagree
);

  khb_timebase_if time_bus ();

  khb_timebase #(
      .TRIPLICATE(TRIPLICATE)
  ) u_timebase (
      .clk(clk),
      .rst_n(rst_n),
      .latency_next(latency_next),
      .time_bus(time_bus),
      .pointer_disagree(pointer_disagree)
  );

  assign phase = time_bus.phase;
  assign boundary = time_bus.boundary;
  assign settle = time_bus.settle;
  assign write_ptr = time_bus.write_ptr;
  assign trigger_ptr = time_bus.trigger_ptr;
  assign expiry_ptr = time_bus.expiry_ptr;
  assign time_bus.expiry_advance = expiry_advance;

endmodule
