module khb_cluster_tx_checker
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic event_valid,
    input logic service_valid,
    input logic [WORD_W-1:0] event_data,
    input logic [WORD_W-1:0] service_data,
    input logic take_event,
    input logic take_service,
    input logic [OUTPUT_CREDIT_W-1:0] event_credit,
    input logic [OUTPUT_CREDIT_W-1:0] service_credit,
    input logic out_valid,
    input logic out_channel,
    input logic [WORD_W-1:0] out_data,
    input logic out_credit_event,
    input logic out_credit_service,
    input logic [1:0] credit_error,
    input logic header_sent,
    input logic payload_sent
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

  localparam logic [OUTPUT_CREDIT_W-1:0] CREDIT_MAX = OUTPUT_CREDIT_W'(OUTPUT_CREDITS);
  localparam int HISTORY = SERVICE_SHARE - 1;
  localparam int BALANCE_W = 32;

  logic event_eligible;
  logic service_eligible;
  logic both_eligible;
  logic [HISTORY-1:0] both_history;
  logic [HISTORY-1:0] service_history;
  logic [OUTPUT_CREDIT_W:0] event_sum;
  logic [OUTPUT_CREDIT_W:0] service_sum;
  logic [OUTPUT_CREDIT_W-1:0] event_expected;
  logic [OUTPUT_CREDIT_W-1:0] service_expected;

  // words seen on out_data against credits returned before them
  logic [BALANCE_W-1:0] event_balance;
  logic [BALANCE_W-1:0] service_balance;
  logic event_on_link;
  logic service_on_link;

  // credits held as the link sees them, one cycle behind because a word reaches out_data in
  // the cycle after it is taken
  logic event_returned;
  logic service_returned;
  logic [OUTPUT_CREDIT_W-1:0] event_held;
  logic [OUTPUT_CREDIT_W-1:0] service_held;
  logic [OUTPUT_CREDIT_W:0] event_held_sum;
  logic [OUTPUT_CREDIT_W:0] service_held_sum;

  // previous cycle
  logic running;
  logic take_previous;
  logic channel_previous;
  logic [WORD_W-1:0] data_previous;

  assign event_eligible = ready && event_valid && (event_credit != '0);
  assign service_eligible = ready && service_valid && (service_credit != '0);
  assign both_eligible = event_eligible && service_eligible;

  // last seven cycles
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      both_history <= '0;
      service_history <= '0;
    end else begin
      both_history <= {both_history[HISTORY-2:0], both_eligible};
      service_history <= {service_history[HISTORY-2:0], take_service};
    end
  end

  // reference credit counters
  assign event_sum   = {1'b0, event_expected} - take_event + (ready && out_credit_event);
  assign service_sum = {1'b0, service_expected} - take_service + (ready && out_credit_service);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_expected   <= '0;
      service_expected <= '0;
    end else begin
      event_expected <= (event_sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX :
          event_sum[OUTPUT_CREDIT_W-1:0];
      service_expected <= (service_sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX :
          service_sum[OUTPUT_CREDIT_W-1:0];
    end
  end

  // The balance counts every return, an excess one included, so it bounds the words from above
  // without the credit rule of the design.
  assign event_on_link   = out_valid && !out_channel;
  assign service_on_link = out_valid && out_channel;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_balance   <= '0;
      service_balance <= '0;
    end else begin
      event_balance <= event_balance + BALANCE_W'(ready && out_credit_event) -
          BALANCE_W'(event_on_link);
      service_balance <= service_balance + BALANCE_W'(ready && out_credit_service) -
          BALANCE_W'(service_on_link);
    end
  end

  assign event_held_sum   = {1'b0, event_held} - event_on_link + event_returned;
  assign service_held_sum = {1'b0, service_held} - service_on_link + service_returned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_returned <= 1'b0;
      service_returned <= 1'b0;
      event_held <= '0;
      service_held <= '0;
    end else begin
      event_returned <= ready && out_credit_event;
      service_returned <= ready && out_credit_service;
      event_held <= (event_held_sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX :
          event_held_sum[OUTPUT_CREDIT_W-1:0];
      service_held <= (service_held_sum > {1'b0, CREDIT_MAX}) ? CREDIT_MAX :
          service_held_sum[OUTPUT_CREDIT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    running <= rst_n;
    take_previous <= take_event || take_service;
    channel_previous <= take_service;
    data_previous <= take_service ? service_data : event_data;
  end

  // credits
  credits_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (event_credit <= CREDIT_MAX) && (service_credit <= CREDIT_MAX));

  credits_match_reference :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (event_credit == event_expected) && (service_credit == service_expected));

  credit_error_per_channel :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      credit_error == {service_sum > {1'b0, CREDIT_MAX}, event_sum > {1'b0, CREDIT_MAX}});

  words_within_returned_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!event_on_link || (event_balance != '0)) && (!service_on_link || (service_balance != '0)));

  words_within_held_credits :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!event_on_link || (event_held != '0)) && (!service_on_link || (service_held != '0)));

  // arbitration
  one_word_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(take_event && take_service));

  taken_only_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (!take_event || event_eligible) && (!take_service || service_eligible));

  no_idle_with_eligible_word :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (event_eligible || service_eligible) |-> (take_event || take_service));

  event_first :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (both_eligible && !(&both_history)) |-> take_event);

  service_share :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (both_eligible && (&both_history)) |-> (take_service || (|service_history)));

  // output register
  taken_word_on_link :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      running |-> (out_valid == take_previous) &&
      (!out_valid || ((out_channel == channel_previous) && (out_data == data_previous))));

  header_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_sent == (event_on_link && (out_data[WORD_W-1-:WORD_TYPE_W] == WORD_HEADER)));

  payload_counted :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      payload_sent == (event_on_link && (out_data[WORD_W-1-:WORD_TYPE_W] == WORD_RECORD)));

endmodule

bind khb_cluster_tx khb_cluster_tx_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .event_valid(event_bus.valid),
    .service_valid(service_bus.valid),
    .event_data(event_bus.data),
    .service_data(service_bus.data),
    .take_event(take_event),
    .take_service(take_service),
    .event_credit(event_credit),
    .service_credit(service_credit),
    .out_valid(out_valid),
    .out_channel(out_channel),
    .out_data(out_data),
    .out_credit_event(out_credit_event),
    .out_credit_service(out_credit_service),
    .credit_error(credit_error),
    .header_sent(header_sent),
    .payload_sent(payload_sent)
);
