module khb_ingress_checker
  import khb_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ready,
    input logic granting,
    input logic take,
    input logic [NUM_COLUMNS-1:0] accepted,
    input logic [NUM_COLUMNS-1:0] pop,
    input logic [NUM_COLUMNS-1:0] fifo_full,
    input logic [NUM_COLUMNS-1:0][$clog2(COLUMN_CREDITS+1)-1:0] fifo_count,
    input logic [NUM_COLUMNS-1:0][COLUMN_CREDIT_W-1:0] credits,
    input logic [NUM_COLUMNS-1:0] column_credit,
    input logic [NUM_COLUMNS-1:0] violation,
    input logic [COLUMN_W:0] protocol_errors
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

  logic [NUM_COLUMNS-1:0] credits_in_range;
  logic [NUM_COLUMNS-1:0] credits_conserved;
  logic [NUM_COLUMNS-1:0] taken_before;
  int violations_before;

  always_comb begin
    for (int column = 0; column < NUM_COLUMNS; column++) begin
      credits_in_range[column] = credits[column] <= COLUMN_CREDIT_W'(COLUMN_CREDITS);
      credits_conserved[column] = int'(credits[column]) + int'(fifo_count[column]) +
          int'(column_credit[column]) <= COLUMN_CREDITS;
    end
  end

  always_ff @(posedge clk) begin
    taken_before <= pop;
    violations_before <= rst_n ? $countones(violation) : 0;
  end

  // fifo and credit bounds
  no_fifo_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (accepted & fifo_full) == '0);

  credits_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &credits_in_range);

  credits_never_exceed_four :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) &credits_conserved);

  // one credit per taken record
  one_record_per_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(
      pop
  ) && (take == (|pop)));

  credit_follows_take :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ready && !granting |=> !ready || column_credit == taken_before);

  no_take_while_granting :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) granting |-> !take);

  // nothing while ready is low
  idle_while_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !ready |-> accepted == '0 && !take && column_credit == '0);

  // every violation reported once
  violations_reported :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      int'(protocol_errors) == violations_before);

endmodule

bind khb_ingress khb_ingress_checker u_checker (.*);
