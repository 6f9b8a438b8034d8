module khb_scrub_index_walker
  import khb_pkg::*;
#(
    parameter int INTERVAL_W = 8,
    parameter int PASS_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [INTERVAL_W-1:0] interval,
    input logic pass_hold,
    khb_index_if.client index_bus,
    output logic [NUM_BANKS-1:0] quarantine,
    output logic slot_valid,
    output logic [CROSSING_W-1:0] slot_index,
    output slot_t slot_data,
    output slot_select_t slot_uncorrectable,
    output logic [PASS_W-1:0] passes
);

  logic [CROSSING_W-1:0] read_slot;
  logic [CROSSING_W-1:0] granted_slot;
  logic [CROSSING_W-1:0] presented_slot;
  slot_select_t repair_select;

  // slot sequence
  khb_scrub_walker #(
      .DEPTH(NUM_SLOTS),
      .INTERVAL_W(INTERVAL_W),
      .PASS_W(PASS_W)
  ) u_walker (
      .clk(clk),
      .rst_n(rst_n),
      .enable(enable),
      .interval(interval),
      .start_hold(pass_hold),
      .request(index_bus.read_request),
      .grant(index_bus.read_grant),
      .address(read_slot),
      .passes(passes)
  );

  assign index_bus.read_slot = read_slot;

  always_ff @(posedge clk) begin
    granted_slot   <= read_slot;
    presented_slot <= granted_slot;
  end

  // The index merges every write up to this cycle into the presented slot and clears the
  // corrected flag of each codeword it overwrote, so the write-back never undoes a newer write.
  assign repair_select = index_bus.read_valid ?
      index_bus.read_corrected & ~index_bus.read_uncorrectable : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_bus.write_request <= 1'b0;
      index_bus.write_select <= '0;
      quarantine <= '0;
    end else begin
      index_bus.write_request <= repair_select != '0;
      index_bus.write_select <= repair_select;
      quarantine <= index_bus.read_valid ? index_bus.read_uncorrectable.list : '0;
    end
  end

  always_ff @(posedge clk) begin
    index_bus.write_slot <= presented_slot;
    index_bus.write_data <= index_bus.read_data;
  end

  // slots to the audit in walk order
  assign slot_valid = index_bus.read_valid;
  assign slot_index = presented_slot;
  assign slot_data = index_bus.read_data;
  assign slot_uncorrectable = index_bus.read_uncorrectable;

endmodule
