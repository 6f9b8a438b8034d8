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
    input logic [CROSSING_W-1:0] write_ptr,
    input logic [CROSSING_W-1:0] expiry_ptr,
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
  logic [CROSSING_W-1:0] slot_offset;
  logic [CROSSING_W-1:0] write_offset;
  logic unused_slot;
  slot_select_t repair_select;
  slot_t repair_data;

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

  // A slot past the write pointer holds no crossing and must be all zeros, so all six codewords
  // are written as zero and none of its errors is passed on. The clear of its own release can
  // land after the read, and is only repeated, because no other client writes such a slot.
  assign slot_offset  = crossing_offset(presented_slot, expiry_ptr);
  assign write_offset = crossing_offset(write_ptr, expiry_ptr);
  assign unused_slot  = slot_offset > write_offset;

  // The index merges every write up to this cycle into the presented slot and clears the
  // corrected flag of each codeword it overwrote, so the write-back never undoes a newer write.
  always_comb begin
    repair_select = '0;
    repair_data   = index_bus.read_data;
    if (index_bus.read_valid && unused_slot) begin
      repair_select = '1;
      repair_data   = '0;
    end else if (index_bus.read_valid) begin
      repair_select = index_bus.read_corrected & ~index_bus.read_uncorrectable;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_bus.write_request <= 1'b0;
      index_bus.write_select <= '0;
      quarantine <= '0;
    end else begin
      index_bus.write_request <= repair_select != '0;
      index_bus.write_select <= repair_select;
      quarantine <= (index_bus.read_valid && !unused_slot) ? index_bus.read_uncorrectable.list : '0;
    end
  end

  always_ff @(posedge clk) begin
    index_bus.write_slot <= presented_slot;
    index_bus.write_data <= repair_data;
  end

  // slots to the audit in walk order
  assign slot_valid = index_bus.read_valid;
  assign slot_index = presented_slot;
  assign slot_data = unused_slot ? '0 : index_bus.read_data;
  assign slot_uncorrectable = unused_slot ? '0 : index_bus.read_uncorrectable;

endmodule
