module khb_secded_upset_harness
  import khb_pkg::*;
#(
    localparam int PORTS = 2,
    localparam int MAX_W = RECORD_W,
    localparam int MAX_CODE_W = MAX_W + secded_check_width(MAX_W)
) (
    input logic [PORTS-1:0][MAX_W-1:0] value,
    input logic [PORTS-1:0][MAX_CODE_W-1:0] flip
);

  // data word and link word at the proof size
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int WORD_W = port == 0 ? RECORD_W : LINK_W;
    localparam int CODE_W = WORD_W + secded_check_width(WORD_W);

    logic [CODE_W-1:0] codeword;
    logic [WORD_W-1:0] decoded;
    logic corrected;
    logic uncorrectable;

    khb_secded_encode #(
        .DATA_W(WORD_W)
    ) u_encode (
        .data(value[port][WORD_W-1:0]),
        .codeword(codeword)
    );

    khb_secded_decode #(
        .DATA_W(WORD_W)
    ) u_decode (
        .codeword(codeword ^ flip[port][CODE_W-1:0]),
        .data(decoded),
        .corrected(corrected),
        .uncorrectable(uncorrectable)
    );

    // a single flip in any bit decodes to the stored value
    always_comb begin
      if ($countones(flip[port][CODE_W-1:0]) == 1) begin
        assert (decoded == value[port][WORD_W-1:0] && corrected && !uncorrectable);
      end
    end
  end

endmodule
