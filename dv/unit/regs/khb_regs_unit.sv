module khb_regs_unit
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

    // block state
    input logic [PHASE_W-1:0] phase,
    input logic [COLUMN_W:0] protocol_errors,
    input logic [1:0] credit_error,
    input logic [BUFFER_COUNT_W-1:0] buffer_corrected,
    input logic [BUFFER_COUNT_W-1:0] buffer_uncorrectable,
    input logic [QUEUE_COUNT_W-1:0] queue_corrected,
    input logic queue_uncorrectable,
    input logic [STATE_COUNT_W-1:0] state_corrected,
    input logic [STATE_COUNT_W-1:0] state_uncorrectable,

    // service channel
    output logic reply_valid,
    output logic report_request
);

  khb_timebase_if time_bus ();
  khb_stream_if #(.WIDTH(APB_ADDR_W + APB_DATA_W)) reply_bus ();

  counter_pulses_t pulses;
  config_t active_config;
  config_t next_config;
  logic [APB_DATA_W-1:0] report_data;

  assign time_bus.phase = phase;
  assign time_bus.boundary = phase == '0;
  assign time_bus.settle = phase == PHASE_W'(SETTLE_PHASE);
  assign time_bus.write_ptr = '0;
  assign time_bus.trigger_ptr = '0;
  assign time_bus.expiry_ptr = '0;
  assign time_bus.expiry_advance = 1'b0;
  assign reply_bus.ready = 1'b1;
  assign reply_valid = reply_bus.valid;

  always_comb begin
    pulses = '0;
    pulses.protocol_errors = protocol_errors;
    pulses.credit_error = credit_error;
    pulses.buffer_corrected = buffer_corrected;
    pulses.buffer_uncorrectable = buffer_uncorrectable;
    pulses.queue_corrected = queue_corrected;
    pulses.queue_uncorrectable = queue_uncorrectable;
    pulses.state_corrected = state_corrected;
    pulses.state_uncorrectable = state_uncorrectable;
  end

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
      .ready(1'b1),
      .bank_quarantined('0),
      .pulses(pulses),
      .active_config(active_config),
      .next_config(next_config),
      .reply_bus(reply_bus),
      .report_request(report_request),
      .report_address('0),
      .report_data(report_data)
  );

endmodule
