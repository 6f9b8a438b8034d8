module khb_regs_flat
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // apb
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    // timebase
    input logic [PHASE_W-1:0] phase,
    input logic boundary,
    input logic settle,
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,

    input logic ready,
    input logic [NUM_BANKS-1:0] bank_quarantined,
    input counter_pulses_t pulses,
    output config_t active_config,
    output config_t next_config,

    // service channel
    output logic reply_valid,
    output logic [APB_ADDR_W+APB_DATA_W-1:0] reply_data,
    input logic reply_ready,
    output logic report_request,
    input logic [APB_ADDR_W-1:0] report_address,
    output logic [APB_DATA_W-1:0] report_data
);

  khb_timebase_if time_bus ();
  khb_stream_if #(.WIDTH(APB_ADDR_W + APB_DATA_W)) reply_bus ();

  assign time_bus.phase = phase;
  assign time_bus.boundary = boundary;
  assign time_bus.settle = settle;
  assign time_bus.write_ptr = write_ptr;
  assign time_bus.trigger_ptr = trigger_ptr;
  assign time_bus.expiry_ptr = expiry_ptr;

  assign reply_valid = reply_bus.valid;
  assign reply_data = reply_bus.data;
  assign reply_bus.ready = reply_ready;

  khb_regs u_regs (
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
      .time_bus(time_bus),
      .ready(ready),
      .bank_quarantined(bank_quarantined),
      .pulses(pulses),
      .active_config(active_config),
      .next_config(next_config),
      .reply_bus(reply_bus),
      .report_request(report_request),
      .report_address(report_address),
      .report_data(report_data)
  );

endmodule
