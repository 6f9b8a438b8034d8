module khb_scrub_writeback_harness
  import khb_pkg::*;
#(
    localparam int PORTS = 2,
    localparam int MAX_W = RECORD_W
) (
    input logic clk,

    // data port and link port of the bank
    input logic [PORTS-1:0] port_free,
    input logic [PORTS-1:0] other_write,
    input logic [PORTS-1:0][ENTRY_W-1:0] other_address,
    input logic [PORTS-1:0][MAX_W-1:0] other_data,

    // walkers and read results
    input logic [PORTS-1:0] scrub_request,
    input logic [PORTS-1:0][ENTRY_W-1:0] scrub_entry,
    input logic [PORTS-1:0] read_corrected,
    input logic [PORTS-1:0] read_uncorrectable,
    input logic [PORTS-1:0][MAX_W-1:0] read_data,

    // word followed by the ghost, fixed at reset
    input logic [PORTS-1:0][ENTRY_W-1:0] followed_choice
);

  // reset in the first cycle
  logic initialized;
  logic rst_n;

  initial initialized = 1'b0;

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
  end

  assign rst_n = initialized;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    localparam int WORD_W = port == 0 ? RECORD_W : LINK_W;

    logic scrub_grant;
    logic write;
    logic [ENTRY_W-1:0] write_address;
    logic [WORD_W-1:0] write_data;
    logic writeback_grant;
    logic [ENTRY_W-1:0] writeback_entry;
    logic [WORD_W-1:0] writeback_data;
    logic scrub_room;

    khb_bank_scrub #(
        .WIDTH(WORD_W)
    ) u_scrub (
        .clk(clk),
        .rst_n(rst_n),
        .scrub_grant(scrub_grant),
        .scrub_entry(scrub_entry[port]),
        .write(write),
        .write_address(write_address),
        .read_corrected(read_corrected[port]),
        .read_uncorrectable(read_uncorrectable[port]),
        .read_data(read_data[port][WORD_W-1:0]),
        .port_free(port_free[port]),
        .writeback_grant(writeback_grant),
        .writeback_entry(writeback_entry),
        .writeback_data(writeback_data),
        .scrub_room(scrub_room),
        .scrub_done(),
        .scrub_corrected(),
        .scrub_uncorrectable(),
        .scrub_written()
    );

    // port shared as in the bank
    // Every other client outranks the scrub, so port_free is low whenever one of them writes, and
    // the port writes the write-back word only when no one else uses it.
    always_comb begin
      if (other_write[port]) begin
        assume (!port_free[port]);
      end
    end

    assign scrub_grant = scrub_request[port] && scrub_room && port_free[port] && !writeback_grant;
    assign write = other_write[port] || writeback_grant;
    assign write_address = other_write[port] ? other_address[port] : writeback_entry;
    assign write_data = other_write[port] ? other_data[port][WORD_W-1:0] : writeback_data;

    // stored value of the followed word
    logic [ENTRY_W-1:0] followed;
    logic [WORD_W-1:0] stored;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        followed <= followed_choice[port];
      end
    end

    always_ff @(posedge clk) begin
      if (write && write_address == followed) begin
        stored <= write_data;
      end
    end

    // A scrub read of the followed word returns the value stored at its grant, two cycles later,
    // unless the word decoded as uncorrectable.
    logic read1_followed;
    logic read2_followed;
    logic [WORD_W-1:0] read1_value;
    logic [WORD_W-1:0] read2_value;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read1_followed <= 1'b0;
        read2_followed <= 1'b0;
      end else begin
        read1_followed <= scrub_grant && scrub_entry[port] == followed;
        read2_followed <= read1_followed;
      end
    end

    always_ff @(posedge clk) begin
      read1_value <= stored;
      read2_value <= read1_value;
    end

    always_comb begin
      if (read2_followed && !read_uncorrectable[port]) begin
        assume (read_data[port][WORD_W-1:0] == read2_value);
      end
    end

    // a write-back never changes the stored value
    always_comb begin
      if (initialized && rst_n) begin
        assert (!writeback_grant || writeback_entry != followed || writeback_data == stored);
      end
    end
  end

endmodule
