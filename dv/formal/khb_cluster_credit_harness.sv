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

  logic check;
  logic out_valid;
  logic out_channel;
  logic [WORD_W-1:0] out_data;

  khb_cluster_proof_reset u_reset (
      .clk  (clk),
      .rst_n(rst_n),
      .check(check)
  );

  assign event_bus.valid = event_valid;
  assign event_bus.data  = event_data;

  khb_cluster_tx_env u_env (
      .clk(clk),
      .rst_n(rst_n),
      .event_bus(event_bus),
      .ready(ready),
      .service_valid(service_valid),
      .service_data(service_data),
      .out_credit_event(out_credit_event),
      .out_credit_service(out_credit_service),
      .out_valid(out_valid),
      .out_channel(out_channel),
      .out_data(out_data)
  );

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
    if (check) begin
      assert (!event_sent || event_held != '0);
      assert (!service_sent || service_held != '0);
    end
  end

  // counters for the induction
  always_comb begin
    if (check) begin
      assert (u_env.u_tx.event_credit == event_held_next);
      assert (u_env.u_tx.service_credit == service_held_next);
    end
  end

  always_comb begin
    if (check) begin
      cover (event_sent && event_held == 1 && event_returned);
    end
  end

endmodule
