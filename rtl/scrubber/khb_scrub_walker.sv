module khb_scrub_walker
  import khb_pkg::*;
#(
    parameter int DEPTH = BANK_DEPTH,
    parameter int INTERVAL_W = 8,
    parameter int PASS_W = 16,
    localparam int ADDRESS_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [INTERVAL_W-1:0] interval,
    input logic start_hold,
    output logic request,
    input logic grant,
    output logic [ADDRESS_W-1:0] address,
    output logic [PASS_W-1:0] passes  /* verilator public_flat_rd */
);

  localparam logic [ADDRESS_W-1:0] LAST_ADDRESS = ADDRESS_W'(DEPTH - 1);

  logic [INTERVAL_W-1:0] wait_count;
  logic pass_end;

  assign request  = enable && wait_count == '0 && !(address == '0 && start_hold);
  assign pass_end = grant && address == LAST_ADDRESS;

  // rate limit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_count <= '0;
    end else if (grant) begin
      wait_count <= (interval == '0) ? '0 : interval - 1'b1;
    end else if (wait_count != '0) begin
      wait_count <= wait_count - 1'b1;
    end
  end

  // position and finished passes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      address <= '0;
      passes  <= '0;
    end else if (grant) begin
      address <= pass_end ? '0 : address + 1'b1;
      if (pass_end) begin
        passes <= passes + 1'b1;
      end
    end
  end

endmodule
