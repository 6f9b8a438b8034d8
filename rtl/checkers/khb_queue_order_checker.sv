module khb_queue_order_checker
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [TAG_W-1:0] push_tag,
    input logic [CROSSING_W-1:0] push_crossing,
    input logic [WINDOW_W-1:0] push_window_less_one,
    input logic [RUN_INDEX_W-1:0] push_first_run,
    input logic pop,
    input logic head_valid,
    input logic [TAG_W-1:0] head_tag,
    input logic [CROSSING_W-1:0] head_crossing,
    input logic [WINDOW_W-1:0] head_window_less_one,
    input logic [RUN_INDEX_W-1:0] head_first_run,
    input logic head_uncorrectable,
    input logic [TRIGGER_INDEX_W:0] count
);

  localparam int FIELDS_W = TAG_W + CROSSING_W + WINDOW_W + RUN_INDEX_W;

  // The simulator can see a clock edge at time zero, before the testbench drives reset, so
  // the checks start once a reset has been seen.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  // triggers in the order they were pushed
  logic [FIELDS_W-1:0] pushed[TRIGGER_DEPTH];
  logic [TRIGGER_INDEX_W-1:0] push_index;
  logic [TRIGGER_INDEX_W-1:0] pop_index;
  logic pop_taken;

  assign pop_taken = pop && count != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_index <= '0;
      pop_index  <= '0;
    end else begin
      if (push) begin
        pushed[push_index] <= {push_tag, push_crossing, push_window_less_one, push_first_run};
        push_index <= push_index + 1'b1;
      end
      if (pop_taken) begin
        pop_index <= pop_index + 1'b1;
      end
    end
  end

  // triggers leave in order, each once
  pop_of_valid_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) pop |-> head_valid);

  no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      push |-> count < (TRIGGER_INDEX_W + 1)'(TRIGGER_DEPTH));

  head_in_push_order :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      pop_taken && !head_uncorrectable |->
      {head_tag, head_crossing, head_window_less_one, head_first_run} == pushed[pop_index]);

endmodule

bind khb_trigger_queue khb_queue_order_checker u_order_checker (.*);
