module khb_tmr_reg #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0,
    parameter bit TRIPLICATE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic [WIDTH-1:0] next,
    output logic [WIDTH-1:0] value,
    output logic disagree
);

  localparam int COPIES = TRIPLICATE ? 3 : 1;

  (* keep *)logic [WIDTH-1:0] copy[COPIES]  /* verilator public_flat_rw */;
  logic [WIDTH-1:0] held[COPIES];

  // The keep on the process reaches the flip-flops. On the array alone it only saves the net
  // names, and synthesis still merges the copies because they share clock, reset and next.
  for (genvar index = 0; index < COPIES; index++) begin : g_copy
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        copy[index] <= RESET_VALUE;
      end else begin
        copy[index] <= next;
      end
    end
  end

  // The whole-array read stops synthesis from mapping the copies to a memory, which would drop
  // the keep attributes and let the copies merge.
  assign held = copy;

  // One majority gate per bit. The next-state logic behind it is single, so voters per copy
  // would meet again in one gate and add area without removing the single point.
  if (TRIPLICATE) begin : g_vote
    assign value = (held[0] & held[1]) | (held[1] & held[2]) | (held[0] & held[2]);
    assign disagree = (held[0] != held[1]) || (held[1] != held[2]);
  end else begin : g_single
    assign value = held[0];
    assign disagree = 1'b0;
  end

endmodule
