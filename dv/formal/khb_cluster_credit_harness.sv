module khb_cluster_credit_harness
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic event_valid,
    input logic [WORD_W-1:0] event_data,
    input logic service_valid,
    input logic [WORD_W-1:0] service_data,
    input logic out_credit_event,
    input logic out_credit_service
);

  localparam logic [OUTPUT_CREDIT_W-1:0] CREDIT_MAX = OUTPUT_CREDIT_W'(OUTPUT_CREDITS);

  khb_stream_if #(.WIDTH(WORD_W)) event_bus ();
  khb_stream_if #(.WIDTH(WORD_W)) service_bus ();

  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;
  logic [1:0] credit_error;
  logic header_sent;
  logic payload_sent;
  logic vote_disagree;

  assign event_bus.valid   = event_valid;
  assign event_bus.data    = event_data;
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

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // credits held as the link sees them
  // A word on out_data was taken in the cycle before, so the returns of that cycle are kept
  // in a register and the count runs one cycle behind the link.
  logic event_returned;
  logic service_returned;
  logic event_sent;
  logic service_sent;
  logic [OUTPUT_CREDIT_W-1:0] event_held;
  logic [OUTPUT_CREDIT_W-1:0] service_held;
  logic [OUTPUT_CREDIT_W-1:0] event_held_next;
  logic [OUTPUT_CREDIT_W-1:0] service_held_next;

  function automatic logic [OUTPUT_CREDIT_W-1:0] held_after(input logic [OUTPUT_CREDIT_W-1:0] held,
                                                            input logic sent, input logic returned);
    logic [OUTPUT_CREDIT_W:0] sum;
    sum = {1'b0, held} - (OUTPUT_CREDIT_W + 1)'(sent) + (OUTPUT_CREDIT_W + 1)'(returned);
    return (sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX : sum[OUTPUT_CREDIT_W-1:0];
  endfunction

  assign event_sent = out_valid && !out_channel;
  assign service_sent = out_valid && out_channel;
  assign event_held_next = held_after(event_held, event_sent, event_returned);
  assign service_held_next = held_after(service_held, service_sent, service_returned);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_returned <= 1'b0;
      service_returned <= 1'b0;
      event_held <= '0;
      service_held <= '0;
    end else begin
      event_returned <= ready && out_credit_event;
      service_returned <= ready && out_credit_service;
      event_held <= event_held_next;
      service_held <= service_held_next;
    end
  end

  // no channel sends a word beyond the credits returned for it
  always_comb begin
    if (initialized && rst_n) begin
      assert (!event_sent || event_held != '0);
      assert (!service_sent || service_held != '0);
    end
  end

  // counters for the induction
  always_comb begin
    if (initialized && rst_n) begin
      assert (u_tx.event_credit == event_held_next);
      assert (u_tx.service_credit == service_held_next);
    end
  end

  always_comb begin
    if (initialized && rst_n) begin
      cover (event_sent && event_held == 1 && event_returned);
    end
  end

endmodule
