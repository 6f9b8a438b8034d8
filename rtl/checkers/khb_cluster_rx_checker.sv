module khb_cluster_rx_checker
  import khb_pkg::*;
  import khb_cluster_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic in_ready,
    input logic in_valid,
    input logic in_channel,
    input logic in_credit_event,
    input logic in_credit_service,
    input logic started,
    input logic overflow_error,
    input logic [1:0] store,
    input logic [RX_COUNT_W-1:0] event_count,
    input logic [RX_COUNT_W-1:0] event_granted,
    input logic [RX_COUNT_W-1:0] service_count,
    input logic [RX_COUNT_W-1:0] service_granted,
    input logic event_valid,
    input logic event_ready,
    input logic event_flush,
    input logic service_valid,
    input logic service_ready,
    input logic format_error,
    input logic parity_error
);

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  localparam int CHANNELS = 2;
  localparam logic [RX_COUNT_W:0] DEPTH = (RX_COUNT_W + 1)'(RX_DEPTH);

  logic [CHANNELS-1:0] credit_pulse;
  logic [CHANNELS-1:0] arrival;
  logic [RX_COUNT_W:0] event_load;
  logic [RX_COUNT_W:0] service_load;

  // credits the sender holds, counted from the pulses seen on the link
  logic [RX_COUNT_W:0] held[CHANNELS];
  logic [CHANNELS-1:0] sender_has_credit;

  // previous cycle
  logic running;
  logic in_ready_previous;
  logic [CHANNELS-1:0] room_previous;

  assign credit_pulse = {in_credit_service, in_credit_event};
  assign event_load   = {1'b0, event_granted} + {1'b0, event_count};
  assign service_load = {1'b0, service_granted} + {1'b0, service_count};

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel
    assign arrival[channel] = in_ready && in_valid && (in_channel == 1'(channel));
    assign sender_has_credit[channel] = held[channel] != '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !in_ready) begin
        held[channel] <= '0;
      end else begin
        held[channel] <= held[channel] + (RX_COUNT_W + 1)'(credit_pulse[channel]) -
            (RX_COUNT_W + 1)'(arrival[channel] && sender_has_credit[channel]);
      end
    end
  end

  always_ff @(posedge clk) begin
    running <= rst_n;
    in_ready_previous <= in_ready;
    room_previous <= {service_load < DEPTH, event_load < DEPTH};
  end

  // credits and buffer places
  granted_and_buffered_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (event_load <= DEPTH) && (service_load <= DEPTH));

  sender_credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (held[0] + {1'b0, event_count} <= DEPTH) && (held[1] + {1'b0, service_count} <= DEPTH));

  word_stored_only_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store == (arrival & sender_has_credit));

  overflow_exactly_without_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      overflow_error == |(arrival & ~sender_has_credit));

  // credit grant
  credit_only_while_started :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (in_credit_event || in_credit_service) |-> started);

  started_follows_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> (started == in_ready_previous));

  credit_for_every_free_place :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && in_ready_previous) |-> (credit_pulse == room_previous));

  // fall of in_ready
  nothing_offered_while_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !in_ready |-> event_flush && !event_valid && !service_valid && (store == '0));

  flush_only_while_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) event_flush |-> !in_ready);

  emptied_after_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (running && !in_ready_previous) |->
      (event_count == '0) && (event_granted == '0) && (service_count == '0) &&
      (service_granted == '0) && (credit_pulse == '0));

  // words leave only from a filled buffer
  event_word_buffered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      event_valid |-> (event_count != '0));

  service_word_buffered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (service_valid || format_error || parity_error) |-> (service_count != '0));

  stored_word_offered_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      store[0] |=> !in_ready || event_valid);

  one_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(format_error && parity_error) && !((format_error || parity_error) && service_valid));

  held_word_stays_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (event_valid && !event_ready && in_ready) |=> !in_ready || event_valid);

  // an upset deposited in the held word turns it into a parity drop
  held_service_word_stays_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (service_valid && !service_ready && in_ready) |=> !in_ready || service_valid || parity_error);

endmodule

bind khb_cluster_rx khb_cluster_rx_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_ready(in_ready),
    .in_valid(in_valid),
    .in_channel(in_channel),
    .in_credit_event(in_credit_event),
    .in_credit_service(in_credit_service),
    .started(started),
    .overflow_error(overflow_error),
    .store(store),
    .event_count(state[0].count),
    .event_granted(state[0].granted),
    .service_count(state[1].count),
    .service_granted(state[1].granted),
    .event_valid(event_bus.valid),
    .event_ready(event_bus.ready),
    .event_flush(event_bus.flush),
    .service_valid(service_bus.valid),
    .service_ready(service_bus.ready),
    .format_error(format_error),
    .parity_error(parity_error)
);
