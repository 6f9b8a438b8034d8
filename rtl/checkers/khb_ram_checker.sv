module khb_ram_checker #(
    parameter  int DEPTH = 512,
    localparam int AW    = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic read_enable,
    input logic [AW-1:0] read_address,
    input logic write_enable,
    input logic [AW-1:0] write_address
);

  // The ports hold random values until the first reset edge, so the check starts there. It
  // stays on during reset because a read in reset can still meet a write.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end
  end

  ports_never_meet :
  assert property (@(posedge clk) disable iff (!reset_seen)
      !(read_enable && write_enable && read_address == write_address));

endmodule

bind khb_ram_1r1w khb_ram_checker #(.DEPTH(DEPTH)) u_checker (.*);
