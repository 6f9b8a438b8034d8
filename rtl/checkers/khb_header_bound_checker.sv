module khb_header_bound_checker
  import khb_pkg::*;
#(
    localparam int FIFO_COUNT_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic [CROSSING_W-1:0] trigger_ptr,
    input logic head_valid,
    input logic [TAG_W-1:0] head_tag,
    input logic [CROSSING_W-1:0] head_crossing,
    input logic [WINDOW_W-1:0] head_window_less_one,
    input logic builder_idle,
    input logic pop,
    input logic [FIFO_COUNT_W-1:0] fifo_count,
    input logic event_valid,
    input logic event_ready,
    input logic [WORD_W-1:0] event_data,
    input logic [OUTPUT_CREDIT_W-1:0] event_credit,
    input logic out_valid,
    input logic out_channel,
    input logic [WORD_W-1:0] out_data
);

  // Cycles with event credit from a closed head in front of an idle builder until its
  // header is taken by the output register.
  localparam int HEADER_BOUND = 5;
  localparam int WAIT_W = 4;

  // A clock edge can come at time zero, before reset has been applied, so the checks wait
  // for the first reset cycle.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  typedef enum logic [1:0] {
    FOLLOW_IDLE,
    FOLLOW_WAITING,
    FOLLOW_QUEUED
  } follow_e;

  follow_e stage;
  logic window_closed;
  logic start;
  logic word_taken;
  logic counted;
  logic header_taken;
  logic header_shown;
  logic [2:0] ahead;
  logic [WAIT_W-1:0] waited;
  header_word_t expected_header;

  assign window_closed = CROSSING_W'(trigger_ptr - head_crossing) >=
      CROSSING_W'(head_window_less_one);
  assign start = stage == FOLLOW_IDLE && head_valid && window_closed && builder_idle;
  assign word_taken = event_valid && event_ready;
  assign counted = ready && event_credit != '0;
  assign header_taken = stage == FOLLOW_QUEUED && word_taken && ahead == '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage <= FOLLOW_IDLE;
      waited <= '0;
      ahead <= '0;
      header_shown <= 1'b0;
    end else begin
      header_shown <= header_taken;
      case (stage)
        FOLLOW_IDLE: begin
          if (start) begin
            stage  <= pop ? FOLLOW_QUEUED : FOLLOW_WAITING;
            ahead  <= 3'(fifo_count) - 3'(word_taken);
            waited <= WAIT_W'(counted);
          end
        end
        FOLLOW_WAITING: begin
          if (pop) begin
            stage <= FOLLOW_QUEUED;
            ahead <= 3'(fifo_count) - 3'(word_taken);
          end
          waited <= waited + WAIT_W'(counted);
        end
        default: begin
          if (header_taken) begin
            stage <= FOLLOW_IDLE;
          end else if (word_taken) begin
            ahead <= ahead - 1'b1;
          end
          waited <= waited + WAIT_W'(counted);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      expected_header <= '{
          word_type: WORD_HEADER,
          tag: head_tag,
          crossing: head_crossing,
          window_less_one: head_window_less_one,
          reserved: '0
      };
    end
  end

  // the header leaves within the bound, with the fields of its trigger
  header_within_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      waited <= WAIT_W'(HEADER_BOUND));

  header_taken_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_taken |-> event_data == expected_header);

  header_on_output :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      header_shown |-> out_valid && !out_channel && out_data == expected_header);

endmodule

bind khb_top khb_header_bound_checker u_header_bound_checker (
    .clk(clk),
    .rst_n(rst_n),
    .ready(ready),
    .trigger_ptr(u_matcher.trigger_ptr),
    .head_valid(u_matcher.head_valid),
    .head_tag(u_matcher.head_tag),
    .head_crossing(u_matcher.head_crossing),
    .head_window_less_one(u_matcher.head_window_less_one),
    .builder_idle(u_matcher.u_builder.state == '0),
    .pop(u_matcher.queue_pop),
    .fifo_count(u_matcher.u_builder.fifo_count),
    .event_valid(event_bus.valid),
    .event_ready(event_bus.ready),
    .event_data(event_bus.data),
    .event_credit(u_output.event_credit),
    .out_valid(out_valid),
    .out_channel(out_channel),
    .out_data(out_data)
);
