module khb_entry_ghost_proof
  import khb_pkg::*;
#(
    parameter int LISTS = 4,
    parameter bit DIRECTED = 1'b0,
    parameter int SHAPE_ROLE = 2,
    parameter int HELD_WORD_ROLE = 2,
    parameter int GHOST_ROLE = 2,
    localparam int LIST_ID_W = $clog2(LISTS)
) (
    input logic clk,
    input logic [NUM_BANKS-1:0] append_request,
    input logic [NUM_BANKS-1:0][LIST_ID_W-1:0] append_choice,
    input logic [NUM_BANKS-1:0][COLUMN_W-1:0] append_column,
    input record_t [NUM_BANKS-1:0] append_data,
    input logic [NUM_BANKS-1:0] splice_request,
    input logic [NUM_BANKS-1:0][LIST_ID_W-1:0] splice_choice,
    input logic [NUM_BANKS-1:0] read_request,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] read_choice,
    input logic [NUM_BANKS-1:0] read_follow,
    input logic [NUM_BANKS-1:0] scrub_data_request,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] scrub_data_choice,
    input logic [NUM_BANKS-1:0] scrub_link_request,
    input logic [NUM_BANKS-1:0][ENTRY_W-1:0] scrub_link_choice
);

  // reset in the first cycle
  logic initialized;
  logic rst_n;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized;

  // stop here when the package was read without KHB_PROOF_SIZE
  if (NUM_BANKS != 2 || BANK_DEPTH != 16) begin : g_size_check
    $error("khb_entry_ghost_proof expects 2 banks of 16 entries");
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    khb_bank_ghost_harness #(
        .LISTS(LISTS),
        .COVERS(bank == 0),
        .DIRECTED(DIRECTED && bank == 0),
        .SHAPE_ROLE(SHAPE_ROLE),
        .HELD_WORD_ROLE(HELD_WORD_ROLE),
        .GHOST_ROLE(GHOST_ROLE)
    ) u_harness (
        .clk(clk),
        .rst_n(rst_n),
        .append_request(append_request[bank]),
        .append_choice(append_choice[bank]),
        .append_column(append_column[bank]),
        .append_data(append_data[bank]),
        .splice_request(splice_request[bank]),
        .splice_choice(splice_choice[bank]),
        .read_request(read_request[bank]),
        .read_choice(read_choice[bank]),
        .read_follow(read_follow[bank]),
        .scrub_data_request(scrub_data_request[bank]),
        .scrub_data_choice(scrub_data_choice[bank]),
        .scrub_link_request(scrub_link_request[bank]),
        .scrub_link_choice(scrub_link_choice[bank])
    );
  end

endmodule
