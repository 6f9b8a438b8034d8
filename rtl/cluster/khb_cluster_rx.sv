module khb_cluster_rx
  import khb_pkg::*;
  import khb_cluster_pkg::*;
#(
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // input link
    input logic in_ready,
    input logic in_valid,
    input logic in_channel,
    input logic [WORD_W-1:0] in_data,
    output logic in_credit_event,
    output logic in_credit_service,

    // buffered words
    khb_cluster_word_if.source event_bus,
    khb_stream_if.source service_bus,

    // status and counter pulses
    output logic started,
    output logic overflow_error,
    output logic format_error,
    output logic parity_error,
    output logic vote_disagree
);

  localparam int CHANNELS = 2;
  localparam int CHANNEL_EVENT = 0;
  localparam int CHANNEL_SERVICE = 1;
  localparam logic [RX_COUNT_W:0] DEPTH = (RX_COUNT_W + 1)'(RX_DEPTH);
  localparam logic [RX_INDEX_W-1:0] LAST_PLACE = RX_INDEX_W'(RX_DEPTH - 1);

  typedef struct packed {
    logic [RX_INDEX_W-1:0] write_pointer;
    logic [RX_INDEX_W-1:0] read_pointer;
    logic [RX_COUNT_W-1:0] count;
    logic [RX_COUNT_W-1:0] granted;
  } buffer_state_t;

  typedef struct packed {
    logic started;
    logic credit_service;
    logic credit_event;
  } grant_state_t;

  localparam int BUFFER_STATE_W = $bits(buffer_state_t);
  localparam int GRANT_STATE_W = $bits(grant_state_t);

  function automatic logic [RX_INDEX_W-1:0] next_place(input logic [RX_INDEX_W-1:0] place);
    return (place == LAST_PLACE) ? '0 : place + 1'b1;
  endfunction

  // {parity, word}, even parity
  logic [WORD_W:0] event_buffer[RX_DEPTH]  /* verilator public_flat_rw */;
  logic [WORD_W:0] service_buffer[RX_DEPTH]  /* verilator public_flat_rw */;

  buffer_state_t state[CHANNELS];
  buffer_state_t state_next[CHANNELS];
  logic [CHANNELS-1:0] state_disagree;
  grant_state_t grant;
  grant_state_t grant_next;
  logic grant_disagree;

  logic [CHANNELS-1:0] credit_pulse;
  logic [CHANNELS-1:0] arrival;
  logic [CHANNELS-1:0] usable;
  logic [CHANNELS-1:0] store;
  logic [CHANNELS-1:0] pop;
  logic [CHANNELS-1:0] room;
  logic [CHANNELS-1:0] present;
  logic [WORD_W:0] event_head;
  logic [WORD_W:0] service_head;
  logic [WORD_W:0] stored_word;
  logic service_failed;
  logic service_foreign;
  logic service_drop;

  assign credit_pulse = {grant.credit_service, grant.credit_event};

  // arrivals
  // The credit on the link in this cycle is already in the granted count, but the sender can use
  // it only from the next cycle, so it is left out of the credits a word may use.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_arrival
    assign arrival[channel] = in_ready && in_valid && (in_channel == 1'(channel));
    assign usable[channel] = state[channel].granted > RX_COUNT_W'(credit_pulse[channel]);
    assign store[channel] = arrival[channel] && usable[channel];
    assign room[channel] = ({1'b0, state[channel].granted} + {1'b0, state[channel].count}) < DEPTH;
    assign present[channel] = in_ready && (state[channel].count != '0);
  end

  assign overflow_error = |(arrival & ~usable);

  // storage
  assign stored_word = {^in_data, in_data};

  always_ff @(posedge clk) begin
    if (store[CHANNEL_EVENT]) begin
      event_buffer[state[CHANNEL_EVENT].write_pointer] <= stored_word;
    end
    if (store[CHANNEL_SERVICE]) begin
      service_buffer[state[CHANNEL_SERVICE].write_pointer] <= stored_word;
    end
  end

  // event words to the parser
  assign event_head = event_buffer[state[CHANNEL_EVENT].read_pointer];
  assign event_bus.valid = present[CHANNEL_EVENT];
  assign event_bus.data = event_head[WORD_W-1:0];
  assign event_bus.error = ^event_head;
  assign event_bus.flush = !in_ready;
  assign pop[CHANNEL_EVENT] = event_bus.valid && event_bus.ready;

  // service words to the transmitter
  // A word that fails its parity check counts only as a parity error, because its type bits
  // cannot be trusted.
  assign service_head = service_buffer[state[CHANNEL_SERVICE].read_pointer];
  assign service_failed = ^service_head;
  assign service_foreign = service_head[WORD_W-1-:WORD_TYPE_W] != WORD_SERVICE;
  assign service_drop = present[CHANNEL_SERVICE] && (service_failed || service_foreign);
  assign service_bus.valid = present[CHANNEL_SERVICE] && !service_failed && !service_foreign;
  assign service_bus.data = service_head[WORD_W-1:0];
  assign pop[CHANNEL_SERVICE] = (service_bus.valid && service_bus.ready) || service_drop;

  assign parity_error = service_drop && service_failed;
  assign format_error = service_drop && !service_failed;

  // buffer state
  // A low in_ready empties the buffers and forgets the credits granted, as the sender zeroes its
  // own credit count while its ready is low.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      state_next[channel] = state[channel];
      if (!in_ready) begin
        state_next[channel] = '0;
      end else begin
        if (store[channel]) begin
          state_next[channel].write_pointer = next_place(state[channel].write_pointer);
        end
        if (pop[channel]) begin
          state_next[channel].read_pointer = next_place(state[channel].read_pointer);
        end
        state_next[channel].count = state[channel].count + RX_COUNT_W'(store[channel]) -
            RX_COUNT_W'(pop[channel]);
        state_next[channel].granted = state[channel].granted + RX_COUNT_W'(room[channel]) -
            RX_COUNT_W'(store[channel]);
      end
    end
  end

  khb_tmr_reg #(
      .WIDTH(BUFFER_STATE_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_event_state (
      .clk(clk),
      .rst_n(rst_n),
      .next(state_next[CHANNEL_EVENT]),
      .value(state[CHANNEL_EVENT]),
      .disagree(state_disagree[CHANNEL_EVENT])
  );

  khb_tmr_reg #(
      .WIDTH(BUFFER_STATE_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_service_state (
      .clk(clk),
      .rst_n(rst_n),
      .next(state_next[CHANNEL_SERVICE]),
      .value(state[CHANNEL_SERVICE]),
      .disagree(state_disagree[CHANNEL_SERVICE])
  );

  // credit grant
  assign grant_next.started = in_ready;
  assign grant_next.credit_event = in_ready && room[CHANNEL_EVENT];
  assign grant_next.credit_service = in_ready && room[CHANNEL_SERVICE];

  khb_tmr_reg #(
      .WIDTH(GRANT_STATE_W),
      .TRIPLICATE(TRIPLICATE)
  ) u_grant (
      .clk(clk),
      .rst_n(rst_n),
      .next(grant_next),
      .value(grant),
      .disagree(grant_disagree)
  );

  assign in_credit_event = grant.credit_event;
  assign in_credit_service = grant.credit_service;
  assign started = grant.started;

  assign vote_disagree = (|state_disagree) || grant_disagree;

endmodule
