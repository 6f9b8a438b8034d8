module khb_tmr_checker #(
    parameter int WIDTH = 1,
    parameter bit TRIPLICATE = 1'b1,
    localparam int COPIES = TRIPLICATE ? 3 : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] next,
    input logic [WIDTH-1:0] held[COPIES],
    input logic [WIDTH-1:0] value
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

  // one wrong copy never changes the value
  if (TRIPLICATE) begin : g_vote
    logic [WIDTH-1:0] loaded;
    logic loaded_valid;
    logic [2:0] copy_correct;

    always_ff @(posedge clk) begin
      loaded <= next;
      loaded_valid <= rst_n && reset_seen;
    end

    for (genvar copy = 0; copy < 3; copy++) begin : g_copy
      assign copy_correct[copy] = held[copy] == loaded;
    end

    single_upset_masked :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !loaded_valid)
        2'(copy_correct[0]) + 2'(copy_correct[1]) + 2'(copy_correct[2]) >= 2'd2 |-> value == loaded);
  end else begin : g_single
    logic unused_next;

    assign unused_next = ^next;

    single_copy_value :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) value == held[0]);
  end

endmodule

bind khb_tmr_reg khb_tmr_checker #(
    .WIDTH(WIDTH),
    .TRIPLICATE(TRIPLICATE)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .next (next),
    .held (held),
    .value(value)
);
