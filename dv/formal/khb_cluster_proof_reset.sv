module khb_cluster_proof_reset (
    input  logic clk,
    input  logic rst_n,
    output logic check
);

  // reset in the first cycle
  logic initialized;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  always_comb begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  assign check = initialized && rst_n;

endmodule
