module khb_formal_facts #(
    parameter int WIDTH = 1,
    parameter int ROLE  = 2
) (
    input logic [WIDTH-1:0] facts
);

  // role 2 asserts every fact, role 1 assumes every fact, role 0 leaves them out
  always_comb begin
    for (int index = 0; index < WIDTH; index++) begin
      if (ROLE == 2) begin
        assert (facts[index]);
      end else if (ROLE == 1) begin
        assume (facts[index]);
      end
    end
  end

endmodule
